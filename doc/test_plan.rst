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
- The free list and recovery, the two hardest units, have testbenches of
  their own with reference models.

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
- After the program, a drain (every architectural register redefined by a
  non-move, everything committed) leaves both lists full and no row in
  flight.
- A cycle watchdog fails a hang.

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
   * - ``exception_restore``
     - exception copy from the architectural map
   * - ``reset_mid_traffic``, ``reset_first_cycle``
     - reset under traffic and a request in the first cycle after it
   * - ``mixed_random``
     - random mix of all of the above, three seeds on the plain build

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
  recovery in progress, and every architectural register rewritten by a
  committed µop that is not an eliminated move since the last eliminated
  move committed.

``make formal`` proves them with SymbiYosys on the formal build, driven by
an environment that makes only legal traffic (ALU µops, moves, zero idioms,
low-confidence branches and jalr, FP moves, dispatch backpressure, in-order
commits, resolves and exceptions). Every proof is bounded from reset, and
its depth is in ``invariants.sby``. A cover task shows that the traffic
reaches shares, walks, restores, exceptions, register reuse and drains
within that depth. ``make formal`` runs outside CI.

Harness runs
------------

``dv/tests/regress.list`` holds the runs: throughput on ``alu_branch``,
replays of every program, injected mispredicts (checkpointed and walked,
with wrong-path groups and wrong-path mispredicts that are later
retargeted), snapshots running out, exceptions with decode and dispatch
backpressure, bypass-mismatch flushes, register and row pressure, resets in
mid-traffic, and random paths on the formal build. The programs are in
``dv/tests/cases``: ``alu_branch``, ``moves``, ``move_loop``,
``move_pressure``, ``store_reload``, ``sort``, ``checksum``, ``dkernel``, and
four random programs made by ``dv/scripts/gen_random.py``.

With move elimination the harness finishes an eliminated move at dispatch,
counts live mappings per register (shares included) and checks each cycle,
away from recoveries, that the free counts move by exactly the registers
taken and the registers whose last live mapping ended by a commit. It
reports the share of eligible moves eliminated. ``replay_moves`` measures
the move target (at least 90%) on ``moves.S``, which has 41 eligible moves a
pass: argument moves around calls, ``add`` and ``or`` forms, integer and FP
rotations, a nine-way fan-out, chains in a group, and moves from a
never-rewritten register and from one mapped to p0. ``move_loop.S`` is the
loop of design review finding DR-8 (``throughput_move_loop`` asks six µops a
cycle, ``replay_move_loop`` at least 1,200 eliminated moves), and
``move_pressure.S`` moves 56 distinct sources a pass to fill the buffer.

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
  slot order, so the list order and the free counts are predicted exactly
  (no other release happens while bypass is not built).
- No register has more than 2\ :sup:`CounterBits` live mappings, and at
  most ``ShareEntries`` registers have more than one.
- ``share_used`` is at least the number of registers with two or more live
  mappings and at most the number with a live mapping and an unsquashed
  share, so it is zero after a drain.
- ``move_eligible`` is exact, ``move_eliminated`` matches the dispatched
  bits, and every eligible move that was not eliminated is matched by one
  pre-decline or decline event, counted no later than the cycle its group
  completes. A group never completes in a cycle with a decline.
- ``trim`` is never raised during a recovery, and only while some register
  has both a committed overwrite and a committed share.
- After an exception, ``decode_ready_o`` rises exactly one cycle after the
  copy plus one cycle for each row in flight whose group eliminated a move
  onto a register other than p0.

A group that completes renaming in the cycle of a recovery is never
dispatched, so only its ``move_eliminated`` count is seen. The model takes
its eliminated moves in slot order, which the recovery undoes whatever the
choice. In builds without move elimination ``move_elim`` and every sharing
event must be zero.

The event outputs are registered, so the counts of a cycle are read from the
next one, by the model and by the directed tests alike.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``share_chain_past_saturation``
     - with no commit, moves 1 to 7 from one register are eliminated and the
       8th is declined and replayed one cycle late, which moves a younger
       share onto the register its source now reads; the next move finds
       the entry at the limit, is declined and sets the saturation hint,
       which keeps later moves from being offered until a trim after a
       committed overwrite clears it (DR-3, DR-8, SR-5)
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
     - a decline whose group first waits for the dispatch register, then
       replays with one register on the list, waits for commits and takes
       the list head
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

Tests that need sharing run on the movelim and default builds. Those that
also make sense without it (``share_restore_between_move_and_redefinition``,
``share_fsgnj_s_no_move``, ``share_chains``, ``share_move_from_p0``,
``share_exception_mid_walk``, ``share_exception_walk_timing`` and
``share_reset_mid_traffic``) run on the plain build too, where every move
takes a register of its own.

Tests for the coming features
-----------------------------

These are planned with bypass, and do not exist yet.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``bypass_replay_commit_in_flight``
     - a bypass in a decline replay with the producer's commit in flight
       (DR-2)
   * - ``bypass_distance_42``
     - distances of 42 rows or more (DR-11)
   * - ``bypass_width_mismatch``, ``bypass_producer_committed``,
       ``bypass_same_group``
     - sw then ld and fsw then fld never bypass; producer committed or in
       the same group
