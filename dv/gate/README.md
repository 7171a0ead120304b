# Gate-level checks

`make gate` synthesizes units with the flow's synth step and simulates the
netlists in Icarus with the behavioural macro models in `fakeram.v`. The units
of the reset X check use `syn/config.mk`, so their netlists are those of `make
synth`, and they are simulated with the RVT cell models of the asap7 platform.
The reduced top of the packet test uses `syn/gate.mk`, which includes
`config.mk`, puts every array behind a RAM wrapper into macros and changes how
hard Yosys works (see Synthesis of the reduced top below). Its netlist is too
large for the vendor cell models in Icarus, so each of its gates is simulated
as one primitive made from the cell's Liberty function (see Gate models below).

## Reset X check

Every control output of `ith_payload_top` comes straight from one unit, so
the check runs on those three units.

| unit | outputs checked | top-level outputs |
| --- | --- | --- |
| ith_csr | `s_axil_awready_o`, `s_axil_wready_o`, `s_axil_bvalid_o`, `s_axil_arready_o`, `s_axil_rvalid_o`, `irq_o` | the AXI4-Lite port and the interrupt |
| ith_ingest | `s_tready_o` | `s_sensor_tready_o` |
| ith_mem | `m_axi_awvalid_o`, `m_axi_wvalid_o`, `m_axi_bready_o`, `m_axi_arvalid_o`, `m_axi_rready_o` | the AXI4 master |

`xcheck.py` writes the testbench from the netlist's ports. Every flop and macro
word starts at X, as Icarus leaves them. Every input other than the clock and
reset is held at zero, `rst_ni` is low for eight clocks, and the outputs above
are sampled on the 32 falling edges after it rises. A sample with an X bit
fails the unit.

Note that this is a per-unit check. The units' other inputs come from the rest
of the core in the top, and a unit whose own outputs are known could still be
fed an X by a neighbour. The packet test below checks the same outputs on the
whole netlist of the reduced top, from reset to the end of its run.

## Packet test

The packet test runs one stream through a reduced payload top, first on the
RTL in Verilator and then on its synthesized netlist in Icarus, and compares
the packet left in the ring with the reference model's.

### Reduced top

The sizes of the product are constants of `ith_pkg`, and each of them takes its
value from a define with the product's value as default. Every width and depth
that follows from them is derived in the package (`ColW`, `ColBlkW`, `BandW`,
`BandCntW`, `BandBlkW`, `MaxGroups`, `GroupW`, `GroupCoefs`, `GaddrW`,
`LaneW`), so the reduced top is the same RTL read with other defines.
`run.sh` passes them to Verilator, to the flow's synth step (as
`VERILOG_DEFINES`, which the flow hands to `read_slang`) and to Icarus.
Without defines, every constant of the package has the product's value, and
Yosys elaborates each of the thirteen units and both tops to the same RTLIL
as with the sizes written as numbers (source attributes aside).

| define | product | reduced top |
| --- | ---: | ---: |
| `ITH_NUM_PORTS` (sensor ports and contexts) | 4 | 2 |
| `ITH_NUM_LANES` (coder lanes and arithmetic coders) | 8 | 2 |
| `ITH_MAX_WIDTH` (pixels a line) | 2,048 | 32 |
| `ITH_MAX_BANDS` | 256 | 16 |

The number of bands must stay at 16 or more, because `BandBlkW` (band blocks
of eight) would otherwise have no bits. The lane count must be a power of
two, because the lane pickers wrap their index. The reduced top is the
smallest these defines allow. Verilator refuses to elaborate it with one
port (`ith_mem_window` and `ith_ingest_stage_rd` cast to zero bits), one lane
(`ith_bpc_arb`, `ith_sched_dispatch`, `ith_bpc`) or W up to 16
(`ith_ingest_stage_rd`, whose tile index is `ColW - 4` bits). `MaxCtx` stays
at 8. It sets the width of every context field and of the register masks,
and the payload top uses `NumPorts` of them. Apart from assertions it sizes
only two masks in ith_mem and the order queue of `ith_sched_room`, so a
smaller value would not shrink the netlist much.

At the reduced sizes Verilator `-Wall` gives 20 width warnings that the product
does not have, and we read every one of them. Most are an 8-bit register field
(`w8_m1`, `nb_m1`) or a value built from one, compared with or cut to a
narrower column or band index. The others are the walker's 8-bit spectral
index in a bank address, a 4-bit bit counter that selects a group bit, and the
CTRL readback, whose fields keep their places when the two lane bits are
zero-extended. Each is exact for every geometry the reduced top accepts,
because the configuration check refuses W above `MaxWidth` and NB above
`MaxBands`.

The reduced top leaves out the archive variant, the third and fourth ports,
six lanes, and every geometry beyond W 32 and NB 16. Everything else of the
payload top is in it, with the same RAM wrappers, which its synthesis maps to
macros whatever their size.

### Bench and cases

`tb_gate_top.sv` is plain Verilog with no probes inside the design, so the RTL
and the netlist get exactly the same stimulus. It drives every input at the
falling clock edge and samples the outputs 100 ps later. The memory answers
one burst at a time each way, reads after eight clocks, and fails on an
access outside the work region and the ring. Context 0 is set up from the
register list of the case, the stream is played at one beat a clock, and
PACKETS is polled until it reaches the expected count. The ring is then
written to `ring.hex`, and `compare_ring.py` splits it into packets and
compares them byte for byte with the model's.

From the release of `rst_ni` to the end of the run, every falling edge checks
that no control output is unknown (`s_sensor_tready_o`, every AXI4 valid and
ready, every AXI4-Lite valid and ready, `irq_o`). One X fails the run. The bench
also fails if `irq_o` never rises.

`packet_case.py` writes the cases with the top bench's generator
(`dv/unit/top/gen.py`), so the registers and expected packets are the ones the
top bench uses. Each case is one segment of eight lines, closed by the line
timeout (1,000 clocks here), so it ends with the dropout flag and one error
log entry.

| case | W | NB | mode | packet |
| --- | ---: | ---: | --- | ---: |
| `gate_w16_nb8_h8_53` | 16 | 8 | 5/3 lossless | 1,691 bytes |
| `gate_w16_nb4_h8_97` | 16 | 4 | 9/7 at 2 bits a sample (1,024-byte budget) | 596 bytes |

### Results

`make gate` checks the RAM tiling, runs the packet test on the RTL and on the
netlist, and then the unit X checks with their comparison of cell models.

| step | `gate_w16_nb4_h8_97` | `gate_w16_nb8_h8_53` |
| --- | --- | --- |
| RTL in Verilator | passed, packet equal to the model's | passed, packet equal to the model's |
| clocks from the stream's start to the PACKETS read that saw the packet | 9,095 | 19,195 |
| netlist in Icarus | passed, 596-byte packet equal to the model's | passed, 1,691-byte packet equal to the model's |
| Icarus run time and resident size | 586 s, 1.09 GB | 952 s, 1.09 GB |

The clock counts include the 1,000-clock line timeout that closes the segment,
and PACKETS is read every 500 clocks. The netlist took as many clocks as the
RTL and made the same bursts (86 writes and 107 reads for the 9/7 case, 136
and 126 for the 5/3 case). No control output was unknown on any clock from the
release of `rst_ni` to the end of either run, and `irq_o` rose in both. Before
the runs, `inline_cells.py` took 10 s and Icarus compiled the netlist in 139 s
with a peak of 4.38 GB.

| unit | cells | X check | gates against the vendor models |
| --- | ---: | --- | --- |
| ith_csr | 34,011 | passed | equal |
| ith_ingest | 72,486 (184 macros) | passed | equal |
| ith_mem | 106,649 | passed | equal |

With the unit netlists already synthesized, the unit part took 6 min 29 s
and 1.1 GB. The tiling bench takes about 10 s.

The figures above come from runs of each step on its own, on the RTL before
the timing changes of ith_specdwt, ith_bpc, ith_pack and ith_sched. On the
current RTL, `make gate` then ran from start to end in 3,422 s, partly beside
a CI run, and passed every step: the reduced top synthesized in 1,496 s to
1,242,933 cells, the two packet cases took 534 s and 726 s in Icarus with the
same clock counts and bursts as the RTL, and the unit X checks and cell-model
comparisons gave the figures above.

### Synthesis of the reduced top

The reduced top is still large. Every instance is a module of its own after
`read_slang`, so the two lanes, the two coders and the five spectral levels
are each synthesized on their own, and most data paths keep their product
widths (256-bit beats, 32-bit words). `syn/gate.mk` sets four options of the
flow for this run only.

| option | value | why |
| --- | --- | --- |
| `SYNTH_HIERARCHICAL` | 1 | abc maps each module on its own, as in `make synth-top` |
| `ABC_AREA` | 1 | one `dch` and `map` a module, in place of five rounds of the speed script |
| `SYNTH_REPEATABLE_BUILD` | 1 | drops the source attributes, which techmap copies onto every fine cell |
| `VERILOG_DEFINES` | the sizes from `run.sh` and `ITH_MAX_FLOP_BITS=0` | every array behind `ith_ram_1p` or `ith_ram_1r1w` becomes macros |

At the reduced sizes many wrapper arrays fall to 4,096 bits or below, and with
the product's flop limit the coarse pass left 267 arrays with 150,169 bits in
flops. With the limit at zero they are 655 macros (489 `fakeregfile_128x64`,
108 `fakeregfile_32x46`, 26 `fakeregfile_64x64` and 32 `fakeram7_256x32`),
which are blackboxes in Yosys. An array smaller than one macro takes one
macro, with the unused address and data bits tied to zero. The 217 arrays
left in flops hold 75,737 bits. They are register arrays outside the
wrappers, and none is above 3,584 bits. The largest are the state table of
`ith_mqc_table` (64 x 56, one per coder), the item FIFO of pack (32 x 104) and
the output FIFO of the vdwt writer (6 x 289).

The run below shared the machine with a detailed route, two unit syntheses
and simulation builds.

| stage | finished after | resident size |
| --- | ---: | ---: |
| read and canonicalize | 13 s | 0.44 GB |
| coarse and fine passes up to techmap | 8 min | 0.31 GB |
| techmap | 10 min | 3.7 GB |
| opt loop after techmap | 29 min | 3.7 GB |
| abc, one module at a time | 42 min (Yosys 41 min 43 s) | 3.73 GB |
| OpenROAD reads the netlist into `1_synth.odb` | 42 min 53 s | 4.81 GB |

The macros took the arrays out of the flops but hardly changed the memory of
techmap, which earlier runs without them reached after 16 minutes at
3.66 to 3.95 GB. Most of the fine cells come from the wide data paths.

| figure | value |
| --- | --- |
| cells | 1,322,563, of which 655 RAM macros |
| flops | 178,761 (64,468 `DFFASRHQNx1` with asynchronous reset, 114,293 `DFFHQx4`) |
| area | 336,450 um2, of which about 161,000 um2 in macros and 66,098 um2 in flops |
| netlist | 164 MB of Verilog |

### Gate models

Icarus needs about 10 KB for every instance of a vendor cell model. The
netlist of ith_mem (106,649 cells) takes 1.11 GB to compile, and the compile
of the reduced top was stopped at 9.2 GB after 38 s, still growing.
`inline_cells.py` therefore rewrites the reduced top's netlist before Icarus
reads it. Every combinational cell becomes one instance of a user-defined
primitive whose table is the cell's Liberty function, evaluated over 0, 1 and
x as Verilog gates would. An unknown input thus gives a known output exactly
where the function does not depend on it (a NAND with one input at 0 gives
1). `DFFHQx4` takes D on the rising clock, and `DFFASRHQNx1` follows the
vendor model, in which SETN wins over RESETN, and an unknown set or reset
makes the state unknown. The flops of a module that share a clock, set and
reset go into one process (472 in the reduced top), because Icarus takes time
quadratic in the number of processes on one clock net. With one process a flop
the reduced top had not compiled after 23 minutes. Nets, names and macro
instances stay as they are, and attribute lines are dropped. The ith_mem
netlist then compiles in 364 MB instead of 1.11 GB.

`make gate` checks the gates against the vendor models on each unit of the
reset X check. `trace_bench.py` writes a bench that starts from X, holds
`rst_ni` low for eight clocks, drives every other input with new random bits
at each falling edge and prints every output on each of 400 clocks. Both
versions of the netlist must print the same thing, X bits included.

| unit | output samples | X bits among them | result |
| --- | ---: | ---: | --- |
| ith_csr | 12,800 | 5,600 | equal |
| ith_ingest | 6,800 | 248,100 | equal |
| ith_mem | 12,800 | 238,255 | equal |

## Macro models

The models in `fakeram.v` read one clock after the address and enable, as the
Liberty timing of the macros implies (`rdata_out` and `rd_out` are launched by
the rising clock edge). A one-port macro reads only when it does not write. An
enable that is neither 0 nor 1 makes the read word and the addressed word X.

## RAM tiling

`tb_ram_tiling.sv` runs the synthesis versions of `ith_ram_1p` and
`ith_ram_1r1w` on the models of `fakeram.v` against a plain array, with
`ITH_MAX_FLOP_BITS=64` so that both branches of the wrappers are taken. Each of
its 17 sizes gets 3,000 random operations, and every read of a written word
that is not being written in the same clock is compared.

| wrapper | sizes (depth x width) | tiling |
| --- | --- | --- |
| `ith_ram_1p` | 2 x 1, 8 x 8 | flops |
| `ith_ram_1p` | 2 x 40, 24 x 5 | one macro, most of it unused |
| `ith_ram_1p` | 300 x 20, 3,000 x 5 | 2 and 12 rows of `fakeram7_256x32` |
| `ith_ram_1p` | 16 x 256, 130 x 70 | 4 columns of `fakeram7_128x64`, 3 columns of `fakeram7_256x32` |
| `ith_ram_1r1w` | 2 x 1, 3 x 5 | flops |
| `ith_ram_1r1w` | 4 x 20, 16 x 46 | one `fakeregfile_32x46` |
| `ith_ram_1r1w` | 8 x 47, 24 x 300, 40 x 10 | 2 and 7 columns, 2 rows of `fakeregfile_32x46` |
| `ith_ram_1r1w` | 100 x 100, 200 x 64 | 2 columns, 2 rows of `fakeregfile_128x64` |

The run checks 25,604 reads and passes. A wrapper that always returns the
first row, or flips a data bit on the way into the macros, fails it.
