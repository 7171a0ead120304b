# Reduced payload top of the gate-level packet test, on the product's settings
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export SYNTH_HIERARCHICAL = 1

# The netlist is only simulated, so one area mapping pass is enough. Source
# attributes are dropped because techmap copies them onto every fine cell.
export ABC_AREA = 1
export SYNTH_REPEATABLE_BUILD = 1

# Sizes from dv/gate/run.sh. A flop limit of zero puts every array behind a RAM
# wrapper into macros, which are blackboxes here and cheap models in Icarus.
export VERILOG_DEFINES = $(GATE_SIZES) -DITH_MAX_FLOP_BITS=0
