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
two, because the lane pickers wrap their index. `MaxCtx` stays at 8. It sets
the width of every context field and of the register masks, and the payload
top uses `NumPorts` of them.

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
payload top is in it, with the same RAM wrappers and macros at smaller sizes.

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

`make gate` runs the packet test first and the unit X checks after it.

| step | `gate_w16_nb8_h8_53` | `gate_w16_nb4_h8_97` |
| --- | --- | --- |
| RTL in Verilator | passed, packet equal to the model's | passed, packet equal to the model's |
| clocks from the stream's start to the PACKETS read that saw the packet | 19,195 | 9,600 |
| netlist in Icarus | not run | not run |

The clock counts include the 1,000-clock line timeout that closes the segment,
and PACKETS is read every 500 clocks.

The netlist has not been simulated, because its synthesis has not finished.
The one run so far (`make gate` in a shared slot) took 33 s and 0.43 GB to
read and canonicalize the design. Yosys's coarse and fine passes then took 72
minutes, most of them in two opt loops (in the coarse pass and after techmap)
that ran 31 times each, because every run removed more registers. The run was
stopped after 1 h 33 min in all, when ABC had mapped 97 of the kept modules
(the total was not counted) and Yosys held 3.9 GB. So the cell count of the
reduced top, the gate-level packet comparison and the X check of its control
outputs are not measured, and `make gate` does not pass as it stands. The unit
X checks, which run after the packet test, were not reached in that run, and
their results above are from before it.

## Macro models

The models in `fakeram.v` read one clock after the address and enable, as the
Liberty timing of the macros implies (`rdata_out` and `rd_out` are launched by
the rising clock edge). A one-port macro reads only when it does not write. An
enable that is neither 0 nor 1 makes the read word and the addressed word X.
