Known issues
============

Each line is a missing feature, a missed or unmeasured target, a failing
test or a weakness found by review, with its reason. Tests that fail for a
reason given here are listed in ``dv/tests/known_failures.list``, so that
``make test`` reports them apart and does not fail on them.

Checks not built or outside CI
------------------------------

- ``make formal`` proves the register invariants by bounded model checking
  only, at depths of 9 to 13 cycles from reset, and no proof is by
  induction. Counter saturation and trim need more cycles than these
  depths. It runs outside CI, as does ``make coverage``.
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
- Area ratio. The default build (move elimination and bypass) is 1.435
  times the plain build in ``make synth`` (19,115 against 13,321 µm²),
  against at most 1.2. The architecture's area budget splits the 2,660 µm²
  that the target allows by part, and every part but the RAM macros is
  over its budget. Against the plain build the default build adds the
  sharing buffer (2,813 against 1,100 µm²), the predictor's logic (149
  against 100), the rename log (885 against 330), the pipeline's bypass,
  share, chain and replay logic (797 against 300), the commit map's
  training request (248 against 70), the map table's hints (115 against
  30) and recovery (59 against 18). The buffer alone is about
  twice its budget in the architecture: its 13 match ports of 32 entries,
  the trim with the retired and bias counters, and the snapshot counters.
  The log's remaining cost is mostly storage that the features read: 252
  wide-memory bits, 42 rows of 14 lookup bits and 42 row share flags, with
  their write enables and read selects. The commit map's is mostly the six
  slots' PC and address fields held through C1 and the two request
  registers, which keep training in the cycle after C2.
- Timing of the default build. ``make synth`` gives -377 ps at the slow
  corner, from the R2 bypass register through the bypassed slot's share
  offer, the buffer's decline and the completion of R2 back into the
  buffer's free-entry count. The R2 groups of the architecture's estimates
  miss on this path too (-228 ps), while R1 and C2 meet (+204 and
  +207 ps). Synthesis of small changes moves the worst path by 100 ps or
  more, so the figure is that of the landed RTL only. It was -90 ps before
  the rename log and the commit map were made smaller, although no changed
  logic lies on the path, and -16 ps before the replay logic moved into
  its own module. Two attempts in the buffer (a table of free entries
  in place of the rank ripple, landed, and registered counts for both
  outcomes of the group, not landed) did not close it. The plain build
  meets 400 MHz with +295 ps.
- ``bypass_mismatch_store_reload`` makes 56 bypasses against the 100 that
  the test asks. The figure is the test's own estimate, not a requirement.
  With random group cuts the trained distance keeps changing, so fewer
  loads are predicted. The run finds and recovers mismatches as intended.

Weaknesses
----------

- Review cases of the decline without replay. ``review_p0_bypass_leaves_flight``,
  ``review_decline_shifts_allocation`` and ``review_retired_floor`` stop at
  the sharing buffer's assertion ``a_bypass_offered`` ("bypass flag on more
  than one share or on no share") in the first cycle a trained load is
  bypassed, before the case itself is reached. ``bypass_pairs`` and
  ``decline_move_and_bypass`` stop there too. With that assertion let pass,
  ``review_decline_shifts_allocation`` is renamed as the specification
  states, but the register of the add, which x5, x6 and x7 still name, is
  released by the commit of the first overwrite of x5.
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
- The formal build has no memory bypass, so ``make formal`` proves nothing
  about bypass shares or zombies. The invariant checker bound into every
  simulation does count bypass shares.
- Mutants cover the predictor (three rows in CI, M37 waived because it
  edits only the text of an elaboration check) but no row lies in the
  bypass path of the pipeline or the training request of commit, which
  were written after the rows were drawn.
- ``rmr_rename_pipe.sv`` holds about 690 lines of logic before its
  assertions, past the house limit of about 600, although the bypass, the
  replay form, the dispatch register and the events already sit in modules
  of their own.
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
