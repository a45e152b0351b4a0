Design review
=============

The plan was reviewed before any design work by reviewers who had no part in
it and were given only the requirements and the plan. They worked concrete
cases through it and reported faults that they could show. A second review
of the plan added five cases (SR rows). The plan as built, which changed the
recovery points, the row lengths and the free-list window, was reviewed
again in the same way from the interface specification and the architecture
note alone (PR rows). The table keeps each finding with its
fix and the test or run that covers it. A finding whose part is not built in
this release names the test that the test plan holds for it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Commit retires slots 0 and 1 of a row, then a recovery names slot 2.
       The row was freed only when its last slot committed, so it never
       retired, or commit later released registers that the walk had put
       back in the map.
     - data corruption or hang
     - A row length counts the slots not yet undone. Undoing a row's
       squashed slots cuts its length, and if commit has already passed the
       kept slots the row is freed and the commit position moves on. Commit
       never goes past a row's length.
     - directed tests ``dr1_mismatch_cut_row`` and
       ``dr1_branch_commits_in_walk``; recovery unit testbench
   * - DR-2
     - A bypass share is made in R2 after commit has released the producer's
       register, because the in-flight test ran in R1.
     - data corruption
     - Test flight in R2 in the cycle the share is made. Commit reaches C2
       at least one cycle after acceptance, so the overwriter's commit finds
       the new entry.
     - not built; test plan ``bypass_replay_commit_in_flight``
   * - DR-3
     - Eight committed overwrites of a register shared seven times carry the
       3-bit ``committed`` counter to 0, so the register leaks.
     - leak
     - Free test on a 4-bit next value. Stored ``committed`` never exceeds
       ``referenced``.
     - not built; test plan ``share_chain_past_saturation``
   * - DR-4
     - A snapshot captured from the buffer's old state in the cycle commit
       frees an entry keeps a stale valid bit, and a restore later revives
       it for another register.
     - leak
     - A snapshot takes the buffer's next state, after that cycle's frees,
       zombies and trims.
     - not built; test plan ``share_capture_beside_free``
   * - DR-5
     - An exception during a walk walked every in-flight row again from the
       unchanged tail, so rows already walked were subtracted twice.
     - data corruption
     - The tail moves back with each row undone and to the snapshot's row
       at a restore. An exception copies the architectural map and heads and
       cuts the log at the commit position, and its share walk starts from
       the current tail.
     - directed test ``dr5_exception_in_walk``; recovery unit testbench.
       The share part is not built (test plan ``share_exception_mid_walk``).
   * - DR-6
     - R2 read the 223-entry list array and followed move chains serially,
       about 29 gate levels against about 16 at 2.5 ns.
     - timing
     - Six-register free-list windows in flops, R1 pointers resolved before
       R2, one operand select in R2.
     - ``make synth``: R2 assignment and select +191 ps, R1 map read and
       forwarding +748 ps, C2 +420 ps, snapshot restore +191 ps
   * - DR-7
     - The R1 prediction path ran from the macro through a 252-way log read,
       about 24 levels beyond the macro.
     - timing
     - Distances are a row difference and a slot; the whole producer row is
       read in R1 and the slot picked in R2.
     - not built
   * - DR-8
     - A loop that moves from a register that is never rewritten saturates
       its entry after seven moves, and every later group replays.
     - throughput and move target
     - Trim, a per-mapping saturation hint and a registered free-entry count
       for pre-decline.
     - not built; test plan ``share_loop_source_never_rewritten``
   * - DR-9
     - The plan summed the feature flops wrongly and the area ratio came to
       1.2 to 1.27.
     - area target
     - Fewer log bits per slot, history returned with commit, smallest
       macros, both builds reported part by part.
     - ``make synth`` reports both builds by unit; the ratio is not
       meaningful until the features are built
   * - DR-10
     - Every predictor table saw a prediction read and a training read and
       write each cycle, so training never drained.
     - bypass never learns
     - Training needs no read, writes only on change and takes the port
       from prediction; at most one load and one store trained per row.
     - not built
   * - DR-11
     - A distance of 60 rows wraps onto an unrelated row in flight and a
       mismatch recurs every iteration.
     - repeated flushes
     - Distances of 42 rows or more are never trained, and R2 checks the
       row difference against the load's distance from the commit row.
     - not built; test plan ``bypass_distance_42``
   * - SR-1
     - A bypass mismatch on slot 0 of the oldest row with all 42 rows in
       flight named "the µop before the load" in a row that had become the
       youngest, so nothing was undone and rename hung.
     - hang
     - A recovery point is (row, kept slots). A mismatch at (r, 0) gives
       (r, 0), which squashes row r and every younger row and makes r the
       next row.
     - directed test ``review_mismatch_all_rows``; recovery unit testbench
   * - SR-2
     - Trim took a reference that belonged to a bypassing load still in
       flight; the load's squash then drove ``referenced`` below zero.
     - leak
     - Count retired sharers per entry and trim only against them (rule in
       the interface specification, section on sharing rules).
     - not built; test plan ``share_trim_then_squash``
   * - SR-3
     - A mispredict resolve arriving at the point of the recovery in
       progress was ignored, so its snapshot stayed live and was later
       restored with stale heads.
     - data corruption
     - Every resolve of an unsquashed branch frees its snapshot, deferred
       until the recovery in progress ends.
     - directed test ``review_mismatch_after_branch``; recovery unit
       testbench
   * - SR-4
     - A retargeted walk met a row already cut to the first branch, and a
       restore left the snapshot's row at full length, so slots were
       skipped or undone twice.
     - data corruption
     - Row lengths count slots not yet undone. A restore cuts the
       snapshot's row after its branch, and a walk cuts each row as it
       undoes it.
     - directed tests ``review_retarget_cross_row`` and
       ``review_restore_then_walk``
   * - SR-5
     - A saturation hint set during a brief stall stayed on a long-lived
       mapping and blocked every later elimination from it.
     - move target
     - Clear every hint when trim, restore or walk lowers a saturated
       ``referenced`` counter (rule in the interface specification).
     - not built; test plan ``share_hint_cleared_after_trim``
   * - PR-1
     - A correct resolve during a walk keeps its snapshot until the recovery
       ends, the branch commits, and a retarget then measures ages from the
       new commit row, so the stale snapshot looks young and is restored.
     - data corruption
     - Held by the design: during a recovery, ages stay measured from the
       commit row of the first acceptance, so a committed branch stays
       older than any new point. The architecture note now says so.
     - directed tests ``pr1_retarget_in_walk``,
       ``pr1_mispredict_after_walk`` and ``pr1_exception_in_walk``
   * - PR-2
     - In refill mode the window read at head + i, so after a pop of p it
       held at most six less p registers while the list held more, and a
       group that the list could cover stalled a cycle.
     - throughput
     - Read at head + window count + i in every cycle. The interface
       specification states which registers a group can take.
     - free-list unit testbench
   * - PR-3
     - The interface freed row r on a cut whenever its kept µops had
       committed, which is true of k = 0 at any row, so rows between the
       commit row and r would be skipped.
     - specification fault
     - The rule names the commit row and the commit slot, as the log
       already does.
     - directed tests ``dr1_mismatch_cut_row`` and
       ``review_mismatch_all_rows``
   * - PR-4
     - The architecture note walked the point's own row even when it held
       no squashed µop, while the interface did not count it.
     - documents disagree
     - The note now skips that row, as the design does.
     - directed test ``recovery_last_slot``
