Known issues
============

Each line is a missing feature, a missed or unmeasured target, a failing
test or a weakness found by review, with its reason. Tests that fail for a
reason given here are listed in ``dv/tests/known_failures.list``, so that
``make test`` reports them apart and does not fail on them.

Checks not built or outside CI
------------------------------

- The register invariants are proved by bounded model checking only, to
  depth 11 from reset on the formal build (see the test plan, Register
  invariants). Every feature case the proofs cover (saturation, a full
  buffer, bypass and its mismatch flush, trim, zombie release, a restore
  after a trim, the drains) is first reached by step 10, so it lies within
  every proof. Sequences that need more than ten cycles after reset are
  not proved and are checked only in simulation. An allocation past the
  registers a list holds after reset comes at step 12, beyond every proof.
- No proof is by induction. k-induction of ``shared_counts`` fails in its
  induction step from states that no trace from reset reaches, because
  nothing ties the checker's shadow of the µops in flight to the rename
  log, the map table, the snapshots and the commit map, and those
  strengthening invariants are not written. PDR (``abc pdr``) did not
  converge on ``shared_counts`` in eight minutes on the earlier formal
  build, nor on ``shared_counts`` or ``free_or_mapped`` in runs of three to
  five minutes on this one. Each cycle of depth costs the solver several times the one
  before, and the checks of both register classes at once cost several
  times the sum of the classes alone, which is why the tasks are split.
- The formal build has two ROB rows and two-bit counters, so the proofs say
  nothing of walks over more rows or of wider counters. Only the harness
  runs of the larger builds check those.
- Mutant M28 (the memory kind of FP stores) is not equal to the design on
  the formal build with memory bypass (``make mutants-equiv``, partition
  ``map_read_fp``), and its listed test runs on the plain build, where it
  cannot show. It needs a test in a build with bypass, which is not
  written. ``make mutants-equiv`` fails on it until then. M03 and M31 were
  proved equal and M06 found different on that build again, and the
  default and bypass builds were not run again for any of these rows.
- ``make formal`` runs the proofs outside CI. CI runs ``make formal-ci``,
  the cover run and the cheaper proofs (see the README).
- ``make coverage`` runs outside CI. It measures the default and plain
  builds only. Left unreached in both are the arm of the free list's
  pointer distance for two pointers on the same lap (two points), and in
  the default build one branch of the bypass's load age and the lines of
  ``log_mem`` in R1. Verilator counts none of that function's lines,
  although the line that calls it runs in every cycle.
- The plain build's coverage figure rests on 22 listed exclusions, mostly
  logic of the features that build leaves out. Without them it is 94.6%
  of lines and 86.9% of branches (``make coverage``).

Targets missed
--------------

- Move target. ``replay_moves`` eliminates 88.69% of the eligible moves of
  ``moves.S`` (10,909 of 12,300) in both the default and the
  move-elimination build, against at least 90% (``make test``). Of the
  1,391 moves not eliminated, 1,174 meet the counter limit and 217 are
  pre-declined on the free-entry count. The program keeps many registers
  shared at once (a nine-way fan-out and long-lived sources).
- ``replay_move_loop`` eliminates 648 moves of the move loop against the
  1,200 that the test asks, and every miss meets the counter limit. The
  loop's move source is never rewritten, and with 3-bit counters and commit
  several groups behind rename the entry returns to the limit after each
  trim. A decline costs no cycle, so the rename rate is not affected:
  ``throughput_move_loop`` renames 6.000 µops a cycle with 1,369 moves
  eliminated, in both builds with move elimination.
- Area ratio. The default build (move elimination and bypass) is 1.475
  times the plain build in ``make synth`` (19,636 against 13,309 µm²),
  against at most 1.2. The architecture's area budget splits the 2,660 µm²
  that the target allows by part, and every part but the RAM macros is
  over its budget. Against the plain build the default build adds the
  sharing buffer (2,921 against 1,100 µm²), the predictor's logic (147
  against 100), the rename log (872 against 330), the pipeline's bypass,
  share, chain and decline logic (911 against 300), the commit map's
  training request (260 against 70), the map table's hints (252 against
  30), recovery (59 against 18) and the free lists' late pop select and
  decode (194 against none). The buffer alone is almost three times its
  budget: its 13 match ports of 32 entries, the trim with the retired and
  bias counters, and the snapshot counters. Merging the offers of one root
  into fewer match ports, which R1's count by root now allows, is not
  built. The log's remaining cost is mostly storage that the features
  read: 252 wide-memory bits, 42 rows of 14 lookup bits and 42 row share
  flags, with their write enables and read selects. The commit map's is
  mostly the six slots' PC and address fields held through C1 and the two
  request registers, which keep training in the cycle after C2.
- Timing of the default build. ``make synth`` gives -90.1 ps at the slow
  corner, from the R2 register through the group's bypass and share
  offers into the bypass register that R1 loads. By group: ``r1`` -63.0 ps
  (R1's decode, move chains and entry needs into the pop counts), ``r2``,
  ``r2_assign`` and ``r2_free_lists`` -2.2 ps (R2 through the buffer's
  decline into the late pop count and a free list's snapshot head),
  ``recovery_walk`` -60.5 ps (the walk's use of the rename match ports),
  and every other group meets (``r2_map`` +21.5, ``r2_log`` +46.5,
  ``r1_forward`` +43.9, ``c2`` +209.5). Two rounds of fixes in the
  rename pipeline were made: the flight test is registered a cycle ahead,
  the bypass value register is formed before the decline, the root slots
  of the moves come decoded from R1, the operands of R2 are single
  selects, and the buffer tests saturation per entry from registered
  counters. One intermediate run reached -55.2 ps overall with ``r2`` at
  +26.5 ps, but its RTL was changed again and is not the landed one.
  Synthesis of small changes moves the worst path by 100 ps or more, so the
  figures are those of the landed RTL only. The plain build meets 400 MHz
  with +250.5 ps. Layout of the landed RTL is reported in the README.
- ``bypass_mismatch_store_reload`` makes 65 bypasses against the 100 that
  the test asks. The figure is the test's own estimate, not a requirement.
  With random group cuts the trained distance keeps changing, so fewer
  loads are predicted. The run finds and recovers mismatches as intended.

Weaknesses
----------

- In a four-state simulation of the RTL with unknown values on idle data
  inputs, the pipeline's assertion ``a_control_known`` fires: the map write
  valids and the pop counts go unknown. The tests drive known values, and
  the synthesized netlist started from unknown state keeps every control
  output known (``make gates``), so only the assertion sees it.
- ``mispredict_moves`` no longer reaches its cover point
  ``restore_counts_equal`` (a restore that leaves ``committed`` equal to
  ``referenced``), and fails on it. Entries shared only by moves now trim
  as soon as an overwrite commits, so an entry seldom holds ``committed``
  at a restore in that run. ``mixed_sort`` still reaches the point and
  requires it.
- Bypass weaknesses found by the review of its plan: a reload of a
  loop-invariant value chains every bypass onto one register, which
  saturates, and no hint pre-declines a bypass (design review BY-9).
  Sequence rows wrap at 1,024 rows, so an old distance-table entry can
  train a false distance (BY-10). The predictor's dropped-store barrier is
  never retired, so once it is about 1,024 rows old it can block training
  of short distances until the next dropped store.
- The directed test ``bypass_replay_commit_in_flight`` fails its cover
  condition: a load group declined in the cycle in which the commit of its
  producer's row is accepted, or the one after. The test sends the store
  and load groups back to back, and without a replay cycle the load group
  completes before the store's row can commit. The test needs a gap
  between the two groups to reach the case again.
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
  field whose upper bits differ from its low bits. The harness runs of the
  formal build do, and found that the load search tested all five bits of
  rd where that build reads two.
- A zombie that is never released is not caught by the drain checks,
  because a drain waits for the last zombie as the specification states.
  The free-list checks of the harness at the end of each run would see it.
- Mutants cover the predictor (three rows in CI, M37 waived because it
  edits only the text of an elaboration check), the training request of
  commit, the commit side, trim and zombie release of the sharing buffer,
  the share walk of recovery, and with M51 to M56 the share offers, entry
  needs and pre-decline of the rename pipeline, its R2 assignment and the
  bypass unit. The bypass paths of the pipeline itself (value pointers,
  flight test and lookup) hold no row yet, because the draw of M53 and M54
  was kept to its share, decline, pop and hint lines.
- ``.ci/run`` runs 32 of the 43 killed mutant rows. M39 to M50, drawn
  from the sharing buffer, commit's training request and recovery's share
  walk, are killed by their unit testbenches in ``make mutants`` but left
  out of CI: with them one run of ``.ci/run`` took 21 minutes, against the
  aim of ten. Without them it takes about 14 minutes on this machine, most
  of it in the mutant builds beside the tests.
- M53 and M56 change only the cause counted for a share past a full
  buffer, which the buffer then declines itself, so only the event counts
  at the ports show them and ``share_full_counts_group_in_r2`` is the one
  test that kills them. M54 is killed by the invariant that every register
  is free or mapped, which fires before the test's own check of releases.
- M32 and M33 now apply the same fault, because the mutant script finds a
  moved line by its text and both texts resolve to one reset line of the
  free list. The draw also keeps out only the recorded line numbers of
  existing rows, so it can offer a line that an older row mutates at a
  moved number.
- A narrow store that the rename log alone reads back as wide (its stored
  memory kind) was not caught by ``bypass_recovery_store_reload``, with the
  reference model on. A load after a narrow store in its own group takes
  the decoder's memory kind, which that fault leaves right, and no check
  fired for the loads of later groups. Only the decoder variant is kept as
  planted fault P08.
- A bypass from a narrow store (planted fault P08) is caught only by the
  reference model. The harness's own checks pass it, because the
  load-store model validates every bypassed value and flushes on a
  difference.
- ``rmr_rename_pipe.sv`` holds about 680 lines of logic before its
  assertions, past the house limit of about 600, although the bypass, the
  R2 assignment, the dispatch register and the events already sit in modules
  of their own.
- The model does not check the ``stall_*`` events or ``byp_mismatch``, and
  does not check the free and row counts during a recovery, where the
  specification leaves them open. Which moves are eliminated is taken from
  the block and checked against the rules, not predicted. The harness
  checks the four stall events and ``byp_mismatch`` away from resets and
  recoveries, and the register stalls only for groups that offer no share.
  ``stall_recovery`` is not checked.
- The cover points ``producer_committed`` and ``producer_same_group`` take
  the producer by address from the harness's own path, so a load predicted
  from some other producer is counted the same way.
  ``restore_counts_equal`` is read from the live mappings, because the
  buffer's counters cannot be seen at the ports. Its stricter form
  (``restore_counts_equal_early``, a restore before a trim can take the
  entry) is counted but required by no harness run. The directed test
  ``share_restore_between_move_and_redefinition`` covers that timing.
- The snapshot id that the group renamed in the cycle of a recovery takes
  cannot be seen at the ports, so only its ``snap_taken`` and
  ``snap_unavailable`` events are checked.
- The Verilator waiver for ``SYNCASYNCNET`` on ``rst_ni`` is needed because
  ``disable iff`` counts as a synchronous use. It could hide a real
  synchronous use of the reset.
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
