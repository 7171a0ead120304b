# Formal proofs

Each folder holds one SymbiYosys proof: a harness top that instantiates the
unit, drives its inputs as free variables under assumptions, and checks the
invariant with one-expression assertions (mem_io reuses the harness of
mem_window with a parameter set). `make formal` runs them all through
`scripts/formal.sh`, which prints one line per proof and counts an error, a
timeout or an undecided result as a failure. Work folders go to
`build/formal/`.

The units are read with `read_slang -DSYNTHESIS -DFORMAL`, so their own SVA
macros are compiled out and the harnesses reach the counters they need by
hierarchical reference. The mutant proofs of ith_ingest_port and
ith_treeprep replace the RAM wrapper with the model in `ram_model/`, as
described below. The other proofs read it as its simulation model where the
unit has one.

## Results

Every proof holds for every depth: sched_wait by abc pdr, ring_forward by
k-induction over 3 cycles, flush_byte by k-induction over 2 cycles, and the
others by k-induction over 1 cycle. The
depth in the table is the induction length. Run times are wall clock on a
shared, loaded host, from one `make formal` with every proof running side by
side. That run took 6 min 31 s in all, set by mem_io. The four mem proofs
were timed apart from that run, two at a time beside simulations.

| proof      | unit      | property                                                        | engine       | depth | result | time |
|------------|-----------|-----------------------------------------------------------------|--------------|-------|--------|------|
| mem_quota, mem_quota_wr | ith_mem | per context and direction, bursts issued and not retired stay at or below `QuotaPerCtx`, the staging's at or below `StageQuota`, and in a BIL context (context 0) the other clients' at or below `QuotaPerCtx - StageQuota` from the first clock the context is BIL with them within that part; the total stays at or below 32; bursts open at the AXI ports never exceed the unit's total count (mem_quota the read side, mem_quota_wr the write side) | smtbmc bitwuzla, k-induction | 1 (unbounded) | pass | 359 s, 531 s |
| mem_window | ith_mem   | every AR and AW burst lies inside the work region or ring of the context it was issued for, has 1 to 8 beats, and stays inside one 4 KiB page | smtbmc bitwuzla, k-induction | 1 (unbounded) | pass | 148 s |
| mem_io     | ith_mem   | as mem_window with the job-queue windows open: an input-window burst lies inside the input window of its context, and a descriptor read or record write inside the descriptor ring (`Q_BASE`, `64 Q_ENTRIES` bytes) and inside the input window | smtbmc bitwuzla, k-induction | 1 (unbounded) | pass | 342 s |
| sched_once | ith_sched | no group of a context's coding slot is dispatched twice before its packet, group indices stay inside the geometry, and a segment goes to pack only with all of its groups dispatched | smtbmc bitwuzla, k-induction | 1 (unbounded) | pass | 91 s |
| sched_wait | ith_sched_pick | in strict-share mode a context with a group ready and a non-negative bucket is chosen within the bound of the interface specification, `(S - w + K) D + 8` clocks with `D = max(T, J) + 4`: 29 clocks for the weight-2 context and 36 for the weight-1 context | abc pdr | unbounded | pass | 13 s |
| ring_forward | ith_pack | per context, RING_WRITE stays 32-byte aligned inside the ring and changes only by the padded packet length (a multiple of 32, at most `RING_SIZE - 32`) modulo `RING_SIZE`, and the bytes in use from RING_READ plus the packet stay at most `RING_SIZE - 32` | smtbmc bitwuzla, k-induction | 3 (unbounded) | pass | 55 s |
| mutant_m06 | ith_ingest_port | with fault M06 in the statistics of a second copy, every output of both copies is equal every clock, the close record included | smtbmc yices, k-induction | 1 (unbounded) | pass | 184 s |
| mutant_m06_port | ith_ingest_port | the ops to the statistics close a segment with a line count above zero only after a line end or a filled line since its start | smtbmc yices, k-induction | 1 (unbounded) | pass | 3 s |
| mutant_m12 | ith_mqc_cut | with fault M12 in a second copy, every output of both copies is equal every clock | smtbmc bitwuzla, k-induction | 1 (unbounded) | pass | 98 s |
| flush_byte | ith_mqc | no codeword byte is offered to the lane in the flush-done cycle | smtbmc bitwuzla, k-induction | 2 (unbounded) | pass | 5 s, on its own |

Cover runs (mode `cover`, same environments) show that the events the
properties speak of are reached: a context first reaches its quota in step 19,
the first AR and AW bursts (and in mem_io the first descriptor-ring read)
reach the ports in step 23, the first group is dispatched in step 13 and the
first coded segment goes to pack in step 19. In sched_wait a context is chosen
after waiting more than 14 clocks in step 19. These cover runs were made when
mem_window, mem_io and sched_once were still bounded proofs; the environments
have not changed since, except that sched_once now leaves the share mode free,
which only adds behaviours. In mem_quota, whose context 0 is BIL and context
1 BIP, the cover run also reaches in step 19, in each direction, context 0
with its other clients at their part beside a staging burst and context 1
with its other clients at the whole quota.

The scripts of mem_window, mem_io and sched_once end with
`memory_map -rom-only`. Yosys turns a `case` that only selects constants into
a ROM, and the SMT model keeps a ROM's contents as memory state, which is
fixed at reset in a bounded run but free in the induction step. Without the
map, the induction step of sched_once failed from a state in which the
harness's own stage-to-region table held other values. The other proofs do
not map their ROMs; a free ROM only adds behaviours, so their results stand.

## The same properties in simulation

Every proved property also stands as a concurrent assertion in the RTL, so the
Verilator benches that hold the unit check it on every run. The table gives the
assertion and the module that carries it. A property checked in simulation
through two assertions lists both.

| proof | property | assertion in simulation | module |
|-------|----------|-------------------------|--------|
| mem_quota, mem_quota_wr | `rd_quota_bound`, `wr_quota_bound` | `quota_bound` | ith_mem_rd, ith_mem_wr |
| mem_quota, mem_quota_wr | `rd_total_bound`, `wr_total_bound` | `total_bound` | ith_mem_rd, ith_mem_wr |
| mem_quota, mem_quota_wr | `rd_stage_bound`, `wr_stage_bound` | `stage_quota_bound` | ith_mem_rd, ith_mem_wr |
| mem_quota, mem_quota_wr | `rd_other_bound`, `wr_other_bound` | `other_quota_bound` | ith_mem_rd, ith_mem_wr |
| mem_quota, mem_quota_wr | `rd_port_bound`, `wr_port_bound` | `port_within_total` | ith_mem_rd, ith_mem_wr |
| mem_window, mem_io | `ar_inside_window`, `aw_inside_window` | `burst_inside_window` (context range: `ok_in_ctx`; 1 to 8 beats by the 3-bit `beats_m1` field, no assertion) | ith_mem_addr (ith_mem_front) |
| mem_window, mem_io | `ar_input_inside`, `ar_ring_inside`, `aw_input_inside`, `aw_ring_inside` | the same names | ith_mem |
| mem_window, mem_io | `ar_inside_page`, `aw_inside_page` | `ar_no_4k_cross`, `aw_no_4k_cross` | ith_mem_rd, ith_mem_wr |
| sched_once | `group_in_range` | `group_dispatched_once` with `groups_never_exceed_total` | ith_sched_dispatch |
| sched_once | `group_not_repeated` | `group_dispatched_once` | ith_sched_dispatch |
| sched_once | `segment_complete` | `segment_complete`, counted in groups sent per coding slot | ith_sched |
| sched_wait | `wait_within_bound` | `wait_within_bound`, counted in dispatches of the other contexts | ith_sched_pick |
| ring_forward | `write_in_ring` | `ring_write_aligned`, `ring_write_inside` | ith_pack |
| ring_forward | `write_moves_by_packet` | `ring_write_moves_by_packet`, `ring_write_of_own_packet` | ith_pack |
| ring_forward | `write_step_bounded`, `write_behind_read` | `ring_write_forward` | ith_pack |
| mutant_m06_port | line count of a close | `close_lines_after_line` | ith_ingest_port |
| flush_byte | `no_byte_at_flush_done` | `no_byte_at_flush_done` | ith_bpc_close |
| mutant_m06, mutant_m12 | outputs and flops of the two copies equal | none, a miter has no faulty copy in simulation | |

Four of them were added for the proofs. `port_within_total` counts AR (AW)
handshakes less R last beats (B handshakes) in a small counter that is compiled
for simulation only. `ring_write_inside` checks that a finished packet leaves
RING_WRITE below RING_SIZE. `segment_complete` counts the group jobs that
treeprep takes for each context and coding slot, clears the count when the
segment's pack job is issued, and checks at that point that it equals the
segment's groups (rows times column blocks); with `group_dispatched_once` this
is every group exactly once. `close_lines_after_line` keeps the harness's
segment-without-a-line flag of mutant_m06_port in a flop and checks the ops of
every close against it. Both counters are compiled for simulation only. The
sched bench (`sched`) and every top bench hold ith_sched, and the ingest,
ingest_archive, archive and top benches hold ith_ingest_port, all built with
`--assert`. Each row's module is in a bench of `dv/tests.list` built that way,
and none of the assertions sits under a define that the benches leave out.
As a check of the two new ones, the sched bench was run once on a copy of the
RTL whose dispatch coded one group more than the segment holds, and
`segment_complete` failed; the ingest bench (seeds 1 and 2) was run once on a
copy whose drain close of a segment reported one line, and
`close_lines_after_line` failed. ingest_archive seed 1 passed on that copy,
so no drain close in that run came before a complete line. The invariants that the harnesses add for k-induction (queue
contents, stage counts, pack's room check) read the unit's internals and have
no twins. The FIFO level, the arbiter pointer and the address queue occupancy
among them are also asserted in the RTL (`count_in_range`, `pointer_range`,
`occupancy_bound`), and so are the registered full flags and the other
clients' count of ith_mem_rd and ith_mem_wr, which mem_quota and mem_quota_wr
tie to the counts (`rd_flags_match`, `wr_flags_match`, `rd_total_flag`,
`wr_total_flag` against `ctx_full_flag`, `stage_full_flag`, `other_part_flag`,
`other_count`, `total_full_flag`).

## Sizes and assumptions

| proof      | size                                                    | environment                                                      |
|------------|---------------------------------------------------------|------------------------------------------------------------------|
| mem_quota, mem_quota_wr | `NumCtx = 2`, `QuotaPerCtx = 2`            | reset in the first cycle only; clients hold a request until taken; R and B only for an accepted burst of their ID, B only after a finished W burst, B held until taken; the slave may end an R burst at any beat; one fixed region and layout per context (64 KiB work region, 4 and 8 KiB slots, 8 KiB ring) |
| mem_window | `NumCtx = 2`, `QuotaPerCtx = 2`                         | as mem_quota, but region and layout are free and held: fields free in bits 12 to 14, window bases also in bits 36 to 39; the layout change pulse is free, so the limits of either context may be held not valid at any clock |
| mem_io     | `NumCtx = 2`, `QuotaPerCtx = 2`, `Io = 1`               | as mem_window, and the queue configuration is free and held: input window base and size as the work region, ring base free in bits 10 to 14 with the window's bits 36 to 39 (so a ring may start below the window or run past its end), 0 to 15 entries |
| sched_once | `NumCtx = 2`, W8 of 1 or 2, 0, 5, 8 or 16 lines        | reset in the first cycle only; contexts enabled and never reset or halted; share mode free every clock, all lanes enabled; segments open on a free slot and close and flush in order; one vdwt block per context in flight; two lane jobs in flight that finish in any order; rda answers once every group of the slot has reported; one packet per context at a time; weights 2 and 1; lane costs of 128, 256, 512 or 1024 cycles |
| sched_wait | `NumCtx = 2`, weights 2 and 1, quantum 4, 2 lanes, `T = J = 3` | reset in the first cycle only; strict-share mode throughout; group-ready and bucket flags free every clock; estimates free but at least one quantum, as ith_sched keeps them; treeprep loads a group in 1 to 3 clocks; a lane holds two groups from their dispatch, codes a loaded group and finishes it within 3 clocks; the treeprep handshake and the lowest-free-lane choice are copied from ith_sched into the harness; the lane-fit hold is free every clock, but off once both lanes have had a free bank for 8 clocks with no dispatch |
| ring_forward | `NumCtx = 2`, rings of 512 bytes to 4 KiB in steps of 256 | reset in the first cycle only; ring sizes fixed; software moves RING_READ forward in 32-byte steps and never past RING_WRITE; B responses only for accepted bursts; jobs, allocation records and read data free; the stage outputs that reach the job sequence and the ring writer are free (cut points), except that the table bits and portion bytes stay below 2^30 |
| mutant_m06 | `CtxIndex = 0`, `ReadyHold = 2`, `Archive = 0` | reset in the first cycle only; every input free; flops without reset power up alike in both copies; the input FIFO RAM and both stuck banks each read a free word, the same in both copies |
| mutant_m06_port | `CtxIndex = 0`, `ReadyHold = 2` | reset in the first cycle only; every input free; the RAMs are the wrapper itself; `CtxIndex` enters only the records, not the ops |
| mutant_m12 | `NumCw = 24`, `RunDepth = 8` | reset in the first cycle only; events free, with a codeword below 24; the run queue powers up alike in both copies |
| flush_byte | `NumCw = 24` | reset in the first cycle only; ops free (kind, codeword, coding context, bin, chunk) and held with their payload until taken, with a codeword below 24; the byte and length outputs taken or held at any clock |

## Mutant proofs

Each mutant proof is a miter: the unit and a copy with one row of
`dv/mutants/table.tsv` applied, side by side on the same inputs and reset. The
job builds the copy in its work folder with `scripts/mutants.py apply`, from the
row's old and new text, so no second RTL file is kept. Besides the outputs, the
harness asserts that every flop of the two copies agrees except where the fault
leaves a value that is never read, which is the invariant that lets k-induction
close at depth 1:

* M06 (`sat_line_d` set to all ones at a segment start): the saturated line
  count may differ only while the segment has no complete line. The miter
  holds two whole ports, so the close queue and everything behind it is part
  of the proof. The statistics drive their close record every clock, and with
  the fault it differs while its valid is low, but the close queue takes it
  only with the valid, so the port's close record is equal every clock. The
  harness also proves, as mutant_m06_port does, that the port closes a segment
  with a line count above zero only after a line end or a filled line since
  its start, which the invariant on the saturated line count needs.
* M12 (`bound_new` after an immediate cutoff): the bounds of a codeword may
  differ only while none of its cutoffs is pending.

In mutant_m06 the RAM wrapper is replaced by the model in
`ram_model/`. Its read port returns a free word taken from the harness, and the
harness asserts that both copies issue the same reads and writes to it. This
stands for a real RAM because two RAMs with the same writes return the same word
for the same read. Each RAM instance of a copy gets a word of its own: the
harness binds a key (`ith_formal_ram_key`) into every instance, and the model
reads the key's entry of the harness input named by the `ITH_RAM_WORDS` define.
The copy of ith_ingest_port that holds the faulty statistics is made by the job
with `sed` from the port's file, and the job stops if the copy does not name
`ith_ingest_stats_mutant`.

Flops without reset (the run queue of ith_mqc_cut, the input registers and queue entries of ith_ingest_port) are
assumed to power up alike in both copies. Reads past the
end of an array are undefined in the RTL and would give each copy its own free
value, so the two jobs deal with them. mutant_m12 assumes every event's
codeword is below 24, because a larger one reads an entry of the codeword state
that the unit does not have.

As a check of the harnesses, mutant_m06 and mutant_m12 were run once with a
fault that is not equivalent in place of their row (`rec_sat = '1` for a close
without lines, `resolved_new = total` after an immediate cutoff), and both
failed in the induction step. mutant_m12 runs on bitwuzla because yices had
not finished its induction step after 5 minutes on the loaded host. The M14
proof of the old ith_treeprep left with its row when the loader was rebuilt.

## What the cut-down proofs leave out

* ring_forward keeps the packet writer's job sequence and its ring writer.
  read_slang flattens the design, so the script cuts the nets that carry the
  other stages' results into them (setup and table done, table bits, fixed
  bits, portion bytes, the aligner's beat valid and idle) with `cutpoint`,
  and the logic behind those nets drops out. Sizes, beats and their timing
  are therefore arbitrary: the property holds for every behaviour of setup,
  walk, fetch, table, planner and aligner, but nothing is said about the
  packet contents. pack's RAM wrappers are read as their simulation models,
  and no RAM contents reach the properties. The harness adds invariants on
  pack's state (sizes kept with the job, each stage of the room check, the
  ring writer's offset against the packet start) so that the properties are
  3-inductive; they are proved along with them. yices did not finish the
  last induction step in 15 minutes on the loaded host, so the proof runs on
  bitwuzla. A cover run reaches the first packet in the ring in step 16.
* mem_quota and mem_quota_wr run one harness, each with the checks of one
  direction (`CheckRd`, `CheckWr`). The harness adds invariants so that the
  bounds are inductive: issued_q of each context equals the live entries of
  that context in the track queues, total_q equals their sum, each client's
  track count equals its bursts in the address stages and queue plus those
  open at the port and those in the R or B capture, and the FIFO pointers,
  address queue occupancy, arbiter pointer and stage clients are in range.
  They are proved along with the bounds. With both directions in one run
  yices did not finish the induction step in 15 minutes, and `abc pdr` did
  not converge in 15 minutes without the invariants.
* mem_quota never reaches the total cap of 32, because two contexts with a
  quota of 2 cannot open more than 4 bursts per direction. A run with a
  quota above 16 would exercise it and has not been done.
* mem_window leaves region and layout values past bit 14, so the address
  pipeline's carry across bit 20 is not exercised. The bounded run did not
  finish step 21 with wider fields; the induction has not been tried with
  them.
* mem_window and mem_io close by invariants in the harness, proved along with
  the properties. Every request that the firewall check has passed (in a
  client's head register or address stage 1) lies inside its window, and so
  does the address that each later stage and each live entry of the address
  queue will give at the port. A request in a client's check stage passes
  only if it lies inside: the stage holds a limit no larger than the one its
  store and slot have, because the firewall table holds at most the room of
  each entry and the sweep stages carry the terms of their entry. The queue
  limits of the job queues settle three clocks after reset, before the table
  is valid, and with WORK_NEEDED at zero, as the harness sets it, the staging slot
  is empty, so every staging burst is refused. The arbiter pointer and the address queue pointers are in
  range. The harness counts clocks since reset up to three to state when the
  queue limits have settled.
* mem_io is the mem_window harness with its `Io` parameter set, so it shares
  those limits, and its rings hold at most 15 entries. The same properties
  are concurrent assertions in ith_mem (`ar_input_inside`, `ar_ring_inside`,
  `aw_input_inside`, `aw_ring_inside`), checked by every bench that holds the
  unit. As a check of the harness, mem_io was run once on a copy of ith_mem
  whose ring limit ignored the window end, and once on a copy whose input
  limit was 32 bytes too large. Both failed in step 23 (`aw_ring_inside`,
  `aw_input_inside`) when the proof was bounded.
* sched_once reads the files of `rtl/ith_sched.f`. The ring room
  (ith_sched_ring) is placed in ith_core, outside ith_sched. The harness
  leaves the ring room inputs of ith_sched (`ring_free_i`, `ring_size_i`)
  unconnected, so SymbiYosys gives them a free value every clock and the
  room check may pass or hold a pack job at any clock.
* sched_once closes by invariants over the segment records and dispatch,
  proved along with the properties. The records of a context keep their ring
  order from the pack head (packing and allocation, transformed and coding,
  waiting for or in vdwt, closed, receiving, free), each head pointer sits at
  the start of its region, and the ingest model's counts equal the receiving
  and closed records. A coding slot is held by one record at most, exactly
  when its busy flag is set. The harness's record of dispatched groups for a
  held slot equals the groups below `group_next` while the segment codes, and
  all of its groups after that, less the job on its way to treeprep, and it
  is empty once the pack job has been taken. The groups coded (`slot_done`)
  plus those in the lane pool, in dispatch's report register or on their way
  to treeprep equal the groups dispatched, and none is in flight once the
  segment allocates. The pack job names the record at the pack head.
* The sched_once script cuts the estimate outputs, the bucket flags, the
  weight sum, the deficits of ith_sched_pick and the lanes' work estimate
  with `cutpoint`, and the share mode is a free input. These only choose
  which context and lane a group goes to, or hold a group or a segment back,
  so the properties hold for every behaviour of them, strict-share mode
  included. The proof therefore covers any number of segments per context,
  the reuse of every coding slot included. Drains, context resets and epochs
  are not driven. With the same invariants and without the cuts, yices did
  not finish the induction step in 100 s; bitwuzla with the cuts takes about
  a minute on its own. As a check of the harness, the proof was run once on a copy of
  ith_sched_dispatch whose group counter did not step past group 1; the
  induction step failed (`dispatch_record`).
* sched_wait proves the dispatch choice alone. The buckets, the estimate and
  the group bookkeeping of ith_sched are replaced by free inputs, and the
  treeprep handshake and lane choice around ith_sched_pick are a copy in the
  harness, not the unit's own lines. With the bound lowered the proof fails:
  the longest waits are 26 clocks (weight 2) and 35 clocks (weight 1). With
  the hold never forced off it fails at step 37. The hold input stands for
  the dispatcher's fit rule, whose own end is checked by
  `hold_ends_when_all_free` in the Verilator benches.
  Lending mode has no bound and is not proved.
* flush_byte proves the coder alone. In ith_core the coder's byte valid and
  flush done go to the lane unchanged, and every lane offers its ops under
  the handshake the harness assumes, so the property holds at the lane's
  store for every lane. The lane's op order (start, bins and cutoffs, flush)
  is not assumed, which only adds behaviours. The argument is local to the
  coder: the end marker waits in the byte stage until the byte queue and the
  length path are empty, the marker itself emits no byte, and the queue has
  no bypass, so the queue is still empty in the next cycle, when flush done
  is raised. The next group's start is not taken before that cycle either,
  because the intake stays closed until the marker has left. The induction
  needs one invariant on the byte stage, which the harness asserts and the
  proof covers: at most one of its item kind flags is set. Without it the
  induction step failed from a state with the end and flush flags both set.
  A cover run (depth 40) reaches flush done in step 8 and flush done
  after a byte has left the coder in step 16. As a check of the harness,
  the proof was run once on a copy of ith_mqc_byte whose end marker did not
  wait for the queues to empty (mutant M34), and it failed in the induction
  step. The same fault fails `no_byte_at_flush_done` in the lane bench, which
  is how `make mutants` kills M34.
