Known issues
============

Each line is a missing feature, a missed or unmeasured target, a failing
test or a weakness found by review, with its reason. Tests that fail for a
reason given here are listed in ``dv/tests/known_failures.list``, so that
``make test`` reports them apart and does not fail on them.

Checks not built or outside CI
------------------------------

- ``make formal`` checks the register invariants by bounded model checking
  only, at depths of 10 and 11 cycles from reset (see the test plan,
  Register invariants). Trim and zombie release are first reached at step
  10, within ``alloc_unmapped`` only, and the restore after a trim and the
  drains after commits at steps 11 and 12, beyond every depth. Each further
  cycle costs several times the solver time of the one before, so deeper
  runs did not fit. ``make formal`` took 62 minutes with two jobs, 61 of
  them in ``shared_counts``, and runs outside CI, as does ``make
  coverage``.
- No proof is by induction. k-induction of ``shared_counts`` (SymbiYosys
  mode prove, depth 6) fails in its induction step, from a state that no
  trace from reset reaches: nothing ties the checker's shadow of the µops
  in flight to the rename log, the map, the free-list heads and the
  snapshots, and those strengthening invariants are not written. A PDR run
  of the same property did not converge in eight minutes.
- ``make mutants-equiv`` was not run again after the formal build gained
  memory bypass, so its results for M03, M06, M28 and M31 in that build
  are of the earlier configuration.
- ``make coverage`` runs outside CI, on the plain build only, with no
  cover points of the test plan yet.
- ``make pnr`` does not exist, so hold timing, routed timing at both
  corners and equivalence of the netlist with the RTL are not checked.

Targets missed
--------------

- Move target. ``replay_moves`` eliminates 64.7% of the eligible moves of
  ``moves.S`` in the default build and 71.8% in the move-elimination build,
  against at least 90% (``make test``). The program keeps more registers
  shared at once than the 32 entries hold (a nine-way fan-out and
  long-lived sources), so most misses are pre-declines for a full buffer.
  The default build also trims only entries with a retired sharer, and one
  sharer is retired per commit (design review SH-6).
- Six µops a cycle on a loop whose move source is never rewritten (design
  review DR-8). ``throughput_move_loop`` renames 5.53 µops a cycle and the
  directed test ``share_loop_source_never_rewritten`` 5.32. With 3-bit
  counters and commit several groups behind rename, the entry returns to
  the limit after each trim, and every decline costs a replay cycle.
  ``replay_move_loop`` eliminates 656 of its moves against the 1,200 the
  harness asks. The ALU and branch stream still renames 6.000 µops a cycle.
- Area ratio. The default build (move elimination and bypass) is 1.457
  times the plain build in ``make synth`` (19,381 against 13,298 µm²),
  against at most 1.2. Against the plain build the default build adds the
  sharing buffer (2,796 µm²), the predictor (859 µm², of which the five
  RAM macros are 712), the rename log's memory kinds, lookup fields,
  share flags and producer-row read (+1,140), the pipeline's bypass, share
  and replay logic (+794), the commit map's training request (+268), the
  map table's hints (+144) and recovery (+60). The buffer alone is about
  twice its budget in the architecture: its 13 match ports of 32 entries,
  the trim with the retired and bias counters, and the snapshot counters.
- Timing of the default build. ``make synth`` gives -90 ps at the slow
  corner, from the R2 register through the share offers, the buffer's
  decline and the completion of R2 back into the buffer's free-entry
  count. The R1, R2 and C2 groups of the architecture's estimates meet on
  their own (+202, +34 and +203 ps). Synthesis of small changes moves the
  worst path by 100 ps or more (it was -16 ps one commit earlier, before
  the replay logic moved into its own module), so the figure is that of
  the landed RTL only. Two attempts in the buffer (a table of free entries
  in place of the rank ripple, landed, and registered counts for both
  outcomes of the group, not landed) did not close it. The plain build
  meets 400 MHz with +235 ps.
- ``bypass_mismatch_store_reload`` makes 56 bypasses against the 100 that
  the test asks. The figure is the test's own estimate, not a requirement.
  With random group cuts the trained distance keeps changing, so fewer
  loads are predicted. The run finds and recovers mismatches as intended.

Failing tests
-------------

- ``mixed_random.formal.s1`` fails since the formal build has memory
  bypass. The formal build reads only the low two bits of a register
  field, so an ld whose rd field is 4, 8 or another multiple of four has
  x0 as its destination and is not eligible. The load search at the entry
  of R1 tests all five bits of the rd field for zero, so it looks such a
  load up, and the model stops at ``byp_predicted`` for a group without an
  eligible load. The other builds read all five bits and are not affected.
  The fix is to test only the architectural bits of the field in that
  search. The proofs do not see it, because their environment writes
  register fields with the upper bits zero.

Weaknesses
----------

- Bypass weaknesses found by the review of its plan: a reload of a
  loop-invariant value chains every bypass onto one register, which
  saturates, and no hint pre-declines a bypass (design review BY-9).
  Sequence rows wrap at 1,024 rows, so an old distance-table entry can
  train a false distance (BY-10). The predictor's dropped-store barrier is
  never retired, so once it is about 1,024 rows old it can block training
  of short distances until the next dropped store.
- A bypass that fails the flight test in R2 is still offered to the buffer
  in that cycle, off the decline path for timing, so it can take a free
  entry from a younger move of the group, which is then declined too.
- Which loads are bypassed is taken from the block and checked against the
  rules, not predicted: the model does not hold the predictor's tables.
  The predictor is checked cycle by cycle against its own model only in
  its unit testbench.
- A group renamed in the cycle an exception is accepted is never
  dispatched, so the model cannot see its bypass register. Where an older
  producer in flight holds p0 as its value, the model accepts either length
  of the share walk.
- The proofs replace the bypass predictor by a free choice of its lookup
  result in every cycle, so they say nothing about the predictor itself,
  which only its unit testbench checks. Their environment writes register
  fields with the upper bits zero, so it never gives the formal build a
  field whose upper bits differ from its low bits (see Failing tests).
- A zombie that is never released is not caught by the drain checks,
  because a drain waits for the last zombie as the specification states.
  The free-list checks of the harness at the end of each run would see it.
- Mutants cover the predictor (three rows in CI, M37 waived because it
  edits only the text of an elaboration check) but no row lies in the
  bypass path of the pipeline or the training request of commit, which
  were written after the rows were drawn.
- ``rmr_rename_pipe.sv`` holds about 760 lines of logic before its
  assertions, past the house limit of about 600, although the bypass and
  the replay form already sit in modules of their own. The dispatch
  register and the events are the next parts to move out.
- The model does not check the ``stall_*`` events or ``byp_mismatch``, and
  does not check the free and row counts during a recovery, where the
  specification leaves them open. Which moves are eliminated is taken from
  the block and checked against the rules, not predicted.
- The snapshot id that the group renamed in the cycle of a recovery takes
  cannot be seen at the ports, so only its ``snap_taken`` and
  ``snap_unavailable`` events are checked.
- The Verilator waiver for ``SYNCASYNCNET`` on ``rst_ni`` is needed because
  ``disable iff`` counts as a synchronous use. It could hide a real
  synchronous use of the reset.
- No test reaches the FP register stall (``stall_fp_regs``), because rows
  run out first on the programs and random paths.
- Wrong-path groups carry no stores, jumps or CSR instructions.
- With the pre-decline on the free-entry count, a first offer is never
  declined for a full buffer at the top level, so ``decline_full`` is
  reached only in the sharing buffer's unit testbench.
- The elaboration check reads the clock gate wrapper as a black box, and
  then warns that registers clock it through the enables. The warnings are
  expected and the check passes.
- The free-list eqy template has no row left that it must find different,
  because the rows it had left with the banked free list.
- The sharing buffer's unit testbench reads the buffer's state by name and
  was written with the buffer. Its expected values come from its own model
  of the rules, not from the design.
