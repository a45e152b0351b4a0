Test plan
=========

We check the block at three levels, and every expected value comes from a
model written from the interface specification or from Spike, never from
the design.

- The transaction-level model (``dv/tlm``) follows the interface
  specification cycle by cycle at the ports. It predicts every dispatch
  response field by field, the free and row counts where they are defined,
  the events it can see and the decode ready timing after each recovery.
- The harness (``dv/harness``) surrounds the block with a front end, a ROB,
  schedulers with execute units, a load-store unit and memory. They carry
  real values through a physical register file, so a wrong mapping shows up
  as a wrong value at commit. Every committed register write is compared
  with Spike's commit log, and the model above runs beside it.
- The hardest units have testbenches of their own with reference models:
  the free list, recovery, the sharing buffer, the bypass predictor (its
  tables, hashes, training rules, banks, barrier and sweep, compared every
  cycle) and commit's choice of the trained load and store.

``make test`` runs all three, on fixed seeds, with assertions on and flops
that reset does not clear starting random. It ends with the line
``N passed, N failed``.

Checks in every top-level run
-----------------------------

- Dispatch responses against the model, group by group.
- Committed register values against Spike (harness runs).
- No register is allocated while a committed or in-flight mapping names it.
- Free counts match the registers known to be free whenever the block is
  quiescent.
- At the end of the program's own path, once everything has committed, the
  block is quiet, no zombie is left and no trim has been raised for a few
  cycles, ``share_used`` equals the number of registers that two or more
  architectural registers name in the committed map. The harness and the
  directed bench each keep that map from the dispatch responses and the
  commits. The harness holds the redefinitions back until this check is
  done, and its throughput figure leaves out the wait.
- After the program, a drain (every architectural register redefined by a
  non-move, everything committed) leaves both lists full and no row in
  flight.
- A cycle watchdog fails a hang.
- The stall events and ``byp_mismatch`` against what the harness sees at
  the ports (harness runs, see Stall and mismatch events).

Directed top-level tests
------------------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``rename_dependences``, ``rename_x0_zero_idiom``, ``rename_moves``,
       ``rename_classes``
     - links inside a group and to the group ahead, x0, zero idioms, moves
       renamed normally, FP and integer classes, unknown encodings
   * - ``throughput_alu``
     - six µops a cycle on full ALU groups
   * - ``recovery_checkpointed``, ``recovery_walked``,
       ``recovery_last_slot``
     - decode ready at t + 2, at t + 2 + n, and no walk cycle for a branch
       ending its row
   * - ``recovery_undoes_r2_group``
     - the group renamed in the cycle of a recovery is undone
   * - ``snapshots_exhausted``
     - a thirteenth low-confidence branch gets no snapshot and is walked
   * - ``free_list_short``, ``rows_full``
     - R2 stalls without corruption when registers or rows run out
   * - ``resolve_squashed_ignored``, ``retarget_no_snapshot``,
       ``retarget_snapshot``, ``recovery_oldest_wins``
     - requests that meet
   * - ``dr1_mismatch_cut_row``, ``dr1_branch_commits_in_walk``,
       ``dr5_exception_in_walk``
     - design review findings DR-1 and DR-5
   * - ``review_mismatch_all_rows``, ``review_mismatch_after_branch``,
       ``review_retarget_cross_row``, ``review_restore_then_walk``
     - second review cases SR-1, SR-3 and SR-4
   * - ``review_joined_*``, ``review_*_flight*``, ``review_*_declined*``,
       ``review_dropped_load_numbering``, ``review_classes_one_number``
     - review of the joined share roots (design review LS-9 to LS-13) and
       the cases of it that held
   * - ``review5_*``
     - review of the predictor's age sweep, barrier and training choice
       (design review BY-11 to BY-14) and the cases of it that held
   * - ``exception_restore``
     - exception copy from the architectural map
   * - ``reset_mid_traffic``, ``reset_first_cycle``
     - reset under traffic and a request in the first cycle after it
   * - ``mixed_random``
     - random mix of all of the above, three seeds on the plain build

Unknown values on idle inputs
-----------------------------

The testbench ``dv/unit/idle_unknown`` runs the default and plain builds
with legal traffic and drives unknown values on every data input that no
valid bit qualifies in that cycle: the whole decode group while
``decode_valid_i`` is low and the fields of its invalid slots, each resolve
lane and the flush port while they are idle, and the commit fields from
``count`` up. The groups repeat a loop of twelve groups of ALU µops, moves,
zero idioms, branches, loads and stores, so the predictor learns distances
and bypasses loads. The testbench resolves every dispatched branch before
it commits, mispredicts about one branch in twenty, and flushes some
bypassed loads as mismatches. Each test keeps its own record of the rows in
flight from the dispatch responses, and squashes it as the interface
specification states.

- In every cycle after reset every handshake, event and status output is
  known, and so are the control fields and operands of every dispatched
  slot. The design's assertions stay on, ``a_control_known`` among them.
- After the loop every architectural register is rewritten by a µop that is
  no move, and the drain must leave 192 integer and 160 FP registers free
  and the buffer empty.

The simulator runs it in four states (``unit.idle_unknown.sim.s1``). Under
Verilator (``unit.idle_unknown.vl.s1``) the unknown values become random
ones, which checks the same traffic with random data on the idle inputs.

Sharing buffer testbench
------------------------

The testbench ``dv/unit/share_buffer`` drives the buffer alone in the
default build and at the formal sizes with move elimination alone, where it
has one share port. Its model follows the Rules of the buffer and Declines
sections of the interface specification, and is compared in every cycle
with each slot's outcome, each port's answer, the commit releases, the
trim, the zombie output, ``used_o`` and every entry's counters, bias and
snapshot values. Random stimulus runs in phases that fill the buffer, drain
it, recover and keep one register shared, with commits, retires, walks,
restores, captures at random branch slots and three resets. Directed
cycles come first in the default build.

Retires come on all W lanes. Each lane names a live entry, never a zombie,
and the lanes of a cycle never carry an entry's ``retired`` past its
``referenced``. Lanes often repeat an entry, as a row with several shares of
one register does, and the model adds one for each lane. The default build
must reach two or more lanes on one entry, all six on one entry, two or more
lanes on an entry that trims in the same cycle, and two entries retired in
one cycle, or the test fails (2,423, 1, 623 and 1,576 cycles with seed 1
under both simulators). The testbench fails on two deliberately faulty
copies of the buffer, one that counts only lane 0 and one that counts one
retire for any number of lanes on an entry. Both fail at cycle 7 of the
directed cycles under both simulators, and with the directed cycles left out
the simulator fails them at cycles 7 and 51.

Shares are offered slot by slot, each with a root. The testbench numbers
the roots in slot order of their first share, cuts those past the ports and
joins a port that names the register of a lower port, as the pipeline does.
The target offers the shares of both, its own first, with the capture and
bypass ranks as masks over that order, and the joining port keeps its own
count. Each slot reads its target's answer at its rank, and the model takes
the shares of a register by root number and then by slot. The answers on a
joining port itself are not checked, because the pipeline never reads them.

The default build must reach every joined case below, or the test fails.
Each count is of target ports in completing groups, except those of
groups and of restores. They come from ``make test``, seed 1, and are the
same under Verilator and the simulator (``unit.share_buffer.vl.s1``,
``unit.share_buffer.sim.s1``).

.. list-table::
   :header-rows: 1

   * - Joined case
     - Count
   * - groups with a joined port
     - 5,011
   * - on a register with an entry, new to the buffer from the map, allocated
       by the group
     - 3,597, 1,082, 380
   * - target and joining port of two ranks or more each
     - 168
   * - three roots of one register
     - 1,358
   * - bypass rank on a joining port
     - 826
   * - declined at the limit, declined for a full buffer
     - 1,816, 366
   * - a slot declined ahead of a younger accepted slot of its register
     - 130
   * - a commit of the joined register in the same cycle
     - 1,062
   * - a capture whose kept ranks have a gap in the joined order
     - 40
   * - a restore of a snapshot taken by a joined group, in the next cycle
     - 75, 4

A capture never meets a restore at the buffer (its assertions and the
pipeline keep them apart), so the restore in the cycle after the capture is
the closest case driven.

Register invariants
-------------------

A checker (``dv/formal/invariants/rmr_invariants.sv``) is bound into every
instance of ``rmr_rat``, in simulation and in the proofs. It keeps a shadow
of the mappings from the ports alone: the groups dispatched, the µops in
flight by row and slot, the commit pipeline and the architectural map. Live
mappings are the architectural map and every µop in flight, dispatched, or
committed but before the end of its C2 cycle. It reads the free lists and
the buffer's entries in one section of probes. Each check is an immediate
assertion for the proofs and a concurrent assertion in simulation:

- every register is on its free list once and unmapped, or off the list and
  mapped, once unless it has a buffer entry (``free_or_mapped``);
- each buffer entry's register has ``referenced`` + 1 − ``committed`` live
  mappings, and no two entries hold one register (``shared_counts``);
- a register allocated at dispatch has no live mapping
  (``alloc_unmapped``);
- after a drain, both lists hold every register the architectural map does
  not name (``drain_lists``) and the buffer is empty (``drain_buffer``). A
  drain is a state with nothing in flight or at dispatch, no commit or
  recovery in progress, no zombie, and every architectural register of a
  class rewritten by a committed µop that is not a share (an eliminated
  move or a bypassed load) since the last share of that class committed;
- after a settled drain, ``status_o.share_used`` equals the number of
  registers that two or more architectural registers name
  (``drain_buffer``). A settled drain needs no rewrite, but no entry may
  still be able to trim (``committed`` at least one and, with its bypass
  bit set, ``retired`` at least one), because trims go one step a cycle.
  It shows an entry that is kept after its sharers have committed.

``make formal-ci`` and ``make formal`` check them with SymbiYosys on the
formal build (``RmrCfgFormal``), which has move elimination and memory
bypass. It has two ROB rows, two-bit counters and one share port, so a
full ROB and a counter at its limit come within a few cycles of reset, and
a full buffer takes a new register from each of four groups. The environment
makes only legal traffic: ALU µops, moves, zero idioms, low-confidence
branches and jalr, FP moves, ld, sd, fld and fsd, narrower loads and
stores, dispatch backpressure, in-order commits from the cycle after
dispatch, resolves, exceptions, and bypass-mismatch flushes that name a
dispatched bypassed load not committed in that cycle.
The proofs read the design with the bypass predictor replaced by a formal
model, whose lookup result (valid, confidence, distance and slot) is a free
choice in every cycle and whose producer row follows from the distance as
in the predictor. The product RTL is read unchanged.

Every proof is a bounded model check from reset (kind ``bmc``), so a pass
means that no trace of up to its depth in cycles, reset included, breaks
the property. No proof is by induction (see the known issues). The solver
takes one register class far better than both together, so
``free_or_mapped`` and ``shared_counts`` are split by class, and the FP
registers further into those mapped at reset (p0 to p3) and the others.
The tasks of one check together cover every register and entry. The split
proofs fail where they should: on a copy of the RTL whose free list writes
a released register with its low bit flipped, ``free_or_mapped_int``
fails at step 9, and on a copy whose buffer ignores commits,
``shared_counts_int`` fails at step 9. On deliberately faulty copies of the
buffer that count only retire lane 0, or one retire for any number of lanes
on an entry, ``drain_buffer`` fails at steps 9 and 11. The second needs
depth 12, so ``drain_buffer`` runs one cycle deeper than the other proofs.

.. list-table::
   :header-rows: 1

   * - Task
     - Check
     - Kind
     - Depth (cycles)
     - Run by
   * - ``free_or_mapped_int``
     - ``free_or_mapped``, integer registers
     - bmc
     - 11
     - ``make formal-ci``
   * - ``free_or_mapped_fp_low``
     - ``free_or_mapped``, FP registers p0 to p3
     - bmc
     - 11
     - ``make formal``
   * - ``free_or_mapped_fp_high``
     - ``free_or_mapped``, FP registers p4 and up
     - bmc
     - 11
     - ``make formal-ci``
   * - ``shared_counts_int``
     - ``shared_counts``, entries of integer registers
     - bmc
     - 11
     - ``make formal``
   * - ``shared_counts_fp``
     - ``shared_counts``, entries of FP registers
     - bmc
     - 11
     - ``make formal``
   * - ``alloc_unmapped``
     - ``alloc_unmapped``
     - bmc
     - 11
     - ``make formal-ci``
   * - ``drain_lists``
     - ``drain_lists``
     - bmc
     - 11
     - ``make formal-ci``
   * - ``drain_buffer``
     - ``drain_buffer``
     - bmc
     - 12
     - ``make formal-ci``
   * - ``reach``
     - the cover points below
     - cover
     - 13
     - ``make formal-ci``

The ``reach`` task shows at which step the traffic first reaches each case:

.. list-table::
   :header-rows: 1

   * - Cover point
     - First reached at step
   * - a share, a bypass
     - 5
   * - a snapshot restore, an exception, a bypass mismatch, a referenced
       counter at its limit
     - 6
   * - a walk, every buffer entry in use, an exception with every entry in
       use, a settled drain that keeps an entry, a settled drain that keeps
       an entry a bypass has shared
     - 9
   * - a trim, a zombie released, a restore of a snapshot captured before a
       trim, a drain after two commits, a drain after a share has committed
     - 10
   * - an allocation past the registers a list holds after reset
     - 12

Steps count from 0, the reset cycle, so a cover reached at step n lies
within a bounded proof of depth n + 1 or more. Every case but the last lies
within every proof. The drains cannot come earlier: the share and the three
rewrites of its class that a drain needs take two commit groups, which end
C2 at steps 8 and 9. Past depth 11 (12 for ``drain_buffer``) the checks run
only in simulation, where the checker is bound into every harness and
directed run, the random runs of the formal build included.

Harness runs
------------

``dv/tests/regress.list`` holds the runs: throughput on ``alu_branch``,
replays of every program, injected mispredicts (checkpointed and walked,
with wrong-path groups and wrong-path mispredicts that are later
retargeted), snapshots running out, exceptions with decode and dispatch
backpressure, bypass-mismatch flushes, register and row pressure, resets in
mid-traffic, random paths on the formal build, and random paths aimed at
the FP register stall and at flw and fsw (see Cover points). The programs are in
``dv/tests/cases``: ``alu_branch``, ``moves``, ``move_loop``,
``move_pressure``, ``store_reload``, ``sort``, ``checksum``, ``dkernel``, and
four random programs made by ``dv/scripts/gen_random.py``.

With move elimination the harness finishes an eliminated move at dispatch,
counts live mappings per register (shares included) and checks each cycle,
away from recoveries, that the free counts move by exactly the registers
taken and the registers whose last live mapping ended by a commit. It
reports the share of eligible moves eliminated, and beside it the moves
that the reference model eliminates on the same groups when it is held
only to the buffer's sizes (``sized_moves_eliminated``). In that count a
move is eliminated when its source register keeps fewer than
2\ :sup:`CounterBits` live mappings and holds an entry or finds one of the
``ShareEntries`` free, and an entry is held only while two or more
mappings are live. ``replay_moves`` measures
the move target (at least 90%) on ``moves.S``, which has 41 eligible moves a
pass: argument moves around calls, ``add`` and ``or`` forms, integer and FP
rotations, a nine-way fan-out, chains in a group, and moves from a
never-rewritten register and from one mapped to p0. ``move_loop.S`` is the
loop of design review finding DR-8 (``throughput_move_loop`` asks six µops a
cycle, ``replay_move_loop`` at least 1,200 eliminated moves), and
``move_pressure.S`` moves 56 distinct sources a pass to fill the buffer.

Wrong-path groups are made of random instructions of the executed subset:
ALU and FP µops, moves and zero idioms, branches, loads, stores to a
scratch area, jal, jalr and CSR µops on ``fflags``, ``frm`` and ``fcsr``.
They are squashed before they commit, so a wrong-path store never reaches
memory and a wrong-path CSR µop takes the value zero. Each run counts them
(``wrong_path_stores``, ``wrong_path_jumps``, ``wrong_path_csrs``).

Stall and mismatch events
-------------------------

The harness follows every group from decode to dispatch. A group accepted in
cycle a is in R2 from cycle max(a + 2, u' + 1), where u' is the cycle in
which the group before it completed renaming, until it completes in the
cycle before its response first shows. After a reset or a recovery the next
group starts a new chain. The events of cycle n are read in cycle n + 1.

In every cycle with a group in R2, away from resets and recoveries (no
recovery accepted or in progress in the cycle or the one before):

- ``stall_row`` is raised exactly when ``rows_used`` is R;
- ``stall_dispatch`` is raised exactly when the dispatch register is full
  and not emptied in that cycle;
- for a group that offers no share (no eligible move in builds with move
  elimination, no eligible load in builds with bypass), ``stall_int_regs``
  and ``stall_fp_regs`` are raised exactly when the registers it takes
  exceed those on the list at the start of the cycle before, less those the
  group completing then took, and the group completes exactly in the first
  cycle without a cause.

Groups with shares are left out of the register stalls, because the
registers they take depend on their declines and because a change to come
also makes a group wait for one register per share of each class it
offers. A cycle with no group in R2 raises none of the four. ``byp_mismatch``
of cycle n is raised exactly when a mismatch flush was accepted in cycle n,
and never in builds without bypass. Each run prints the cycles checked
(``stall_cycles_checked``, ``stall_register_cycles_checked``).

Cover points
------------

The corner cases of the requirements are counted in every harness run from
the transfers, events and status at the ports and from the harness's own
models, never from signals inside the block. Each run prints them as
``count cover_<name>``. A run given ``--cover <names>`` fails when one of
them stays at zero.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Counted when
     - Reached by (``--cover``)
   * - ``move_chain_saturated``
     - an eligible move is dispatched whose source register, other than
       int p0, already has 2\ :sup:`CounterBits` live mappings, so it must
       be renamed normally
     - ``exception_moves``, ``mispredict_moves``
   * - ``restore_counts_equal``
     - a mispredict of a branch holding a snapshot squashes a redefinition
       of the source of an eliminated move older than the branch, and the
       move's register is left with one live mapping, which is the state
       in which its entry has ``committed`` equal to ``referenced``
     - ``mispredict_moves``, ``mixed_sort``
   * - ``restore_counts_equal_early``
     - as above, with the commit that ended the register's last other
       mapping accepted at most two cycles before the restore, before a
       trim can take the entry (counted, not required)
     - none
   * - ``ld_after_sw``, ``fld_after_fsw``
     - an ld (or fld) is dispatched whose last older store to its
       doubleword on the path was a narrower store of its class
     - ``width_random_fsw``, ``plain_width_random_fsw``; ``ld_after_sw``
       also ``bypass_recovery_store_reload``
   * - ``fsgnj_s_same_source``
     - fsgnj.s fd, fs, fs is dispatched; the checker fails any such µop
       with ``move_elim``
     - ``width_random_fsw``, ``plain_width_random_fsw``
   * - ``producer_committed``
     - a load's group raises ``byp_predicted`` and ``byp_declined`` while
       the load's producer by address (the last older sd or ld of its
       doubleword, fsd or fld for an fld) has committed
     - ``bypass_recovery_store_reload``, ``bypass_pressure_store_reload``,
       ``mixed_sort``
   * - ``producer_same_group``
     - a load is bypassed from an older sd or fsd of its own group that is
       its producer by address, and takes that store's ``rs2`` register
     - ``bypass_recovery_store_reload``, ``bypass_pressure_store_reload``
   * - ``exception_buffer_full``
     - an exception is accepted in a cycle whose ``share_used`` is
       ``ShareEntries``
     - ``exception_full_buffer``
   * - ``stall_fp_regs``
     - a cycle raises ``stall_fp_regs``
     - ``stall_fp_random``, ``plain_stall_fp_random``
   * - ``zombie_made``
     - a restore or walk step leaves a buffer entry with ``committed``
       above its new ``referenced``, as the reference model follows it
     - ``zombie_squash_reload``
   * - ``zombie_released``
     - the reference model puts a zombie's register back on its list, and
       the next exact comparison of ``int_free`` and ``fp_free`` with its
       lists agrees
     - ``zombie_squash_reload``, ``mismatch_full_rob_dkernel``
   * - ``zombie_both_classes``
     - cycles in which the reference model has an integer and an FP zombie
       due for release at once (counted, not required)
     - none
   * - ``zombie_held``
     - cycles of ``zombie_both_classes`` in which the zombie behind the
       lowest-numbered one had a free lane of its own class (counted, not
       required)
     - none

The producer by address is the harness's own, so a prediction of another
producer is not told apart. The two zombie points are counted by the
reference model, whose free lists and entries are compared with
``int_free``, ``fp_free`` and ``share_used`` in every cycle away from
recoveries. A zombie released during a recovery is counted at the first
comparison after it. The directed tests that aim at the same corners
(``share_chain_past_saturation``, ``share_restore_between_move_and_redefinition``,
``bypass_width_mismatch``, ``share_fsgnj_s_no_move``,
``bypass_producer_committed``, ``bypass_pairs``,
``share_exception_buffer_full`` and ``bypass_exception_buffer_full``)
check their exact timing.

``mispredict_moves`` offers a commit in every cycle and gives most
mispredicted branches a snapshot (``--commit-rate 1.0``,
``--low-conf-mispredict 0.8``), so that the overwrite of a move's
destination has committed by the time a younger mispredict restores.

``stall_fp_random`` and ``plain_stall_fp_random`` run random paths made
mostly of FP arithmetic (``--random-fp 0.95``) with commit held back, so
that the FP list runs out before the rows do. ``width_random_fsw`` and
``plain_width_random_fsw`` make half the FP loads and stores of their
random paths flw and fsw (``--random-fsw 0.5``).

Line and branch coverage
------------------------

``make coverage`` builds the harness and the directed tests with
Verilator's line and branch points for the default and plain builds, runs
every line of both test lists that names each of them, and gives one figure
per build. A branch point is each arm of an if, a case or a conditional
operator. A point counts once
per source line, reached if any instance reached it. A test listed in
``dv/tests/known_failures.list`` still adds its points, because it ran its
stimulus to the end. The target is 90% of lines and of branches in each
figure, and ``make coverage`` fails when a figure is under it. Two parts
are excluded, each for the reason given:

- the assertion section that ends each unit, which holds checks only;
- the simulation models of the RAM macros (``rtl/macros``), which
  synthesis takes from their libraries.

Every other exclusion stands in ``dv/tests/coverage_exclusions.list``
with its reason and the text of its first line, and ``make coverage``
fails when that text has moved. They are arms of tests of ``MovElim``,
``MemByp`` and ``Sharing`` that the build never takes, logic of the
features that the plain build leaves out (the share ports whole among it),
and functions that Verilator folds at elaboration. ``make coverage-report``
summarizes the data of the last run again after the list changes. The summary of each build gives the
figure with and without them. The points not reached are listed per build
in ``coverage/<build>/unreached.txt`` of the build folder.

.. list-table::
   :header-rows: 1

   * - Build
     - Lines
     - Branches
     - Without the listed exclusions
   * - default
     - 99.7% (2,381 of 2,387)
     - 98.0% (641 of 654)
     - 99.5%, 96.7%
   * - plain
     - 99.9% (1,263 of 1,264)
     - 99.7% (334 of 335)
     - 95.3%, 86.1%

These figures were measured by ``make coverage``.

Move elimination
----------------

In builds with move elimination the model follows ``move_elim`` of each
dispatched group, because which moves are eliminated depends on the cycles
in which commits, stalls and recoveries fall. It checks what the
specification fixes around that choice:

- An eliminated move takes the register its source reads and no list
  register, and a move whose source is integer p0 is always eliminated.
  Every other destination takes the next register of its list.
- The model counts the live mappings of every register. A register goes
  back to its list exactly when a commit ends its last live mapping, in
  slot order, so the list order and the free counts are predicted exactly.
  A zombie left by a squashed bypass is released by the rule given in the
  interface specification (see Memory bypass).
- No register has more than 2\ :sup:`CounterBits` live mappings, and at
  most ``ShareEntries`` registers have more than one.
- The model keeps the buffer itself: each entry with its number, register
  and ``referenced``, ``committed`` and ``retired`` counts, allocated at the
  lowest entry free at the start of the cycle, raised by shares, commits in
  C2 and retires, lowered by trims and by the restore and walk steps, and
  freed by the commit free test, a trim to ``referenced`` zero, a step that
  leaves both counts zero, or a zombie release. ``share_used`` must equal
  the entries in use away from recoveries, zombies included.
- ``trim`` is exact: it is raised in a cycle outside a recovery exactly when
  an entry has ``committed`` at least one (and, if a bypass has shared it,
  ``retired`` at least one) at the start of the cycle. A zombie is never
  trimmed, so a ``trim`` in a cycle in which only zombies would qualify is
  an error. Where an entry that a commit frees in the same cycle is the
  only such entry, the model accepts the event either way.
- ``move_eligible`` is exact and ``move_eliminated`` matches the
  dispatched bits.
- The shares of each dispatched group are grouped by root and the roots
  numbered as the interface specification states. Every root past K must
  be declined whole. Roots at or below K that name one register join, with
  their shares ordered by root number and then by slot. The shares of a
  register that held an entry at the start of the cycle must be accepted
  in that order up to 7 less its ``referenced`` at the start of the cycle,
  and the other registers must take the entries free at the start of the
  cycle in the order of their lowest root numbers, all their shares or
  none. ``decline_saturated``, ``decline_full`` and ``decline_ports`` must
  equal the declines of each cause, and are raised only in the cycle a
  group completes.
- A predicted load that was not bypassed hides its value register, and one
  bypassed from p0 makes no share. Whether either holds a root number, at
  the load's slot or at the first move that reads it, is left open by the
  specification, so each numbering is tried. A later register that may
  join the hidden one may be declined whole, and the hidden root's shares
  may count under any cause or none. The moves that read a load that was
  not bypassed must not be eliminated.
- After an exception, ``decode_ready_o`` rises exactly one cycle after the
  copy plus one cycle for each row in flight whose group made a share (an
  eliminated move or a bypass) onto a register other than p0.

A group that completes renaming in the cycle of a recovery is never
dispatched, so only its ``move_eliminated`` count is seen. The model takes
its eliminated moves in slot order, which the recovery undoes whatever the
choice. ``move_eligible`` counts the marked moves in every build. Without
move elimination ``move_elim`` and ``move_eliminated`` must be zero. In the
plain build the three decline counts and ``trim`` must be zero too. The
build with bypass alone counts its bypasses declined at the buffer in
``decline_saturated`` and ``decline_full`` and trims the entries that
bypasses share, and its ``decline_ports`` is zero, because a group has at
most one root there.

The event outputs are registered, so the counts of a cycle are read from the
next one, by the model and by the directed tests alike.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``share_chain_past_saturation``
     - with no commit, moves 1 to 7 from one register are eliminated and the
       8th is declined and renamed in the same cycle, which moves a younger
       share onto the register its source now reads; every later move of
       the register is declined by the buffer with no cycle lost, until a
       trim after a committed overwrite brings it below the limit (DR-3,
       DR-8, SR-5)
   * - ``share_restore_between_move_and_redefinition``
     - a restore to a snapshot between a move and the squashed redefinition
       of its source, and one to a snapshot after the redefinition, accepted
       in the redefinition's C2 cycle so that it leaves ``committed`` equal
       to ``referenced`` before any trim; after a drain each register is
       handed out exactly once
   * - ``share_exception_buffer_full``
     - 32 registers shared and the 33rd move declined for a full buffer,
       then an exception over every row, its share walk timing and an empty
       buffer after it
   * - ``share_fsgnj_s_no_move``
     - fsgnj.s, fsgnj.d with unequal sources and fsgnjn.d are no moves, and
       fsgnj.d rd, rs, rs is, also from FP p0, which is an ordinary register
   * - ``share_chains``
     - moves chained in one group, through registers allocated in the same
       group, and across back-to-back groups, in both classes
   * - ``share_move_from_p0``
     - 24 moves from p0, through zero idioms, all eliminated with no entry
       and no decline
   * - ``share_decline_replay``
     - a group with an offered share waits for the dispatch register and
       for registers to cover its offer, then completes with the decline in
       the same cycle and takes the list head
   * - ``decline_each_slot``
     - a decline in each slot 0 to 5 with allocations around it: the group
       completes in the cycle it would without the decline and takes its
       registers in slot order (DC-1)
   * - ``decline_suffix``, ``decline_two_registers``
     - several declines in one group: a younger suffix of one register's
       shares, and two registers, one at the limit and one past the free
       entries, with move chains through them
   * - ``decline_read_by_next_group``
     - a declined move read by a younger slot of its group and by the next
       group, through the last-group register
   * - ``decline_short_list``
     - too few registers on the list for the offers: the group waits, then
       completes with its declines and no replay
   * - ``decline_snapshot_branch_older``, ``decline_snapshot_branch_younger``
     - a decline in the cycle of a snapshot capture, with the branch older
       and younger than the declined move, then a restore
   * - ``decline_resolve_correct``, ``decline_resolve_mispredict``,
       ``decline_mismatch_flush``
     - a decline in the cycle of a resolve and of a mismatch flush
   * - ``decline_commit_frees_entry``
     - a decline for a full buffer in the cycle a commit frees an entry, of
       a move whose register lost its entry to a trim
   * - ``decline_move_and_bypass``
     - a declined move and a declined bypass of the same register in one
       group, whose roots join
   * - ``review_p0_bypass_leaves_flight``
     - a p0 bypass whose producer commits while its group waits on a
       nearly empty list: the stall covers the load and the move through it
       (DC-2)
   * - ``review_decline_shifts_allocation``
     - a decline that moves the register of a younger allocation shared by
       a move, a store and a bypassed load: the new entry is tagged with the
       final register, which returns to the list only with its last mapping
       (DC-3)
   * - ``review_snapshot_after_decline``
     - a move declined at the limit older than a snapshot's branch, and the
       branch in slot 0: the restored counter does not wrap (DC-4)
   * - ``review_retired_floor``
     - the seven steps of DC-5: ``retired`` stops at zero, and the register
       is released as a zombie after the load's mismatch
   * - ``share_capture_beside_free``
     - a snapshot captured in the cycle a commit frees an entry, the entry
       reused by a younger share, and a restore of that snapshot (DR-4)
   * - ``share_exception_mid_walk``
     - an exception that takes over a branch walk with shares in walked and
       unwalked rows (DR-5)
   * - ``share_exception_walk_timing``
     - the exception share walk with no rows of shares, with rows of shares,
       with moves from p0 only and with a commit in flight
   * - ``share_reset_mid_traffic``
     - reset with shares in flight, and a group of moves offered in the first
       cycle after reset
   * - ``share_trim_then_squash``
     - a trim after an overwrite and a share committed, with a second share
       in flight that a restore then squashes (SR-2 as far as moves reach)
   * - ``share_loop_source_never_rewritten``
     - a one-group loop moving from a register that is never rewritten, at
       six µops a cycle with elimination going on past seven moves (DR-8)
   * - ``share_full_counts_group_in_r2``
     - four free entries and two back-to-back groups of three new roots: the
       first takes three entries as it completes, and the buffer declines
       two roots of the second for a full buffer in the next cycle
   * - ``ports_roots_past_limit``
     - six moves of six registers without entries: the two roots past K = 4
       are declined with ``decline_ports`` and take registers in slot order
       in the same cycle, and the others take one entry each
   * - ``ports_root_past_limit_read_by_move``
     - a root past the ports read by a younger move of its group, which has
       the same root and is declined with it, and by the next group
   * - ``ports_shares_past_counter_limit``
     - one root shared from five slots with room for three in its entry,
       beside a second root: the first three shares in slot order are
       accepted and the last two declined for saturation
   * - ``ports_walk_four_roots``
     - a row with shares of four registers, two of them twice, undone by a
       walk without a snapshot and by the exception share walk, after which
       every entry is free
   * - ``ports_snapshot_capture_counts``
     - a snapshot taken mid-group keeps the accepted shares at or before its
       branch: two shares before the branch with room for one leave the
       restored count at the limit, and one share on each side with room
       for two leave it one below
   * - ``ports_one_register_two_names``
     - x1 and x5 name one shared register with room for two shares, and a
       group moves from x1, x5 and x1: the roots join with the shares of x1
       first, so the move of x5 is declined for saturation
   * - ``ports_two_new_roots``
     - two moves of one group from two registers that the group allocates
       in older slots: each new register is a root of its own with an
       entry, and the next group reads each move's own root
   * - ``share_rs2_move_after_decline``
     - a move from rs2 shares a register that its group allocates after a
       move declined for saturation, and both registers are released once
       when their mappings end by commits

Tests that need sharing run on the movelim and default builds. Those that
also make sense without it (``share_restore_between_move_and_redefinition``,
``share_fsgnj_s_no_move``, ``share_chains``, ``share_move_from_p0``,
``share_exception_mid_walk``, ``share_exception_walk_timing`` and
``share_reset_mid_traffic``) run on the plain build too, where every move
takes a register of its own.

Memory bypass
-------------

In builds with bypass the model follows ``byp_load`` of each dispatched
group, as it follows ``move_elim``, because which loads are bypassed depends
on predictor state trained at commit. It checks the rules of the interface
specification around that choice:

- Only an ld with a destination or an fld is bypassed, only the oldest such
  load of its group, and never in the first group accepted at decode after
  an accepted mismatch.
- The load's ``rd.preg`` is the value register of a producer of the right
  kind and class: an older sd or fsd of the same group (its ``rs2``), or an
  older sd, fsd, ld or fld of an earlier group at most R − 1 rows back (a
  store's ``rs2``, a load's ``rd``). That producer is neither squashed nor
  named by a commit accepted before the cycle in which the load's group
  completes renaming. A producer whose value register is p0 maps the load
  to p0 with no share.
- The producer must be in flight at the start of the cycle in which the
  load's group completes renaming, by the test on the commit position and
  the rows in flight (``rows_used``) of the interface specification.
- Any other bypass is a share, counted with the moves in the live mappings
  of its register and in the limits on mappings and entries. A squashed
  bypass can end the last live mapping of its register, when every other
  mapping has been overwritten and committed. Its entry becomes a zombie at
  the restore or walk step that lowers its ``referenced`` count below
  ``committed``. The model offers only the lowest-numbered zombie, from
  the cycle after that step, and releases it in the first cycle in which
  C2 has a lane free of releases of its class, after the releases of lower
  lanes. Every other zombie waits behind it, even one of the other class
  whose own lane is free. Lane i is slot i of the commit row. A step and a
  commit in C2 on one entry in one cycle act together: the commit's free
  test reads ``referenced`` from the start of the cycle, so an entry that
  the step lowers while the commit raises ``committed`` past it becomes a
  zombie rather than a commit release. The free counts, ``share_used`` and
  every later allocation are then exact.
- The first group accepted at decode after an accepted mismatch makes no
  bypass, unless a recovery of another kind is accepted before it.
- ``byp_predicted`` is raised with exactly one of ``byp_made`` and
  ``byp_declined``, only for the group completing renaming, only when that
  group has an eligible load, and never in the first group after a
  mismatch. ``byp_made`` matches the dispatched bit. ``byp_mismatch`` is
  raised exactly for an accepted mismatch flush. The total of
  ``train_dropped`` never exceeds the committed ld, fld and stores.
- A mismatch flush names a bypassed load. A bypass declined at the buffer
  also counts a decline, so the decline count of a group may exceed its
  declined moves by its declined bypass.
- Rows whose group made a bypass share count in the exception share walk
  like rows with an eliminated move, in every build with a sharing buffer.
  This includes the group that completes renaming in the cycle the
  exception is accepted, which is never dispatched, so only ``byp_made``
  tells of its bypass. Its row is walked unless the producer's value was
  p0. When an older sd or ld of the load's class in flight holds p0 as its
  value, the model cannot tell, and accepts a walk with or without that
  row.

Builds without bypass can reach the mismatch recovery only with a flush
that names some other µop. The directed tests that do so
(``recovery_oldest_wins``, ``dr1_mismatch_cut_row``, the
``review_mismatch`` tests and ``mixed_random``)
and the harness runs of those builds tell the model to accept it, and say
so where they send it.

The harness's load-store unit validates every bypassed load. The load waits
for its register as well as its sources, never writes its destination, and
compares the value it loaded with the register. When they differ it sends a
mismatch flush of kind 1 at the load's row and slot, and the front end
refetches from the load, with the same PC bits and the history it had at
the first fetch. Injected mismatches (``--mismatch``) fall only on bypassed
loads in builds with bypass. A µop younger than a bypassed load that has not
yet been found equal to its register may have read a wrong value, which the
mismatch flush then squashes. Its address, store data and branch outcome are
therefore checked against Spike once every older bypassed load is found
equal, and dropped if it is squashed first. A bypassed load takes no
register in the check of the free counts. Every commit request carries the PC bits given
at decode, bits [``AddrBits`` + 2 : 3] of each load and store address and
the history of the group, from the front end's own record. Each run prints
``byp_predicted``, ``byp_made``, ``byp_declined``, ``byp_mismatch`` and
``train_dropped`` as figures, with ``bypasses_dispatched`` and
``mismatches_found`` (flushes of loads whose value differed).
``--target-bypasses`` and ``--target-mismatches`` turn the last two into
pass conditions.

``store_reload.S`` opens with a relay loop of 300 passes of five groups,
each group holding one eligible load: sd to ld one pass back, fsd to fld one
pass back, sd to ld in one group, ld to ld one row apart, and a second sd to
ld in one group. Each group has at most one store, because commit trains
one store per request. The rest of the program keeps its spills, struct
copies, narrow stores read back wide and loads after loads.

Zombies come only from bypassed loads, and few of the runs above make them.
``squash_reload.S`` is a loop of 600 passes of four groups. The first
stores two integer registers and one FP register and then overwrites all
three, and each later group opens with the reload of one of those stores.
A bypassed reload therefore shares a register whose other mapping has
already ended, so an exception or a mismatch flush that squashes the reload
after the overwrite has committed leaves a zombie. ``zombie_squash_reload``
runs it with exceptions, injected mismatches sent late, mispredicts and
groups cut only at taken branches, and requires both zombie cover points.
On seed 45 it makes and releases 85 zombies (``make test``). No harness
run has zombies of both classes waiting together (``zombie_both_classes``
is zero in every run of ``make test``), so only the directed test
``bypass_zombies_both_classes`` checks the order of an integer and an FP
zombie.

.. list-table::
   :header-rows: 1

   * - Run or test
     - What it shows
   * - ``bypass_store_reload``, ``bypass_membyp_store_reload``
     - with groups cut only at taken branches, at least 600 of the relay's
       1,500 loads bypassed, every value checked against Spike
   * - ``bypass_mismatch_store_reload``
     - groups cut at random move producers off their trained distance, and
       the load-store unit finds and flushes at least one differing value
   * - ``bypass_recovery_store_reload``, ``bypass_pressure_store_reload``
     - bypasses with mispredicts, exceptions, injected mismatches,
       backpressure and row pressure
   * - ``zombie_squash_reload``
     - bypassed reloads squashed after the overwrite of their store's data
       register has committed, each leaving a zombie that is released
       through an idle commit lane
   * - ``bypass_pairs``
     - sd to ld a row apart, sd to ld in one group, ld to ld and fsd to
       fld, each bypassed from its own producer after training
   * - ``bypass_width_mismatch``
     - sw then ld and fsw then fld never bypass, beside an sd to ld pair
       that does
   * - ``bypass_distance_42``
     - a load 42 rows after its store is never bypassed, beside a pair a row
       apart that is (DR-11)
   * - ``bypass_producer_committed``
     - a trained producer that has committed before its load is renamed is
       predicted and declined
   * - ``bypass_mismatch_alias``
     - a store to the same address between a trained pair, the mismatch
       flush of the bypassed load, and its refetch renamed without bypass
   * - ``bypass_mismatch_index_alias``
     - a store and a load of two addresses with one distance table index
       train a false pair; each bypass of the load gets a mismatch flush and
       its refetch is not bypassed
   * - ``bypass_mismatch_then_branch``, ``bypass_branch_then_mismatch``
     - a mismatch and a mispredict in one row and one cycle, in both orders;
       the older wins and ``byp_mismatch`` is raised only when it is the
       mismatch
   * - ``bypass_exception_buffer_full``
     - same-group pairs with commit held fill all 32 entries with bypass
       shares and decline the rest, then an exception over every row
   * - ``ports_bypass_and_move_one_register``
     - a trained load and a move of the store's data register in one group,
       in both orders: the roots join and the register takes one entry for
       both shares
   * - ``ports_bypass_among_roots``
     - a trained load after moves of four other roots, where its root is the
       fifth and the load and the move that reads it are declined, and
       before them, where it is bypassed and the last move's root is the
       fifth
   * - ``ports_load_leaves_flight_read_by_move``
     - a trained load whose store has committed before its group completes
       is predicted and not bypassed, and the load and the move that reads
       it are renamed as ordinary µops
   * - ``review_ls1_store_data_allocated``
     - a load bypassed from a store of its own group whose data register
       slot 0 allocates, beside a move of that register: the two roots
       join, the register takes one entry with both shares, and a mismatch
       flush of the load gives both back and frees it (LS-1)
   * - ``review_ls5_bypass_declined_at_limit``
     - a bypass declined at an entry at the limit sets no bypass bit, so six
       committed overwrites give six trims with only two retired shares
       (LS-5)
   * - ``review_ls6_p0_bypass_numbering``
     - a load bypassed from ``sd x0`` takes p0 and a move of it too, and the
       move of the fourth other register is accepted or declined for the
       ports as the load's numbering is left open (LS-6)
   * - ``bypass_p0_last_group_past_ports``
     - a loop of a counter group ending ``sd x0`` and a load group offered
       every cycle and committed a row at a time: each predicted load and
       the move that reads it are mapped to p0 without a share, first with
       the load's root fourth and then, after a fourth move is added ahead
       of it, fifth. Each predicted group counts ``byp_made`` and no
       decline. This test and the four below are scripted for six slots
       and run on the default build, where four moves must come before the
       load to put its root past the ports
   * - ``bypass_p0_zero_idiom_last_group``, ``bypass_p0_log_producer_past_ports``
     - the same with the load's root fifth, where the store's data is p0
       through a zero idiom of the group ahead, or the store is two rows
       ahead and read from the rename log
   * - ``bypass_p0_same_group_past_ports``
     - the ``sd x0`` after four moves in the load's own group, which leaves
       no slot for a move of the load, so the next group's move of the
       load's register finds p0
   * - ``bypass_register_last_group_past_ports``
     - the store of the group ahead holds a register of its own, so the
       fifth root's bypass is declined once for the ports and the load and
       its move take new registers
   * - ``bypass_p0_one_port_behind_move``
     - on the formal build, a loop of a group ending ``sd x0`` and a group of
       a move then a load, offered back to back and committed a row at a
       time. With one port the move's root is the first and the load's the
       second, yet each predicted load takes p0 with ``byp_made`` and no
       decline, and its move is eliminated
   * - ``bypass_p0_one_port_read_next_group``
     - the same on the formal build, with the move of the load's register in
       the next pass's store group, which is eliminated onto p0 after a
       bypassed load and onto the load's own register otherwise, with no
       decline
   * - ``bypass_register_one_port_behind_move``
     - the formal build's control, where the store's data is the previous
       load's register, so the second root's bypass is declined once for
       the port and the load takes a new register
   * - ``review_ls8_one_port``
     - two moves of two registers: on the formal build, with one port, the
       second root is declined for the ports, and on the movelim build both
       are eliminated (LS-8)
   * - ``bypass_rows_full``
     - a trained load renamed with 41 rows in flight is bypassed from its
       store at age 40 from the commit row
   * - ``bypass_mismatch_zombie``
     - the store and its overwriter commit before the mismatch flush of the
       bypassed load, leaving a zombie while C2 holds six integer releases;
       enough groups follow to hand out the whole integer list again
   * - ``bypass_zombies_both_classes``
     - an ld and an fld bypassed behind a low-confidence branch lose their
       shares at its restore after both stores' overwriters have committed,
       leaving an integer and an FP zombie at once. Rows of six integer
       releases hold the integer zombie, which is the lower entry, and the
       FP zombie must wait behind it with its own lane free and go out
       after it
   * - ``bypass_zombie_not_trimmed``
     - the overwriters of a store's data register and of a move of it
       commit during a branch walk, which then undoes a load's bypass of
       the register and leaves a zombie whose counts would trim a live
       entry. Full integer commit rows hold it after the recovery, and
       ``trim`` must stay low
   * - ``bypass_mismatch_rule_cancelled``
     - a branch mispredict older than a mismatch is accepted in the next
       cycle, and the first group after it is bypassed
   * - ``bypass_exception_unseen_group``
     - an exception accepted in the cycle a trained load's group completes
       renaming with a bypass; the group is never dispatched, and the share
       walk visits its row
   * - ``bypass_load_chain_beside_move``
     - a loop of two groups whose loads all read one doubleword, offered
       every cycle and committed a row at a time: once trained, each load is
       bypassed from the load a row before and each row of the second group
       commits its move and its bypassed load in one request. After the
       drain ``share_used`` equals the registers named twice in the
       committed map, one with move elimination (x2 and x3) and none
       without
   * - ``bypass_load_and_reader_one_commit``
     - a load bypassed from a store a row before and a move that reads the
       load, committed in one request: both retire, so once the load's and
       the move's destinations are overwritten the entry trims down and is
       freed, with x7 the register's last mapping
   * - ``bypass_replay_commit_in_flight``
     - load groups with a move declined for saturation, sent a gap of 0 to
       6 cycles behind their store group with commit delays of 1 to 3, so
       that the commit of the producer's row is accepted in the cycle the
       load group completes, or the one before, for some group, which the
       test asserts (DR-2); default build only, because it needs moves

The directed tests drive fixed PC bits and a fixed history for each group
of a loop, so the predictor sees the same load again, and send the PC,
address and history of each µop at commit. Each starts training after the
predictor's reset sweep (cycles 0 to 126 after reset), in which every
training is dropped. No lookup is made in a cycle with a training write of
the base, short or long table, so
``bypass_pairs`` and ``bypass_rows_full`` commit each iteration whole
before sending the next. Every load is then looked up and trained once an
iteration, and is predicted from the third iteration on (a first training
at confidence 1, a second at 2). The rows of ``bypass_rows_full`` hold nops,
so the lists last until every row is in flight. They do not execute, so a
mismatch flush is sent where the test's own stores make the value differ.
Every directed bypass test runs on the default and membyp builds. On a
design that never bypasses, each fails at its first bypass assertion.
