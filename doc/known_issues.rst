Known issues
============

Each line is a missing feature, a missed or unmeasured target, a failing
test or a weakness found by review, with its reason. Tests that fail for a
reason given here are listed in ``dv/tests/known_failures.list``, so that
``make test`` reports them apart and does not fail on them.

Features not built
------------------

- Memory bypass and the bypass predictor are not built. ``byp_load`` is
  always zero and no bypass counts are reported. A bypass-mismatch flush is
  taken as a recovery to the µop before the load, so the harness and the
  directed tests already use it. The retired-sharer count for trim (design
  review SR-2) is kept in the builds with memory bypass for it, and no
  release through a zombie can happen until it is built.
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
- Area ratio. The default build (move elimination built, bypass not) is
  1.297 times the plain build in ``make synth`` (17,244 against
  13,297 µm²), against at most 1.2. The sharing buffer alone is about
  2,940 µm², against about 1,500 in the architecture's budget: its 13 match
  ports of 32 entries, the trim with the retired and bias counters, and the
  snapshot counters. The rename log grows by 390 µm² for its share flags.
- Timing of the default build. ``make synth`` gives -129 ps at the slow
  corner, inside the sharing buffer, from the valid bits through the rank
  of the free entries to an allocated entry's counter, and -17 ps on the
  walk into the buffer's free-entry count. The plain build meets 400 MHz
  with +242 ps. The late apply of shares and pops, the walk's row and
  length read a cycle ahead and the late count of restore frees each moved
  the worst path, and the free-entry rank is next.

Weaknesses
----------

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
