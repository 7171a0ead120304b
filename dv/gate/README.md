# Gate-level checks

`make gate` synthesizes units with the flow's synth step and simulates the
netlists in Icarus with the RVT cell models of the asap7 platform and the
behavioural macro models in `fakeram.v`. The units of the reset X check use
`syn/config.mk`, so their netlists are those of `make synth`. The reduced top
of the packet test uses `syn/gate.mk`, which includes `config.mk` and changes
only how hard Yosys works (see Synthesis of the reduced top below).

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

The netlist has not been simulated, because its synthesis has not finished,
so the cell count of the reduced top, the gate-level packet comparison and the
X check of its control outputs are not measured, and `make gate` does not pass
as it stands. The unit X checks, which run after the packet test, have not
been run on this version either, and their results above are from before it.

### Synthesis of the reduced top

The reduced top is still large. Every instance is a module of its own after
`read_slang`, so the two lanes, the two coders and the five spectral levels
are each synthesized on their own, and most data paths keep their product
widths (256-bit beats, 32-bit words). At the reduced sizes several arrays
fall to 4,096 bits or below and stay in flops where the product has macros
(the lifting state of hdwt, the sensor and BIL FIFOs and stuck-band records
of ingest, and the group tables of pack). After the coarse pass the design
holds 267 arrays in flops with 150,169 bits in all, the largest being the
two banks of spectral level 2 (128 x 32 each) and the ring buffer of pack
(16 x 256).

`syn/gate.mk` sets three options of the flow for this run only.

| option | value | why |
| --- | --- | --- |
| `SYNTH_HIERARCHICAL` | 1 | abc maps each module on its own, as in `make synth-top` |
| `ABC_AREA` | 1 | one `dch` and `map` a module, in place of five rounds of the speed script |
| `SYNTH_REPEATABLE_BUILD` | 1 | drops the source attributes, which techmap copies onto every fine cell |

A first run with `ABC_AREA=1` alone, in a heavy slot with two whole-top
syntheses beside it, went as follows.

| stage | finished after | resident size |
| --- | ---: | ---: |
| read and canonicalize | 20 s | 0.44 GB |
| coarse pass, hierarchy kept | 6 min | 0.27 GB |
| fine pass up to techmap | 15 min | 0.28 GB |
| techmap | 16 min | 3.95 GB |
| opt loop after techmap (about 32 rounds) | 33 min | 3.95 GB |

It was stopped at the start of the `opt -purge` before abc, to keep memory
for the whole-top synthesis running beside it, after 33 min 41 s with a peak of 4.02 GB, so abc was not
reached. A second run with all three options of `gate.mk` got a heavy slot
only after an hour of waiting. It read and canonicalized the design in 21 s
at 0.44 GB, reached the same point of the fine pass at the same pace, and
held 3.66 GB after techmap, 7 % less than the first run. We stopped it in the
opt loop after techmap, after 23 min with a peak of 3.77 GB, so that this
version could be reported. Neither its total time nor its cell count is
known, and at about 3.7 GB it has little room left below 4 GB for abc.

Two things would cut the run further, and neither is in this version. The
flop limit of the synthesis RAM wrappers (`syn/ith_ram_1p.sv`,
`syn/ith_ram_1r1w.sv`) could take a define with 4,096 as default, so that the
reduced top puts its small arrays into macros, which are blackboxes in Yosys
and cheap behavioural models in Icarus. The product's RTLIL would not change.
The other is a smaller reduced top, which needs RTL changes in the units
listed above.

## Macro models

The models in `fakeram.v` read one clock after the address and enable, as the
Liberty timing of the macros implies (`rdata_out` and `rd_out` are launched by
the rising clock edge). A one-port macro reads only when it does not write. An
enable that is neither 0 nor 1 makes the read word and the addressed word X.
