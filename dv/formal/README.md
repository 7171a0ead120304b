# Formal proofs

Each folder holds one SymbiYosys proof: a harness top that instantiates the
unit, drives its inputs as free variables under assumptions, and checks the
invariant with one-expression assertions. `make formal` runs them all through
`scripts/formal.sh`, which prints one line per proof and counts an error, a
timeout or an undecided result as a failure. Work folders go to
`build/formal/`.

The units are read with `read_slang -DSYNTHESIS -DFORMAL`, so their own SVA
macros are compiled out and the harnesses reach the counters they need by
hierarchical reference. Neither unit uses a RAM wrapper, so no model had to be
replaced.

## Results

All proofs are bounded: the depth is the number of cycles from reset that the
solver covers. Run times are wall clock on a shared, loaded host.

| proof      | unit      | property                                                        | engine       | depth | result | time |
|------------|-----------|-----------------------------------------------------------------|--------------|-------|--------|------|
| mem_quota  | ith_mem   | per context and direction, bursts issued and not retired stay at or below `QuotaPerCtx`; the total stays at or below 32; bursts open at the AXI ports never exceed the unit's total count | smtbmc yices | 24 | pass | 39 s |
| mem_window | ith_mem   | every AR and AW burst lies inside the work region or ring of the context it was issued for, has 1 to 8 beats, and stays inside one 4 KiB page | smtbmc yices | 23 | pass | 43 s |
| sched_once | ith_sched | no group of a context's coding slot is dispatched twice before its packet, group indices stay inside the geometry, and a segment goes to pack only with all of its groups dispatched | abc bmc3 | 19 | pass | 92 s |

Cover runs (mode `cover`, same harnesses) show how much of each depth is past
the first interesting event: a context first reaches its quota in step 17,
the first AR and AW bursts reach the ports in step 21, and the first group is
dispatched in step 13 and the first coded segment goes to pack in step 18.

## Sizes and assumptions

| proof      | size                                                    | environment                                                      |
|------------|---------------------------------------------------------|------------------------------------------------------------------|
| mem_quota  | `NumCtx = 2`, `QuotaPerCtx = 2`                         | reset in the first cycle only; clients hold a request until taken; R and B only for an accepted burst of their ID, B only after a finished W burst, B held until taken; the slave may end an R burst at any beat; one fixed region and layout per context (64 KiB work region, 4 and 8 KiB slots, 8 KiB ring) |
| mem_window | `NumCtx = 2`, `QuotaPerCtx = 2`                         | as mem_quota, but region and layout are free and held: fields free in bits 12 to 14, window bases also in bits 36 to 39 |
| sched_once | `NumCtx = 2`, W8 of 1 or 2, 0, 5, 8 or 16 lines        | reset in the first cycle only; contexts enabled and never reset or halted; segments open on a free slot and close and flush in order; one vdwt block per context in flight; two lane jobs in flight that finish in any order; rda answers once every group of the slot has reported; one packet per context at a time; weights 2 and 1; lane costs of 128, 256, 512 or 1024 cycles |

## What the cut-down proofs leave out

* None of the proofs is unbounded. `abc pdr` on mem_quota did not converge in
  five minutes. k-induction needs invariants over the unit's tracking FIFOs,
  address queue and segment records; with the read side of ith_mem
  strengthened this way, the induction step did not solve in six minutes.
* mem_quota never reaches the total cap of 32, because two contexts with a
  quota of 2 cannot open more than 4 bursts per direction. The run with a
  quota above 16 that would exercise it is too deep for bounded checking.
* mem_window leaves region and layout values past bit 14, so the address
  pipeline's carry across bit 20 is not exercised. With wider fields the
  solver did not finish step 21, the first step with a burst at the ports.
* sched_once covers one coded segment per context, so the reuse of a coding
  slot by a third segment is not reached. Drains, context resets and epochs
  are not driven.

## Not done

| invariant                                             | reason                                                        |
|-------------------------------------------------------|---------------------------------------------------------------|
| a backlogged context receives a lane within a bound   | the bound depends on the deficits, which move by up to a lane's cost per job; at any cost range that gives a small bound, the wait lies deeper than bounded checking of ith_sched reaches (about 19 cycles) |
| ring pointers move only forward per stream            | ith_pack has no file list yet                                 |
