Known issues
============

Each line is a missing feature, a missed or unmeasured target, a failing
test or a weakness found by review, with its reason. Tests that fail for a
reason given here are listed in ``dv/tests/known_failures.list``, so that
``make test`` reports them apart and does not fail on them.

Checks not built or outside CI
------------------------------

- The register invariants are proved by bounded model checking only, to
  depth 11 from reset on the formal build, and ``drain_buffer`` to depth
  12 (see the test plan, Register invariants). Every feature case the
  proofs cover (saturation, a full buffer, bypass and its mismatch flush,
  trim, zombie release, a restore after a trim, the drains) is first
  reached by step 10, so it lies within every proof. Sequences that need more than ten cycles after reset are
  not proved and are checked only in simulation. An allocation past the
  registers a list holds after reset comes at step 12, beyond every proof
  but ``drain_buffer``.
- No proof is by induction. k-induction of ``shared_counts`` failed in its
  induction step on the earlier formal build, from states that no trace from
  reset reaches, because nothing ties the checker's shadow of the µops in
  flight to the rename log, the map table, the snapshots and the commit map,
  and those strengthening invariants are not written. It was not tried
  again. PDR (``abc pdr``) did not converge on ``shared_counts`` in eight
  minutes on the earlier formal build, nor on ``shared_counts`` or
  ``free_or_mapped`` in runs of three to five minutes on the two-row build.
  Each cycle of depth costs the solver several times the one before, and the
  checks of both register classes at once cost several times the sum of the
  classes alone, which is why the tasks are split.
- The formal build has two ROB rows, two-bit counters and one share port, so
  the proofs say nothing of walks over more rows, of wider counters or of
  two roots shared by one group, which the buffer's ports group and rank.
  Only the harness runs of the larger builds check those.
- Mutant M28 (the memory kind of FP stores) is not equal to the design on
  the formal build with memory bypass (``make mutants-equiv``, partition
  ``map_read_fp``). It is killed by ``bypass_pairs.default.s1``, which it
  now names, in place of its first test on the plain build. M03 and M31
  were proved equal and M06 found different on that build again, and the
  default and bypass builds were not run again for these rows. M31 has
  since left the table with the window registers it mutated.
- ``make formal`` runs the three costliest proofs outside CI, in 39
  minutes on three jobs beside the mutant runs on the RTL of release 1.3,
  most of it in ``shared_counts_fp``. CI runs ``make formal-ci``, the cover run
  and the other proofs (see the README).
- ``make coverage`` measures the default and plain builds only. Left
  unreached are the arm of the free list's pointer distance for two
  pointers on the same lap in both builds, and in the default build one
  branch of the bypass's load age, the three branches of the rename log's
  memory-kind function, the lines of ``log_mem`` in R1, and in the sharing
  buffer the clip of a count past the counter limit and the arm of a
  feature test that the default build never takes. Verilator counts the
  lines of ``log_mem`` as never run although the line that calls it runs
  in every cycle, and the memory-kind branches were not looked into. Also
  unreached in the default build is the arm of R1's rs2 pointers for a
  store whose data chain passes a move cut at the share ports, which the
  bypass reads: no test renames a store behind a fifth root's move in its
  own group.
- The plain build's coverage figure rests on 31 listed exclusions, most of
  them logic of the features that build leaves out, the share ports and
  the exception share walk's row search among them. Without them it is
  88.9% of lines and 81.5% of branches (``make coverage``).
- The planted fault P10 (a zombie released again and again) is no longer
  caught by its first run, ``bypass_recovery_store_reload``, which makes no
  zombie since the sharing datapath changed. Of the harness runs, only
  ``zombie_squash_reload`` and ``mismatch_full_rob_dkernel`` make zombies
  often, and both now require zombie releases. The harness does not check
  at the end of a run that every zombie made was released, but the drain
  and free-list checks would see one that never is.

Targets missed
--------------

- Move target. ``replay_moves`` eliminates 89.57% of the eligible moves of
  ``moves.S`` (11,017 of 12,300) in both the default and the
  move-elimination build, against at least 90% (``make test``). Of the
  1,283 moves not eliminated, 1,243 meet the counter limit, 39 belong to a
  root past the four share ports and one finds the buffer full. The
  program keeps many registers shared at once (a nine-way fan-out and
  long-lived sources). The reference model, renaming the same groups with
  no limit but the buffer's 32 entries and 3-bit counters, eliminates
  11,086 (90.13%).
- ``replay_move_calls`` eliminates 99.96% of the eligible moves of
  ``move_calls.c`` in the default build (5 of 11,773 not eliminated), where
  the release before the root ports eliminated all of them (``make test``;
  the 90% target is met). The five moves read a predicted load that is not
  bypassed, and the interface specification (Memory bypass, Sharing)
  renames such moves as ordinary µops. Letting them share the load's own
  new register would keep values right, but the specification was chosen
  as it stands. The move-elimination build eliminates all 11,724.
- ``replay_move_loop`` eliminates 670 moves of the move loop against the
  1,200 that the test asks, and every miss meets the counter limit. The
  loop's move source is never rewritten, and with 3-bit counters and commit
  several groups behind rename the entry returns to the limit after each
  trim. A decline costs no cycle, so the rename rate is not affected:
  ``throughput_move_loop`` renames 6.000 µops a cycle with 1,474 moves
  eliminated, in both builds with move elimination.
- Area ratio. The default build (move elimination and bypass) is 1.469
  times the plain build in ``make synth`` of release 1.3 (19,617 against
  13,356 µm²), against at most 1.2. The commit side's six retire lanes
  take about 235 µm² of the sharing buffer. Two rounds of area work were
  made, the second of which replaced the rename-side slot ports of the sharing buffer by root ports
  and removed the pre-decline and the hints. The architecture's area
  budget splits the 2,660 µm² that the target allows by part, and every
  part but the RAM macros is over its budget. Against the
  plain build the default build adds the sharing buffer (2,849 against
  1,100 µm²), the predictor's logic (153 against 100), the rename log (895
  against 330), the pipeline's bypass, share port, chain and decline logic
  (1,073 against 300), the commit map's training request (167 against 70),
  the map table (32 against 30), recovery with the walk's grouping by
  register (127 against 18) and the free lists' late pop select, deferred
  window shift and decode (255 against none). The timing restructures of
  release 1.3 added 102 µm² to the default build, 59 µm² of it in the
  pipeline. Of the buffer synthesized
  alone in release 1.0, the snapshots took about 895 µm² and the six
  commit lanes with the counters and trim they drive about 895 µm², which
  leaves no room for the 1,100 µm² budget however the rename side is
  built. The log's remaining cost is mostly storage that the features
  read: 252 wide-memory bits, 42 rows of 14 lookup bits and 42 row share
  flags, with their write enables and read selects. The commit map's is
  mostly the six slots' PC and address fields held through C1 and the two
  request registers, which keep training in the cycle after C2.
- ``bypass_recovery_store_reload`` dispatches 2,442 bypassed loads and
  recovers 35 mismatch flushes, against 2,533 and 37 on the release before
  the root ports (``make test``). The run injects random mispredicts and
  group cuts, and runs of nearly equal RTL gave 2,452 to 2,596, so the
  drop was not traced to one change. ``bypass_store_reload`` went from
  1,613 to 1,758 bypassed loads.
- ``bypass_mismatch_store_reload`` makes 63 bypasses against the 100 that
  the test asks. The figure is the test's own estimate, not a requirement.
  With random group cuts the trained distance keeps changing, so fewer
  loads are predicted. The run finds and recovers mismatches as intended.

Weaknesses
----------

- The default build meets the clock in ``make synth`` of release 1.3
  (+7.1 ps before layout, README), but only in the draw of the gates that
  ``make synth`` uses. Synthesis sizes the logic against its own estimate
  of wires, clock tree and port buffers, which gives +5.0 ps, and trades
  the time that estimate leaves for area, so the slacks before repair
  follow the draw as much as the depth of the logic. The other draws
  (``make synth SYN_SEED=1`` to ``7``) give -41.6, -2.9, -70.4, -77.2,
  -5.5, -35.5 and -11.0 ps, a mean of -29.6 ps over the eight draws,
  where release 1.2 gave -90.8, -125, -178 and -82 ps over its first four
  and release 1.0 -68.7, -106, -6 and -119 ps. The paths that miss in
  those draws run from R2's registers through the share ports, the
  buffer's match and the declines into the map snapshots, the buffer's
  tags and snapshot counters and the free lists' rows, from R1's decode
  register through the bypass decision into R2's bypass state, and in one
  draw through the recovery's share walk. Every stage group meets in the
  draw of ``make synth``. Layout meets 400 MHz (``make pnr``, README).

- Bypass weakness found by the review of its plan: a reload of a
  loop-invariant value chains every bypass onto one register, which
  saturates, and the buffer declines each such bypass at the limit (design
  review BY-9).
- The predictor's age sweep clears every distance-table entry once a lap of
  the sweep (at least 128 cycles) passes without a training request. Where
  commit advances fewer than R rows in that time, a load after the gap
  loses a producer it could have trained on. The bound on entry age rests
  on commit advancing at most one sequence row a cycle. The unit testbench
  also sends some rows out of commit order, where the bound does not hold,
  so those requests check the rules only and not the absence of aliases.
- The age sweep takes a read port from a training load once a word has
  waited three cycles, and its clears take a bank's write port. Both are
  counted in ``train_dropped``.
- The age sweep's clears take a bank's write port from training at the same
  edge, and every store write lost this way moves the barrier. Among stores
  to scattered doublewords, one a row, 160 of 440 training writes are lost,
  and a load eight rows after its store is predicted in 0 of 40 iterations
  against 40 of 40 when the other stores go to a few fixed doublewords
  (``review5_sweep_clears_store_stream``, which fails). A fix that gives
  training writes priority was built and measured but is not in release
  1.0, for its timing in ``make synth`` and a review it has not had
  (design review BY-12).
- A load write lost to an age-sweep clear does not move the barrier, even
  where the load was forwarded from the older store of its own request at
  the same index and its write stands for that store. A later load of the
  address can then train a distance to the producer before the store and
  mismatch until it is trained again. Found by reasoning after the review
  of the age sweep, whose ``review5_displaced_forwarded_load`` saw no wrong
  prediction in 400 iterations. Not fixed.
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
- The reference model accepts ``trim`` raised or not in a cycle in which
  the only entry that qualifies is freed by a commit in C2 of that cycle.
  The interface specification (Rules of the buffer) lets the trim and the
  commit act together there, so the event is fixed, but the model does not
  check it. Found by reasoning, not by a failing run. Not fixed.
- A bypass of p0 past the share ports is checked only by the directed
  tests ``bypass_p0_*``, on the default build and, behind a single move,
  on the formal build. The reference model follows ``byp_load`` without
  the predicted producer, so it passes a load declined for the ports where
  a p0 bypass is due, and the random and harness runs rely on it (design
  review PZ-5).
- A zombie that is never released is not caught by the drain checks,
  because a drain waits for the last zombie as the specification states.
  The free-list checks of the harness at the end of each run would see it.
- M67 is waived by reasoning only (see the mutants table), not by a
  proof.
- In an earlier run of ``.ci/run``, the builds of the commit training
  testbench and of ``dv/unit/idle_unknown`` ran past the build time-out of
  ten minutes on a machine shared with other jobs. The time-out is now half
  an hour, and the run of this release passed with it in 19 minutes.
- The sharing buffer's unit testbench does not check the buffer's answers
  on a joining port, which the pipeline never reads and neither the
  interface specification nor the architecture defines.
- ``make equiv-revision`` proved the rename pipeline with its share ports
  and R2 state in modules of their own equal to the pipeline before the
  split in the plain build (1,828 partitions). In the default build the
  proof was stopped unfinished after 40 minutes on three jobs: 425 of 3,033
  partitions were proved, none differed, and each partition of the decline
  outputs took about a quarter of an hour. The test, coverage and formal runs
  above ran on the split RTL.
- M32 and M33 now apply the same fault, because the mutant script finds a
  moved line by its text and both texts resolve to one reset line of the
  free list. M51 and M64 do the same on one operand select line of R2,
  and M01 and M15 on the clear of the window count when the head jumps,
  where M01 was drawn on the head's own jump, which lines added above it
  in release 1.3 moved further from its recorded line.
  The draw also keeps out only the recorded line numbers of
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
- The model does not check the ``stall_*`` events or ``byp_mismatch``, and
  does not check the free and row counts during a recovery, where the
  specification leaves them open. Which moves are eliminated is taken from
  the block and checked against the root, port and buffer rules. Where a
  predicted load was not bypassed, its value register cannot be seen, so a
  later root of its group may be declined for the ports or accepted, and
  the load's own shares may count under any decline cause. For the same
  reason the model does not check that a bypass read from a store of its
  group through a declined move is declined with that move. The harness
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
- Whether a predicted load whose producer leaves flight, or whose value
  register is p0, holds a root number is left free by the specification,
  so a group with more roots than ports around such a load has two allowed
  outcomes. The reference model tries the load without a number, at its
  own slot and at the first move that reads it, and accepts any of them.
- The formal build has one share port, so its groups reach the port limit
  but never join two roots on one register. Joined roots are checked only
  by the sharing buffer's testbench, the pipeline's assertions and the
  harness and directed runs.
- The elaboration check reads the clock gate wrapper as a black box, and
  then warns that registers clock it through the enables. The warnings are
  expected and the check passes.
- The free-list eqy template has no row that it must find different. M01,
  which it once found different, now gets no answer from it on the formal
  build (``make mutants-equiv``, 112 s): the bounded proofs of the head's
  next value in both lists end undecided. M01 is killed by the free list's
  unit testbench, so it is not listed as different.
- The sharing buffer's unit testbench reads the buffer's state by name and
  was written with the buffer. Its expected values come from its own model
  of the rules, not from the design.
