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

Harness runs
------------

``dv/tests/regress.list`` holds the runs: throughput on ``alu_branch``,
replays of every program, injected mispredicts (checkpointed and walked,
with wrong-path groups and wrong-path mispredicts that are later
retargeted), snapshots running out, exceptions with decode and dispatch
backpressure, bypass-mismatch flushes, register and row pressure, resets in
mid-traffic, and random paths on the formal build. The programs are in
``dv/tests/cases``: ``alu_branch``, ``moves``, ``store_reload``, ``sort``,
``checksum``, ``dkernel``, and four random programs made by
``dv/scripts/gen_random.py``.

Tests for the coming features
-----------------------------

These are planned with the sharing buffer and bypass, and do not exist yet.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``share_chain_past_saturation``
     - a chain of moves past counter saturation (DR-3)
   * - ``share_restore_between_move_and_redefinition``
     - a restore to a snapshot between a move and the redefinition of its
       source, leaving ``committed`` equal to ``referenced``
   * - ``share_capture_beside_free``
     - snapshot capture in the cycle commit frees an entry (DR-4)
   * - ``share_exception_mid_walk``, ``share_exception_buffer_full``
     - exceptions during a walk with shares, and with the buffer full (DR-5)
   * - ``share_loop_source_never_rewritten``
     - six µops a cycle and elimination well past seven moves (DR-8)
   * - ``share_trim_then_squash``
     - trim never takes a reference of a sharer in flight (SR-2)
   * - ``share_hint_cleared_after_trim``
     - a saturation hint is cleared when its entry leaves saturation (SR-5)
   * - ``share_fsgnj_s_no_move``, ``share_move_from_p0``,
       ``share_decline_replay``
     - fsgnj.s is no move, a move whose source maps to p0, a decline replay
       under backpressure and a short list
   * - ``bypass_replay_commit_in_flight``
     - a bypass in a decline replay with the producer's commit in flight
       (DR-2)
   * - ``bypass_distance_42``
     - distances of 42 rows or more (DR-11)
   * - ``bypass_width_mismatch``, ``bypass_producer_committed``,
       ``bypass_same_group``
     - sw then ld and fsw then fld never bypass; producer committed or in
       the same group
