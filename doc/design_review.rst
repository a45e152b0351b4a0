Design review
=============

The plan was reviewed before any design work by reviewers who had no part in
it and were given only the requirements and the plan. They worked concrete
cases through it and reported faults that they could show. A second review
of the plan added five cases (SR rows). The plan as built, which changed the
recovery points, the row lengths and the free-list window, was reviewed
again in the same way from the interface specification and the architecture
note alone (PR rows). The sharing design (the buffer's rules, trim with a
bias in place of snapshot decrements, the exception share walk and the
pre-decline) was reviewed the same way, from the requirements, the
architecture, the interface specification and the contract between the
units, before it was integrated (SH rows). The memory bypass plan, with the
predictor's training rules and the contract between its units, was reviewed
the same way before it was built (BY rows). The change that renames a
declined share in the cycle its group completes, counts buffer entries by
root and trims entries without a bypass share on ``committed`` alone was
reviewed the same way from the requirements, the interface specification
and the plan (DC rows; DC-1 was found while the plan was written). The lean
sharing datapath (root ports, no pre-decline and no hints) was reviewed the
same way from the requirements, the architecture and the interface
specification (LS rows). The later changes that join roots naming one
register, rename the moves of a predicted load left without its bypass as
ordinary µops, and answer a port without its count were reviewed the same
way from the requirements, the interface specification and the
architecture (LS-9 to LS-13). The predictor's age sweep, its dropped-store
barrier and the choice of the trained load and store at commit acceptance
were reviewed the same way after they were built, from the interface
specification and the architecture note (BY-11 to BY-14). A leak of
buffer entries found in release 1.0 (RL-1) was fixed by retiring every
committed share on a lane of its own, and that change was reviewed the
same way from the requirements, the interface specification and the
architecture note (RL-2 to RL-7). The review found no fault in the retire
rule and worked 17 cases through it, among them six retires of one entry
at the counter limit with a trim, retires beside a restore, a walk and an
exception with the buffer full, and a register freed and shared again
while an older sharer commits. A load bypassed from a p0 value past the
share ports (PZ-1) was fixed by testing in R1 whether the group ahead holds
p0 and by selecting R1's numbers and counts by the bypass decision, and
that change was reviewed the same way from the requirements, the interface
specification and the architecture note (PZ-2 to PZ-5). The timing
restructures of the same release, which ground the walk's rows and test
the snapshots a cycle ahead, shift the free-list windows by the late pops
in the next cycle and rank new registers in the buffer from sets of lower
ports, keep every cycle at the ports. They were reviewed the same way from
the interface specification and the architecture note (TR rows), and
fifteen cases were worked through them, among them a retarget in the last
walk cycle, an exception as the row tail wraps, a head restore right after
a pop with declines and four new registers with three entries free. The review found
no fault in the block's rules and worked eleven cases through them, among
them a p0 bypass from a load itself bypassed to p0, a p0 bypass whose
producer leaves flight while its group waits in R2, and six roots around
a bypassed load. The timing restructures of release 1.3 decode the group as R1 loads
it, take the late pop counts of the free lists as thermometers, clip the
free count at 13, form R1's chain stops and move selects for both bypass
outcomes, rank shares at their targets from counts of sets of lower ports
made ahead, and register the flight failure and the bypass slots. They
keep every cycle at the ports, and were reviewed from the architecture
note and the change to the RTL against the release before (TR-5). The
review found no fault in the logic. It ran the free list and the share
ports against their earlier forms in lockstep (200,000 random cycles in
each of five list sizes, and 300,000 random port vectors, about 31,000 of
them with two or more joins), ran the sort on every input of up to eight
bits, and worked R1's two outcomes, the flight test across stalls and
kills, and the builds without a feature through by hand. The table keeps
each finding with
its fix and the test or run that covers it. A finding whose part is not
built in this release names the test that the test plan holds for it.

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
     - directed test ``bypass_replay_commit_in_flight``
   * - DR-3
     - Eight committed overwrites of a register shared seven times carry the
       3-bit ``committed`` counter to 0, so the register leaks.
     - leak
     - Free test on a 4-bit next value. Stored ``committed`` never exceeds
       ``referenced``.
     - directed test ``share_chain_past_saturation``; sharing buffer unit
       testbench (six commit lanes on one entry)
   * - DR-4
     - A snapshot captured from the buffer's old state in the cycle commit
       frees an entry keeps a stale valid bit, and a restore later revives
       it for another register.
     - leak
     - A snapshot takes the buffer's next state, after that cycle's frees,
       zombies and trims.
     - directed test ``share_capture_beside_free``; sharing buffer unit
       testbench
   * - DR-5
     - An exception during a walk walked every in-flight row again from the
       unchanged tail, so rows already walked were subtracted twice.
     - data corruption
     - The tail moves back with each row undone and to the snapshot's row
       at a restore. An exception copies the architectural map and heads and
       cuts the log at the commit position, and its share walk starts from
       the current tail.
     - directed tests ``dr5_exception_in_walk`` and
       ``share_exception_mid_walk``; recovery unit testbench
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
     - ``make synth`` (R1 stage group)
   * - DR-8
     - A loop that moves from a register that is never rewritten saturates
       its entry after seven moves, and every later group replays.
     - throughput and move target
     - Trim, a per-mapping saturation hint and a registered free-entry count
       for pre-decline. A decline costs no cycle (DC rows).
     - directed test ``share_loop_source_never_rewritten`` and harness run
       ``throughput_move_loop``
   * - DR-9
     - The plan summed the feature flops wrongly and the area ratio came to
       1.2 to 1.27.
     - area target
     - Fewer log bits per slot, history returned with commit, smallest
       macros, both builds reported part by part.
     - ``make synth`` reports both builds by unit; with move elimination
       alone the ratio is over 1.2 (known issues)
   * - DR-10
     - Every predictor table saw a prediction read and a training read and
       write each cycle, so training never drained.
     - bypass never learns
     - Training needs no read, writes only on change and takes the port
       from prediction; at most one load and one store trained per row.
     - predictor and commit-training unit testbenches; harness run
       ``bypass_store_reload`` counts the bypasses
   * - DR-11
     - A distance of 60 rows wraps onto an unrelated row in flight and a
       mismatch recurs every iteration.
     - repeated flushes
     - Distances of 42 rows or more are never trained, and R2 checks the
       row difference against the load's distance from the commit row.
     - directed test ``bypass_distance_42``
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
     - Count retired sharers per entry and trim only against them, in the
       builds with memory bypass. A move always reads a mapping whose
       overwriter is younger, so without bypass a committed overwrite is
       enough (finding SH-6).
     - directed test ``share_trim_then_squash``; sharing buffer unit
       testbench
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
       ``referenced`` counter, and let that clear win over a set in the
       same cycle.
     - directed tests ``share_chain_past_saturation`` and
       ``share_loop_source_never_rewritten``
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
   * - SH-1
     - A snapshot taken in R2 stored the buffer's next state, which counts
       the shares of slots younger than its branch, so a restore left an
       entry that never freed.
     - leak
     - A capture leaves out the shares of the ports after the snapshot's
       slot, and an entry only those ports allocate is not held.
     - sharing buffer unit testbench (random snapshot slots)
   * - SH-2
     - Commit freed an entry in the cycle a restore made it a zombie, so
       the register was released twice.
     - data corruption
     - The commit free wins over the restore rule.
     - sharing buffer unit testbench
   * - SH-3
     - The exception share walk had no length bound in the commit row, and
       its range against the exception's own cut was undefined.
     - data corruption or leak
     - The walk starts from the tail and row lengths as they stand at the
       copy, and the commit row's length is kept from before the cut.
     - recovery unit testbench; directed test ``share_exception_mid_walk``
   * - SH-4
     - The specification kept "the source register of the first offer" in a
       replay, which is wrong for a root allocated in the same group.
     - specification fault
     - Reworded: the share keeps its source, which is the replayed µop's
       register when the root was allocated in the group.
     - directed tests ``share_chains`` and ``share_decline_replay``
   * - SH-5
     - Trim skipped every entry named by a port in the cycle, so the entry
       of a loop-invariant source was never trimmed at full rate.
     - move target
     - Every qualifying entry is trimmed each cycle, merged with that
       cycle's shares and commits.
     - directed test ``share_loop_source_never_rewritten``; sharing buffer
       unit testbench
   * - SH-6
     - Only the oldest sharer of a commit is retired, so entries whose
       sharers commit together are never trimmed.
     - move target
     - Without bypass the trim needs only a committed overwrite. In the
       builds with bypass only an entry that a bypass has shared needs a
       retired sharer (bypass bit per entry, see DC-5).
     - harness runs ``replay_moves`` and ``movelim_replay_moves``
   * - SH-7
     - A hint set when ``referenced`` was below the limit survived a replay
       that a recovery discarded, and blocked later moves for good.
     - move target
     - A hint is set only when the declined share's entry was already at
       the limit.
     - sharing buffer unit testbench (``share_limit_o``)
   * - SH-8
     - The contract did not say that a pre-declined move ends a move chain.
     - specification fault
     - Stated in the interface specification.
     - directed test ``share_chains``
   * - SH-9
     - The free-entry pre-decline could refuse a move from p0, which is
       always eliminated.
     - specification fault
     - Moves from p0 are counted but never pre-declined.
     - directed test ``share_move_from_p0``
   * - SH-10
     - Trim was gated by the capture signal, which comes at the end of the
       decline path, and the free-entry count waited for the apply.
     - timing
     - Trim no longer depends on capture (the bias keeps capture exact), and
       shares, allocations and the count are applied by a late select.
     - ``make synth``
   * - BY-1
     - With all 42 rows in flight the tail row equals the commit row, and
       the flight test (load row less producer row, against load row less
       commit row) failed for every producer, so no bypass was made while
       rename waited for rows.
     - bypass count
     - The test compares the producer's age from the commit row with the
       rows in flight.
     - directed test ``bypass_rows_full``
   * - BY-2
     - Only the youngest store of a commit is trained. In a loop of ld,
       sd to the same address and a second sd, the first store never wrote
       its entry, the load learned the previous load as its producer, and
       every third iteration flushed on a mismatch.
     - repeated mismatch flushes
     - A bank conflict drops the load's write, never the store's. The
       predictor keeps the sequence number of the youngest dropped store,
       and an entry older than it trains nothing.
     - predictor unit testbench (``barrier`` and ``bank`` cases)
   * - BY-3
     - The refetched group after a mismatch lost its lookup to a training
       write, so its mismatch mark never reached the provider and the load
       mismatched again.
     - repeated mismatch flushes
     - The first group after a mismatch always gets its lookup. Training
       writes due in that cycle are dropped and counted.
     - predictor unit testbench (``first`` case)
   * - BY-4
     - The contract did not say whether setting or clearing the no-bypass
       flag wins when a group is loaded into R1 in the cycle the mismatch
       is accepted.
     - specification fault (hang if built the other way)
     - The set wins. Only a group loaded without a recovery in that cycle
       clears the flag.
     - assertion in ``rmr_rename_bypass``; harness runs with mismatches
   * - BY-5
     - A mismatch retargeted by an older mispredict put its mark on the
       branch target's group and cleared an unrelated provider.
     - bypass count
     - A later recovery of another kind clears the flag.
     - directed test ``bypass_mismatch_rule_cancelled``
   * - BY-6
     - Zombie release was not specified at the ports, so the model could
       not predict the registers allocated after a zombie, and the drain
       rule was wrong while zombies were pending.
     - specification fault
     - Cycle, order and lane of a zombie release stated in the interface
       specification; the drain rule excludes pending zombies.
     - directed test ``bypass_mismatch_zombie``; model checks every release
   * - BY-7
     - The exception share walk was specified for move elimination only.
     - specification fault
     - Stated for every build with sharing and for bypass shares.
     - directed test ``bypass_exception_buffer_full``; harness run ``bypass_recovery_store_reload``
   * - BY-8
     - The bypass adds about 2,000 µm² (macros 712, about 1,985 flops, a
       third whole-row log read), so the area ratio reaches about 1.45.
     - area target
     - Commit carries only the trained load's and store's PC and address
       past C1. The miss is listed in the known issues.
     - ``make synth``
   * - BY-9
     - A reload of a loop-invariant value chains every bypass onto one
       register, which saturates, and no hint pre-declines a bypass.
     - throughput
     - No hint for a bypass. A decline now costs no cycle (DC rows) and
       is counted.
     - ``byp_declined`` and ``decline_saturated`` counts of the harness runs
   * - BY-10
     - Ten-bit sequence rows alias for entries older than 1,024 rows, so an
       old distance-table entry trains a false short distance. The barrier
       register aliases the same way and, once about 1,024 rows old, blocks
       short distances until the next dropped store.
     - bypass count
     - An age sweep reads the table through idle ports and clears entries
       two 64-row granules behind the latest request, or all entries after
       a lap without requests, which keeps every entry under 899 rows old.
       A request R rows past the barrier retires it, as do two laps
       without requests.
     - predictor unit testbench (``wrap`` and ``barrier_age`` cases)
   * - BY-11
     - A row holds sd X, ld X, sd Y and sd Z, and the next row ld X. Commit
       trains sd Z and drops sd X and sd Y. The request's own barrier was
       its youngest dropped store only when that store was older than the
       load, so sd Y left the load to the register, and sd X barred
       nothing. The next row's ld X then learned a distance of one row to
       the previous ld X instead of its own row's sd X, and was predicted
       in 9 of 12 iterations where it should never be.
     - repeated mismatch flushes
     - The request's barrier is the youngest of its dropped stores that are
       older than the load, or the register when there is none. The
       register still takes the youngest dropped store. Commit finds both
       from the memory kinds read at acceptance.
     - directed test ``review5_barrier_older_dropped_store``; commit
       training and predictor unit testbenches
   * - BY-12
     - An age-sweep clear takes its bank's write port, so a training write
       to that bank at the same edge is lost, and each lost store moves the
       barrier. In rows of ten with sd X in row 0, ld X in row 8 and one
       store a row to scattered doublewords, 160 of 440 training writes
       were lost and ld X was predicted in none of 40 iterations, against
       40 of 40 with fixed doublewords.
     - accuracy
     - None in this release. A held clear per bank (its word, the lanes
       still to clear and a wait count, forced after three edges, with no
       age read while a clear stays held) was built and measured but not
       merged: the stream was predicted in 40 of 40 iterations with 27 of
       440 writes lost, the predictor logic grew from 157 to 181 µm²,
       ``make synth`` gave -155.6 ps against -68.7 ps with R1 and R2
       missing on paths outside the predictor, and the held clear adds a
       path from the RAM's read data to its read enable. It also had no
       review of its own. The case is listed in the known issues.
     - directed test ``review5_sweep_clears_store_stream`` (fails, listed)
   * - BY-13
     - Read literally, the rule that a training write holds off a lookup
       and the rule that the first group after a mismatch drops the
       training writes of its cycle include the store distance table. With
       a store committed every cycle no lookup would then be made, and a
       store write dropped by the second rule would leave a stale entry
       that no barrier covers.
     - specification fault
     - Both rules are stated for the base, short and long tables only. The
       distance table's writes are never held off or dropped by them, so
       they never move the barrier, which is what the RTL does.
     - none (the timing cannot be set up at the ports)
   * - BY-14
     - A commit of three µops from (7, 0) and a mismatch flush at (7, 1)
       arrive in one cycle. Commit releases the old mappings of slots 1
       and 2 and writes the architectural map, while the recovery squashes
       the same µops and hands their registers back to the list, which
       leaves a register free that the architectural map names. No rule
       forbade the case.
     - specification fault (data corruption if a core does it)
     - A mismatch flush must name a µop at or past the commit position
       after that cycle's commit, as an exception does. The recovery
       asserts it (``a_mismatch_not_committed``).
     - the assertion in every unit, directed and harness run with the
       recovery; the harness never commits a load that it will flush
   * - DC-1
     - A declined share takes a spare register placed after the group's
       ordinary allocations. A walk or restore to a branch between the
       declined move and a younger allocating slot then returns the
       declined move's live register to the list and keeps the younger
       slot's register, because a head pointer stands only for a slot-order
       prefix of the group's allocations.
     - data corruption
     - Declined shares take registers in slot order, and every later
       allocation of the class moves up by the declines below it, picked
       late from W + 1 candidates formed early.
     - directed tests ``decline_each_slot``,
       ``decline_snapshot_branch_older``,
       ``decline_snapshot_branch_younger`` and
       ``decline_resolve_mispredict``
   * - DC-2
     - A load bypassed from a producer whose value register is p0 was not
       counted in the register stall. When the producer left flight while
       the group waited, the load and a move reading it allocated
       registers that the list did not hold.
     - data corruption
     - The stall counts the bypassed load and every move reading it,
       whatever the value register, and R1's p0 view of the group
       completing R2 comes from its final outcome.
     - directed test ``review_p0_bypass_leaves_flight``; free-list
       assertion that the pops never exceed the window
   * - DC-3
     - A decline moves every later allocation of its class, and only the
       operands were planned to follow. The buffer's new entry was tagged
       with the register a declined move now owned, so the shared register
       lost its entry and was released while mapped.
     - data corruption
     - Every use of an allocated register takes the final one. The buffer
       groups and matches on the early register and writes the new entry's
       tag from the final one.
     - directed test ``review_decline_shifts_allocation``
   * - DC-4
     - A snapshot took ``referenced`` plus every offer older than its
       branch, so a declined move at the limit wrapped the snapshot counter
       to zero and a restore freed a live entry.
     - data corruption
     - A snapshot takes only the accepted shares older than its branch.
     - directed test ``review_snapshot_after_decline``
   * - DC-5
     - With trims at ``retired`` zero, ``retired`` wrapped to 7, and a
       later bypass share let the entry trim to zero while the load could
       still be squashed, which leaked its register.
     - leak
     - A trim lowers ``retired`` only when it is at least one.
     - directed test ``review_retired_floor``; buffer assertion that
       ``retired`` never wraps
   * - DC-6
     - No reset value was planned for the bypass bits and shared hints.
     - specification fault
     - Reset clears both, as the Reset section states.
     - directed and harness reset tests
   * - DC-7
     - The shared hint was planned on all 24 map read ports, where only the
       rs1 and rs2 reads can feed a move or a store's value register.
     - area
     - R1 reads it on the rs1 and rs2 ports only.
     - ``make synth``
   * - LS-1
     - A store of the group whose data register slot 0 allocates is the
       producer of a bypass, and a move of the group reads the same
       register. The load's root and slot 0's root name one register that
       the group allocates, the duplicate compare skipped allocated ports,
       and two entries were taken for one register.
     - data corruption
     - R2 compares the early registers of all ports, allocated ones
       included, and the later port joins the lower one, so one entry takes
       both. The interface specification names the case.
     - directed test ``review_ls1_store_data_allocated``, and the buffer
       assertions ``a_ports_distinct`` and ``a_unique_tags`` in every
       directed and harness run
   * - LS-2
     - ``moves.S`` loses the shares of roots past K and of roots that name
       a lower root's register, which the K table did not count.
     - move target
     - Roots that meet on one register join instead of being declined,
       because declining them lost moves of ``move_calls.c`` in the
       harness. K stays 4, and the built RTL's figures are recorded in the
       known issues.
     - ``replay_moves``, ``movelim_replay_moves``
   * - LS-3
     - The estimate leaves about 2,890 µm² over the 2,660 µm² allowance,
       and the plan named no cut for it. The allowance was written two ways.
     - area target
     - The miss is listed in the known issues against the requirement's
       figure. The allowance is written as 2,660 µm² throughout.
     - ``make synth``
   * - LS-4
     - The walk's read-ahead cycle held the next-row choice, the log read,
       the pairwise compares, the numbering and the port register select in
       series, about 24 levels.
     - timing
     - Only the compare bits are registered beside the row. Numbering and
       the port registers are formed in the walk cycle.
     - ``make synth`` (group ``recovery_walk``)
   * - LS-5
     - A bypass port at an entry with no headroom has count 1 and accepted
       0, and the plan set the bypass bit from the count.
     - throughput
     - The bit is set when the accepted count is nonzero.
     - directed test ``review_ls5_bypass_declined_at_limit`` and the sharing
       buffer unit testbench
   * - LS-6
     - A bypass of p0 cannot be known in R1, so R1 may number its root,
       and a model that gives it none numbers later roots one lower.
     - specification fault
     - The numbering of a p0 bypass and of the moves that read it is left
       free, like that of a producer that leaves flight.
     - directed test ``review_ls6_p0_bypass_numbering``, whose model accepts
       either numbering
   * - LS-7
     - The K table's text said "numbered K or later" for counts of roots
       numbered above K.
     - documentation
     - The text says "above K".
     - none needed
   * - LS-8
     - In the formal build K equals W, so no group can exceed the ports and
       the proofs never reach the port limit or the bound per walked row.
     - verification gap
     - The formal build has one share port.
     - directed test ``review_ls8_one_port`` and the formal build's directed
       and harness tests; the proofs are run with the formal environment
   * - LS-9
     - x1 maps to P, which has no entry. A store of x1 is followed by a
       filler row and by the group ``mv x2,x1 ; ld x3 ; mv x4,x3``, whose
       load is predicted from the store, so the roots of the move and of
       the load join on P. The store commits while the group is in R1 or
       waits in R2, and the bypass fails the flight test. Its port was
       still joined to the move's port, which offered the shares of the
       load and of its reader too. The assertions ``a_port_count`` and
       ``a_port_accepted`` fired, and without them P kept its entry after
       every mapping was overwritten.
     - leak
     - Only a port that offers a share joins a lower port, so a bypass port
       that fails the flight test adds no count, rank shift or mask to its
       target. The gate is made from registered bits (the offer bits and
       the registered flight result), so it settles beside the port
       compares and adds nothing after them on R2's decline path. Both
       assertions are kept.
     - directed tests ``review_joined_bypass_leaves_flight`` and
       ``review_joined_bypass_commit_in_r1``
   * - LS-10
     - x3 maps to Q at ``referenced`` 7. In ``mv x5,x3 ; sd x5,0(x10) ; ld
       x7,0(x10) ; mv x8,x7`` the load is predicted from the store. The
       move is declined at the limit and the store's data is its new
       register w, which the specification gave the bypass with a new
       entry. R2 names the bypass port by its early register Q and joins it
       to x3's root, so the load and its reader are declined at Q's limit.
     - throughput (a lost bypass and move, and events that differ from the
       specification)
     - The interface specification states the design's rule: such a bypass
       takes the moves' root register and ranks after the moves, like a
       move through a declined move, so it is declined with them under
       their cause. We kept the RTL, because naming the port by the store's
       data after the late decline select would put the declines ahead of
       the port compares and a second buffer match into R2, whose decline
       path was the second-worst in ``make synth``. The reference model
       cannot see the value register of a load that is not bypassed, so it
       does not check the rule. The architecture note names the case.
     - directed test ``review_store_data_through_declined_move``, with its
       expectations changed to the stated rule
   * - LS-11
     - x1 maps to P at ``referenced`` 6, and ``mv x2,x1 ; ld x3 ; mv
       x4,x3`` has its load predicted from a store of x1. The buffer
       accepts the move and declines the bypass. One sentence of the
       interface specification declined the reader with the load
       (``decline_saturated`` 2), and another renamed the readers of every
       load not bypassed as ordinary µops without a share
       (``decline_saturated`` 1).
     - documentation
     - The specification lists where a bypass is dropped. The readers of a
       bypass that the buffer declines are declined shares counted under
       its cause, which is what the design does. Only a load dropped before
       the buffer (a producer of the wrong kind or class, or not in flight)
       leaves its readers without a share and uncounted.
     - directed test ``review_bypass_declined_with_reader``
   * - LS-12
     - Four moves of other registers take the four ports, and a bypassed
       load and a move that reads it follow. Declines and the
       ``decline_ports`` row counted the reader as a share of a root
       numbered above K (``decline_ports`` 2), where the Memory bypass
       section and the design give 1.
     - documentation
     - Declines and the ``decline_ports`` row say that a move that reads a
       load declined for the ports makes no share and is not counted.
     - directed test ``ports_bypass_among_roots``
   * - LS-13
     - The architecture note still had the buffer answer each port with
       min(count, headroom), the pipeline decline a slot by its rank in its
       own root, and no two ports name one register.
     - documentation
     - The Sharing buffer section describes the answer as a thermometer of
       ranks formed without the count, the joined bit, and ranks taken over
       the joined order of one register.
     - none needed
   * - RL-1
     - A loop of ``ld x1,0(x2) ; addi x3,x3,1`` and ``addi x2,x3,0 ; ld
       x1,0(x2)`` with every load bypassed from the load a row before. Each
       commit of the second row holds the move and the load, and only the
       oldest share of a commit retired, so the loads' entry never reached
       ``retired`` one and never trimmed. After a drain ``share_used`` was
       2 with one register named twice.
     - leak
     - Every committed share retires on its own lane (six retire lanes),
       and the entry adds the lanes that match it.
     - directed tests ``bypass_load_chain_beside_move`` and
       ``bypass_load_and_reader_one_commit``; the drain check of the
       program's path in every harness run; ``drain_buffer`` proof at
       depth 12; sharing buffer testbench
   * - RL-2
     - Right after reset x1 to x31 all name integer p0, so the drain
       sentence asked ``share_used`` 1 where the buffer holds nothing.
     - specification fault
     - The drain sentence counts registers other than integer p0.
     - drain checks of the directed bench and the harness, which leave p0
       out
   * - RL-3
     - ``addi x1,x0,5 ; addi x2,x1,0 ; addi x1,x0,6`` committed together.
       In the cycle after C2 the trim event is low and the entry still
       stands, and it is freed a cycle later, so a check at the first cycle
       with ``trim`` low fails.
     - specification fault
     - The drain figure holds from seven cycles after the first cycle with
       nothing in flight, ``commit_busy`` and ``recovering`` low and no
       zombie.
     - drain checks of the directed bench and the harness, which wait for
       quiet cycles without a trim
   * - RL-4
     - An exception or a branch walk runs its share walk after the last
       commit, with ``recovering`` high and no trim, so the entry outlived
       the seven cycles the drain sentence allowed from the last commit.
     - specification fault
     - As RL-3: the seven cycles count from the first cycle with
       ``recovering`` low.
     - drain checks of the directed bench and the harness, which wait for
       ``recovering`` low; no test places an exception just before a drain
   * - RL-5
     - The Trim rule named the values it tests but not the cycle, which
       moves the trim of an entry committed to one by a cycle.
     - specification fault
     - The trim's tests read ``committed``, ``retired`` and the bypass bit
       at the start of the cycle.
     - reference model in every directed and harness run
   * - RL-6
     - The sentence "once every sharer has committed, ``retired`` equals
       ``referenced``" is false during a walk that has still to undo a
       squashed share, and for a zombie, and left open whether builds
       without bypass keep ``retired``.
     - specification fault
     - The sentence holds for a valid entry with no recovery in progress,
       and only builds with memory bypass keep ``retired``.
     - none needed
   * - RL-7
     - The architecture note still described one retire port and its
       area.
     - documentation
     - The Sharing buffer section describes the six retire lanes and the
       area budget gives their figure from ``make synth``.
     - none needed
   * - PZ-1
     - Four moves, then ``ld x6,0(x20) ; addi x7,x6,0`` with the load
       predicted from ``sd x0,0(x20)`` in the group just ahead. The load's
       root is fifth, and the p0 value of that group was known only from
       R2's final registers, so the load and its move took two new
       registers and counted ``decline_ports`` 1 and ``byp_declined`` 1.
       With the store in an older row, the load went to p0 but the move
       that reads it was declined for the ports.
     - wrong count, registers spent
     - R1 tests from R2's registered state whether each value register of
       the group ahead is p0, and a bypass of p0 and the moves that read it
       are never cut at the ports.
     - directed tests ``bypass_p0_last_group_past_ports``,
       ``bypass_p0_zero_idiom_last_group``,
       ``bypass_p0_log_producer_past_ports``,
       ``bypass_p0_same_group_past_ports`` and
       ``bypass_register_last_group_past_ports``; an assertion compares the
       early p0 test with the registers of every completing group
   * - PZ-2
     - ``sd x0,0(x10)`` in the group ahead. x0 is not in the map, and the
       architecture's list of the ways a value register is p0 did not name
       it, nor say integer p0, so ``fsd`` of FP register 0 read as p0.
     - documentation
     - The list names an x0 source and integer p0.
     - ``bypass_p0_last_group_past_ports`` (``sd x0``)
   * - PZ-3
     - ``ld x5 ; mv x6,x5`` bypassed from p0 with four adds, and five
       registers free. The architecture reserved registers for offered
       shares and bypassed loads only and had R2 test flight only for an
       offered share, where the interface specification reserves one for
       the load and one for its move and tests the flight of a p0 bypass.
     - documentation
     - The architecture states the interface's rule for both.
     - ``review_p0_bypass_leaves_flight``; the harness's register stall
       check
   * - PZ-4
     - A p0 bypass past K: the interface declined "only the bypass" for a
       root above K while mapping a p0 load to p0 whatever its number.
     - specification fault
     - The decline for the ports names a value register other than p0,
       and a p0 bypass and its moves are never declined for the ports. The
       numbering of such a load stays free.
     - the five directed tests of PZ-1
   * - PZ-5
     - The reference model follows ``byp_load`` without the predicted
       producer, so a load declined for the ports passes it where a p0
       bypass is due. The formal build reaches the case behind one move and
       runs none of the tests.
     - test gap
     - None in the model. Directed tests check the outcome on the default
       build and, behind one move, on the formal build. The model's gap is
       in the known issues.
     - ``bypass_p0_one_port_behind_move``,
       ``bypass_p0_one_port_read_next_group`` and
       ``bypass_register_one_port_behind_move``
   * - TR-1
     - A bypass port whose producer leaves flight offers nothing and
       matches no entry. The architecture called any port that matches
       none and is not joined a new register, so a higher port with one
       entry short would read as full.
     - documentation
     - The text names a port that offers a share. The buffer already
       counts only offering ports, and an assertion compares the rank from
       sets of lower ports with the counted rank.
     - sharing buffer testbench; ``a_new_rank``
   * - TR-2
     - An exception or a retarget accepted in a walk cycle, with the next
       row's port registers loaded at its end. The text did not say that
       such registers are dropped, so the next row could be subtracted
       twice.
     - documentation
     - The text states that a port is valid only in a walk or share-walk
       cycle, by the state of that cycle, so a recovery accepted in the
       cycle before drops it.
     - ``dr5_exception_in_walk``, ``pr1_exception_in_walk``,
       ``pr1_retarget_in_walk``, the recovery testbench; logs of 144 tests
       equal to those of the release before
   * - TR-3
     - A snapshot captured in the cycle a recovery point is accepted. The
       text did not say how it is tested against that point, which the free
       of squashed snapshots reads.
     - documentation
     - The text states that it is tested from its capture inputs and that
       the free uses the same tests.
     - recovery testbench; ``snapshots_sort``, ``snapshots_dkernel``
   * - TR-4
     - The fit of a new register was not said to hold over every set of
       lower ports that hold new registers.
     - documentation
     - The text states the rule over every such set.
     - none needed
   * - TR-5
     - The architecture's table of units still had the R2 state decode
       the root selects of the moves, which R1 now forms.
     - documentation
     - The table names the value selects, the bypassed load and the moves
       through it.
     - none needed
