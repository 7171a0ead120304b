# Gate-level checks

`make gate` synthesizes units with the flow's synth step (`syn/config.mk`, the
same netlists as `make synth`) and simulates the netlists in Icarus with the
RVT cell models of the asap7 platform and the behavioural macro models in
`fakeram.v`.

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
fed an X by a neighbour. The check on the whole top netlist has not been run.

## Packet test

The packet test of a reduced top is not run, and `make gate` fails on it. The
only parameters of `ith_core` are `NumCtx` and `Archive`, and `ith_payload_top`
has none. The lane count, maximum width and band count are constants of
`ith_pkg`. Most of the whole top's 2,318,620 cells (`make synth-top`) are in
units sized by those constants, so a top with fewer contexts is still far
beyond what the synth step (two hours and 9 GB for the whole top) and Icarus
can take here.
A reduced top needs those sizes as parameters of `ith_core`.

## Macro models

The models in `fakeram.v` read one clock after the address and enable, as the
Liberty timing of the macros implies (`rdata_out` and `rd_out` are launched by
the rising clock edge). A one-port macro reads only when it does not write. An
enable that is neither 0 nor 1 makes the read word and the addressed word X.
