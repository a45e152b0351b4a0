Known issues
============

Each line is a missing feature, a missed or unmeasured target, a failing
test or a weakness found by review, with its reason.

Features not built
------------------

- The sharing buffer and move elimination are not built. Every build
  renames moves normally, ``move_elim`` is always zero and the move target
  (90% of eligible moves eliminated) is not measured.
- Memory bypass and the bypass predictor are not built. ``byp_load`` is
  always zero and no bypass counts are reported. A bypass-mismatch flush is
  taken as a recovery to the µop before the load, so the harness and the
  directed tests already use it.
- The formal proofs of the invariants (SymbiYosys on the formal build) are
  not written. Several units use ``|->`` in their assertions, which the
  formal flow cannot read, so the proofs will need their own checks.
- ``make coverage`` runs outside CI, on the plain build only, with no
  cover points of the test plan yet. The requirements add it to CI once
  every unit, the sharing buffer and the predictor included, runs at the
  top level.

Targets not yet measured
------------------------

- ``make pnr`` does not exist, so hold timing, routed timing at both
  corners and equivalence of the netlist with the RTL are not checked.
- The area ratio of the default build to the plain build is 1.000 in
  ``make synth`` only because no feature is built.
- The plain build comes to 17,161 µm² in ``make synth``, about 25% over the
  architecture's estimate of 11,500 to 13,700 µm². The free lists (5,736)
  and the rename log (3,552) are the largest parts over their estimates.
- The free-list window refill is now the worst path in ``make synth``
  (+191 ps), because the window count steers the read index of the
  223-entry array. A registered read pointer would take that decode off
  the path.

Weaknesses
----------

- ``event_o`` and the next value of ``decode_ready_o`` depend
  combinationally on ``dispatch_ready_i``, so the top has a path from an
  input to an output.
- The model does not check the ``stall_*`` events or ``byp_mismatch``, and
  does not check the free and row counts during a recovery, where the
  specification leaves them open.
- The snapshot id that the group renamed in the cycle of a recovery takes
  cannot be seen at the ports, so only its ``snap_taken`` and
  ``snap_unavailable`` events are checked.
- The Verilator waiver for ``SYNCASYNCNET`` on ``rst_ni`` is needed because
  ``disable iff`` counts as a synchronous use. It could hide a real
  synchronous use of the reset.
- The map table spends most of its area on the load enables of the twelve
  snapshots, because ASAP7 has no enable flop. Gated snapshot clocks behind
  a clock-gate wrapper would remove them, and are left for the area work.
- The harness checks the free counts for equality only when the block is
  idle and bounds them in other cycles. The reference model checks them
  exactly wherever the specification defines them.
- No test reaches the FP register stall (``stall_fp_regs``), because rows
  run out first on the programs and random paths.
- Wrong-path groups carry no stores, jumps or CSR instructions.
