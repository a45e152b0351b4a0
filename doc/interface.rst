Remora-RAT interface specification
==================================

Remora-RAT renames decode groups of up to six µops for a 64-bit RISC-V
out-of-order core and reclaims physical registers when the µops that
overwrite them commit. It sits between the front end and dispatch. The ROB,
the schedulers and the load-store unit outside follow the ROB rows that the
block assigns.

This document states what is seen at the ports of ``rmr_rat``. A
transaction-level model written from it alone must predict every dispatch
response field by field. Where the order of two events is left free, this
document says so.

The block has one clock, ``clk_i``, at 400 MHz, and one active-low
asynchronous reset, ``rst_ni``. It has no software-visible registers, so no
register header is needed beyond the port structs below.

Configuration
-------------

One struct, ``rmr_cfg_t`` in ``rmr_pkg``, sizes the block. The top takes it
as the parameter ``Cfg``. The names used in this document are the struct's
fields.

.. list-table::
   :header-rows: 1

   * - Field
     - Default
     - Meaning
   * - ``Width``
     - 6
     - slots per decode group and per ROB row (written W below)
   * - ``IntArchRegs``, ``FpArchRegs``
     - 32, 32
     - architectural registers per class, x0 included
   * - ``IntPhysRegs``, ``FpPhysRegs``
     - 224, 192
     - physical registers per class, integer p0 included
   * - ``RobRows``
     - 42
     - ROB rows (written R below)
   * - ``Snapshots``
     - 12
     - branch snapshots
   * - ``ShareEntries``, ``CounterBits``
     - 32, 3
     - sharing buffer entries and counter width
   * - ``SharePorts``
     - 4
     - roots a group can share, used as K = min(``SharePorts``, W)
   * - ``MovElim``, ``MemByp``
     - 1, 1
     - move elimination and memory bypass
   * - ``PcBits``, ``HistBits``, ``AddrBits``
     - 16, 16, 16
     - PC bits, global history bits and address bits that the predictor hashes
   * - ``PayloadBits``
     - 16
     - opaque payload carried from decode to dispatch
   * - ``Pred*``, ``SdtEntries``
     - see ``rmr_pkg``
     - predictor and store distance table sizes

The package names five builds: ``RmrCfgDefault`` (both features),
``RmrCfgPlain`` (neither), ``RmrCfgMovElim``, ``RmrCfgMemByp`` and
``RmrCfgFormal`` (two wide, four architectural and twelve physical registers
per class, two rows, two snapshots, a four-entry buffer with two-bit
counters, one share port). The formal build
uses only the low two bits of every architectural register field of an
instruction. Widths written log2(n) below are rounded up.

Move elimination is built in the builds with ``MovElim`` set (default,
movelim and formal), and memory bypass in those with ``MemByp`` set
(default, membyp and formal). Without ``MovElim`` every move is renamed like any
other µop, and without ``MemByp`` every load, with ``byp_load`` and the
bypass events zero.

Register name space
-------------------

Integer physical register 0 (p0) is the zero register. It is never
allocated and never released. Every x0 source reads p0, and a zero idiom
writes p0. The FP file has no zero register.

At reset every integer architectural register maps to p0, and FP register
fN maps to FP physical register N. The free lists start as follows.

.. list-table::
   :header-rows: 1

   * - List
     - Slots
     - Contents at reset, head first
   * - integer
     - ``IntPhysRegs`` − 1 (223)
     - p1, p2, … p223
   * - FP
     - ``FpPhysRegs`` (192)
     - p32, p33, … p191 (160 registers)

Each list is a circular FIFO. Allocation takes registers from the head in
order, and releases are appended at the tail in the order given under
Commit. A recovery moves the head back, so the registers it gives back are
handed out again in the same order as before. Because every allocatable
register has its own slot, a list can never overflow.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk_i``
     - in
     - logic
     - clock
   * - ``rst_ni``
     - in
     - logic
     - asynchronous reset, active low
   * - ``decode_valid_i``, ``decode_ready_o``
     - in, out
     - logic
     - decode handshake
   * - ``decode_req_i``
     - in
     - ``decode_req_t``
     - decode group
   * - ``dispatch_valid_o``, ``dispatch_ready_i``
     - out, in
     - logic
     - dispatch handshake
   * - ``dispatch_rsp_o``
     - out
     - ``dispatch_rsp_t``
     - renamed group
   * - ``resolve_valid_i``, ``resolve_ready_o``
     - in, out
     - logic [1:0]
     - two resolve lanes
   * - ``resolve_req_i``
     - in
     - ``resolve_req_t [1:0]``
     - branch outcomes
   * - ``commit_valid_i``, ``commit_ready_o``
     - in, out
     - logic
     - commit handshake
   * - ``commit_req_i``
     - in
     - ``commit_req_t``
     - µops to commit
   * - ``flush_valid_i``, ``flush_ready_o``
     - in, out
     - logic
     - flush handshake
   * - ``flush_req_i``
     - in
     - ``flush_req_t``
     - exception or bypass mismatch
   * - ``event_o``
     - out
     - ``event_t``
     - event counts of the cycle
   * - ``status_o``
     - out
     - ``status_t``
     - occupancy

Every struct is a type parameter of the top with a default built from
``Cfg``. The fields below are listed in declaration order, so the first one
is the most significant in the packed value. A transfer takes place on a
rising edge at which valid and ready are both high.

Every input, the release of ``rst_ni`` included, changes between 50 ps and
30% of the cycle after a rising edge of ``clk_i`` (750 ps of the 2,500 ps
cycle). Only the assertion of ``rst_ni`` may come at any time (see Reset).
Every output is stable from 30% of the cycle before the next edge until
50 ps after it.

Decode
~~~~~~

.. list-table::
   :header-rows: 1

   * - Field of ``decode_req_t``
     - Width
     - Meaning
   * - ``slot[W-1:0].valid``
     - 1
     - slot holds a µop; the valid slots form a prefix and slot 0 is valid
   * - ``slot[].insn``
     - 32
     - instruction word; compressed instructions arrive expanded
   * - ``slot[].pc``
     - ``PcBits``
     - PC bits for the predictor
   * - ``slot[].low_conf``
     - 1
     - low-confidence branch; ignored on a µop that is no branch
   * - ``slot[].payload``
     - ``PayloadBits``
     - carried unchanged to dispatch
   * - ``history``
     - ``HistBits``
     - global history of the group

``decode_ready_o`` is driven by a flop. It is low in reset, low from the
cycle after a recovery is accepted until the recovery ends, and low while
the skid buffer is full. Each accepted group becomes one ROB row, even when
it has fewer than W µops.

Instruction classes
~~~~~~~~~~~~~~~~~~~

The block reads register fields only from the encodings below. Any other
encoding is renamed with no source and no destination. ``rd``, ``rs1``,
``rs2`` and ``rs3`` are bits [11:7], [19:15], [24:20] and [31:27].

.. list-table::
   :header-rows: 1

   * - Opcode (bits [6:0])
     - Instructions
     - Destination
     - Sources
   * - 0110111, 0010111
     - lui, auipc
     - int rd
     - none
   * - 1101111
     - jal
     - int rd
     - none
   * - 1100111
     - jalr (branch)
     - int rd
     - int rs1
   * - 1100011
     - conditional branches (branch)
     - none
     - int rs1, rs2
   * - 0000011
     - integer loads
     - int rd
     - int rs1
   * - 0100011
     - integer stores
     - none
     - int rs1, rs2
   * - 0010011, 0011011
     - OP-IMM, OP-IMM-32
     - int rd
     - int rs1
   * - 0110011, 0111011
     - OP, OP-32 (M included)
     - int rd
     - int rs1, rs2
   * - 0101111
     - AMO, lr, sc
     - int rd
     - int rs1, rs2
   * - 1110011
     - csrrw, csrrs, csrrc (funct3 001 to 011)
     - int rd
     - int rs1
   * - 1110011
     - csrrwi, csrrsi, csrrci (funct3 101 to 111)
     - int rd
     - none
   * - 0000111
     - FP loads
     - FP rd
     - int rs1
   * - 0100111
     - FP stores
     - none
     - int rs1, FP rs2
   * - 1000011, 1000111, 1001011, 1001111
     - fused multiply-add
     - FP rd
     - FP rs1, rs2, rs3
   * - 1010011
     - OP-FP, by bits [31:27] as below
     -
     -

.. list-table::
   :header-rows: 1

   * - OP-FP bits [31:27]
     - Instructions
     - Destination
     - Sources
   * - 00000, 00001, 00010, 00011, 00100, 00101
     - fadd, fsub, fmul, fdiv, fsgnj*, fmin/fmax
     - FP rd
     - FP rs1, rs2
   * - 01011, 01000
     - fsqrt, fcvt between FP formats
     - FP rd
     - FP rs1
   * - 10100
     - feq, flt, fle
     - int rd
     - FP rs1, rs2
   * - 11000, 11100
     - fcvt to integer, fmv.x.*, fclass
     - int rd
     - FP rs1
   * - 11010, 11110
     - fcvt from integer, fmv.*.x
     - FP rd
     - int rs1

An integer destination that is x0 is no destination. A source that is x0
reads p0. fence, fence.i, ecall, ebreak and other SYSTEM encodings have no
registers.

The decoder also marks these µops:

- **Branch**: every conditional branch and every jalr.
- **Zero idiom**: an integer µop whose result is zero whatever its sources
  hold, with a destination: addi, addiw, ori, xori with rs1 = x0 and
  immediate 0; andi with rs1 = x0 or immediate 0; add, addw, or, xor, sub,
  subw with rs1 = rs2 = x0; xor, sub, subw with rs1 = rs2; and with rs1 = x0
  or rs2 = x0; lui with immediate 0.
- **Move**: ``addi rd, rs, 0``, ``add rd, rs, x0``, ``add rd, x0, rs``,
  ``or rd, rs, x0``, ``or rd, x0, rs`` with rs ≠ x0, and ``fsgnj.d rd, rs,
  rs``. addiw is no move because it sign-extends, and fsgnj.s is no move
  because an input that is not NaN-boxed becomes the canonical NaN. A move
  whose source is x0 is a zero idiom.
- **Memory kind**: ld, fld, sd and fsd by name. Narrower loads and stores
  of either class are other loads and other stores.

Renaming
~~~~~~~~

Groups are renamed in the order they were accepted, and the µops of a group
in slot order. For each µop in that order:

1. Every source is given the mapping of its architectural register as left
   by all older µops, older slots of the same group included. An x0 source
   gets p0.
2. A zero idiom with a destination maps it to p0 and takes no register.
3. Any other µop with a destination takes the next register of its class's
   free list and maps its destination to it.

A group is renamed whole or not at all. A group accepted in cycle a is in
R1 in cycle a + 1 and completes renaming in cycle a + 2 at the earliest. It
waits in R2 while a row is not free, while the dispatch register is full and
not emptied in that cycle, or while either list cannot cover the registers
its ordinary µops take plus one for each move and bypassed load of that
class (see Move elimination). A move whose root is p0 is not counted,
unless it reads the bypassed load. The registers that a group completing in cycle u can take are
those on the list at the start of cycle u − 1, less those taken in u − 1,
and at most W. A register released by a commit accepted in cycle t is on the
list from t + 3, so it can be allocated from t + 4. The order of allocation
does not depend on these waits. A group waiting in R2 holds the group behind
it in R1, and a third group in the skid buffer, after which
``decode_ready_o`` falls.

The first group after reset takes row 0, and each later group the next row,
wrapping from R − 1 to 0. A recovery sets the next row as stated under
Recovery. A row is free again once its last µop has been committed or
squashed. Up to R rows are in flight.

Snapshots
~~~~~~~~~

A group takes at most one snapshot, for its oldest slot that is a branch with
``low_conf`` set. It takes the lowest-numbered snapshot id that is free at
the start of the cycle in which the group completes renaming. If none is
free, the branch is renamed without one and the event ``snap_unavailable``
is raised. The snapshot holds the state just after its branch: the map with
the writes of the branch and older slots of its group, and each list's head
after their allocations (declined shares included). Its buffer counters take
the shares of those slots that the buffer accepted.

A group completes renaming in the cycle before its dispatch response first
shows valid.

A snapshot is freed when:

- a resolve of its branch, correct or mispredicted, arrives while the branch
  is not squashed. If a recovery is in progress or is accepted in that
  cycle, the free waits until the recovery ends, and it is done before the
  next group completes renaming. Otherwise the id is free from the next
  cycle.
- a recovery squashes its branch;
- an exception is accepted.

Dispatch
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field of ``dispatch_rsp_t``
     - Width
     - Meaning
   * - ``row``
     - log2(R)
     - ROB row of the group
   * - ``slot[W-1:0].valid``
     - 1
     - slot holds a µop; the same slots as at decode
   * - ``slot[].rd``
     - operand
     - destination
   * - ``slot[].rs1``, ``rs2``, ``rs3``
     - operand
     - sources
   * - ``slot[].move_elim``
     - 1
     - eliminated move (MOVELIM builds only)
   * - ``slot[].zero_idiom``
     - 1
     - zero idiom; ``rd`` is p0
   * - ``slot[].byp_load``
     - 1
     - bypassed load (MEMBYP builds only)
   * - ``slot[].snap_valid``, ``snap_id``
     - 1, log2(``Snapshots``)
     - the snapshot taken for this slot
   * - ``slot[].payload``
     - ``PayloadBits``
     - payload from decode

An operand is ``{valid, fp, preg}``: it is valid when the µop has that
register (an x0 source included), ``fp`` is its class and ``preg`` the
physical register. A µop without a destination has ``rd.valid`` low. Fields
of invalid slots and of invalid operands are zero.

``dispatch_valid_o`` comes from the dispatch register. The response holds
still while ``dispatch_ready_i`` is low, unless a recovery is accepted, which
empties the register at the end of that cycle.

Commit
~~~~~~

.. list-table::
   :header-rows: 1

   * - Field of ``commit_req_t``
     - Width
     - Meaning
   * - ``count``
     - log2(W + 1)
     - µops committed, 1 to W
   * - ``slot[W-1:0].pc``
     - ``PcBits``
     - PC bits of each committed µop; ``slot[i]`` is the i-th µop of the
       commit, counted from the commit position, and slots from ``count``
       up are ignored
   * - ``slot[].addr``
     - ``AddrBits``
     - bits [``AddrBits`` + 2 : 3] of the address of each committed load
       or store
   * - ``history``
     - ``HistBits``
     - history of the group

``commit_ready_o`` is high outside reset. A commit names the next ``count``
µops from the commit position, within the commit row and never past the
µops of that row that are not squashed. The commit position starts at row 0,
slot 0, and passes to the next row, slot 0, when the last µop of the row
commits.

A commit accepted in cycle t releases, at the end of cycle t + 2, the old
mapping of every committed µop with a destination, unless that mapping is
p0 or the register still has another live mapping (see Move elimination).
Releases are appended to their lists in slot order. The same cycle
updates the architectural map and each list's committed head, which is the
list position just after the registers allocated by committed µops. The
commit's row is free for renaming from cycle t + 1 when its last µop
commits.

Resolve
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field of ``resolve_req_t``
     - Width
     - Meaning
   * - ``row``, ``slot``
     - log2(R), log2(W)
     - position of the branch
   * - ``snap_valid``, ``snap_id``
     - 1, log2(``Snapshots``)
     - the snapshot given to the branch at dispatch
   * - ``mispredict``
     - 1
     - the branch was mispredicted

``resolve_ready_o`` is high outside reset. A branch is resolved once, and
in an earlier cycle than the one in which it commits. A
mispredict requests a recovery to the point just after the branch. A
resolve of a branch squashed by a recovery may arrive in the cycle that
recovery is accepted or while it is in progress, and is ignored. It must not
arrive after that recovery ends.

Flush
~~~~~

.. list-table::
   :header-rows: 1

   * - Field of ``flush_req_t``
     - Width
     - Meaning
   * - ``kind``
     - 1
     - 0 for an exception, 1 for a bypass mismatch
   * - ``row``, ``slot``
     - log2(R), log2(W)
     - position of the faulting µop or of the load

``flush_ready_o`` is high outside reset. An exception names the µop at the
commit position after that cycle's commit, and squashes it and every younger
µop. A bypass mismatch squashes the load and every younger µop. Like an
exception, it must name a µop at or past the commit position after that
cycle's commit, so never one that the commit of the same cycle or an
earlier one names. A load that mismatches must therefore be held back from
commit until its flush is sent.

Recovery
--------

A recovery point is written (r, k): row r keeps its first k slots, and every
later slot of row r and every younger row is squashed. A mispredicted branch
at (r, s) gives (r, s + 1). A mismatching load or an excepting µop at (r, s)
gives (r, s). With k = 0 the whole of row r is squashed, so a mismatch in
slot 0 of the oldest row squashes every row in flight.

Points are ordered by (age(r), k), where age(r) = (r − c) mod R and c is
the commit row at the start of the cycle. A position (r', s') is squashed by
(r, k) when age(r') > age(r), or r' = r and s' ≥ k.

Acceptance
~~~~~~~~~~

In each cycle the block takes the oldest point among the valid mispredict
resolves and the flush. Ties go to the flush, then lane 0, then lane 1. The
point is accepted when no recovery is in progress, or when it is older than
the point of the recovery in progress. A point at or younger than it is
ignored.

State after a recovery
~~~~~~~~~~~~~~~~~~~~~~

After a recovery to (r, k) the block is as if only the µops up to the point
had been renamed:

- the map holds the mappings left by the last kept µop;
- each list's head is just after the registers the kept µops allocated, so
  the registers of squashed µops are handed out again in their earlier
  order;
- the next group takes row r + 1 when k > 0, and row r when k = 0;
- with k > 0, if row r is the commit row (after that cycle's commit) and
  its commit slot is at least k, every kept µop of row r has been committed,
  so row r is free and the commit position is (r + 1, 0);
- with k = 0, row r leaves flight with every younger row, and if it was the
  commit row the block is empty with the commit position at (r, 0);
- every snapshot whose branch is squashed is free. A snapshot whose branch is
  the µop before the point stays, unless its branch has resolved.

An exception leaves the same state, with the map copied from the
architectural map, the heads from the committed heads, and every snapshot
free.

Groups accepted at decode and not yet dispatched when a recovery is
accepted are discarded, including a group accepted in that cycle. A group
whose dispatch completes in the cycle of acceptance is dispatched, and the
ROB squashes it by its position.

A group that completes renaming in the cycle of acceptance is never
dispatched, but it has been renamed: it raises its events (``renamed``,
``snap_taken`` and the others), takes its row, its registers and any
snapshot, and the recovery then undoes it like every other squashed group.
It needs no decision from the resolve in the same cycle, which keeps the
resolve ports off the paths of R2. Its row is the youngest in flight, so
when no snapshot covers it the walk spends one cycle on it.

Timing of a recovery
~~~~~~~~~~~~~~~~~~~~

Let a recovery be accepted in cycle t. Cycle t + 1 restores the nearest
snapshot whose point is at or younger than (r, k), if there is one. The walk
then undoes, one row a cycle, each row that still holds squashed µops,
youngest first. ``decode_ready_o`` is low from t + 1 and high again at
t + 2 + n, where n is the number of rows walked. With a snapshot taken at the
mispredicted branch itself, n = 0 and the first correct-path group can be
accepted two cycles after the resolve.

An exception copies the architectural map in the first cycle from t + 1 in
which no commit is in C1 or C2 (``status_o.commit_busy`` low), and
``decode_ready_o`` is high again in the next cycle. That is t + 2 with no
commit in flight, and t + 4 after a commit accepted in cycle t. In builds
with sharing (``MovElim`` or ``MemByp``) the copy is followed by a share
walk, which spends one cycle on each row in flight at the copy whose group
made a share (an eliminated move or a bypass) onto a register other than
p0, youngest first, one row a cycle from the cycle after the copy, and
``decode_ready_o`` rises one cycle later for each such row.

A point older than the recovery in progress retargets it. The new point is
restored in the cycle after its acceptance, from a snapshot between it and
the rows already undone if there is one, and the walk goes on from the
youngest row not yet undone. No slot is undone twice, and a row that the
first walk left partly undone is walked again for its remaining squashed
slots. If the retarget is accepted in cycle t2, ``decode_ready_o`` is high
again at t2 + 2 + n2, where n2 counts the rows that still hold squashed µops
not yet undone after the restore. During a recovery, ages are measured from
the commit row at the first acceptance, because commit moves on during a
walk while no row is reallocated.

The recovery latency is measured at the decode port: from the cycle in which
the mispredict is accepted to the first cycle in which ``decode_ready_o`` is
high again.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two mispredicts and a flush in one cycle
     - the oldest point wins; the others are ignored, and their snapshots
       are freed only if unsquashed as stated under Snapshots
   * - Mispredict at the point of the recovery in progress
     - ignored as a recovery; its snapshot is freed when the recovery ends
   * - Correct resolve during a recovery
     - frees its snapshot when the recovery ends, unless squashed
   * - Exception during a branch walk
     - the walk stops with its step of the cycle in which the exception is
       accepted, so no row is undone while the exception waits for
       ``commit_busy`` to fall. The copy from the architectural map
       follows, and the share walk takes only the rows still in flight, so
       rows already undone are not undone again
   * - Commit during a branch walk
     - allowed; commit reads rows older than the point, the walk rows at or
       above it
   * - Commit of the last kept µop of row r while row r is being cut
     - the row is freed and the commit position moves to the next row,
       whichever happens first
   * - Commit during an exception recovery
     - not allowed after the flush cycle
   * - Commit and mismatch flush naming the same µop in one cycle
     - not allowed: the flush must name a µop past that cycle's commit
   * - Decode group and recovery in one cycle
     - the group is discarded
   * - Dispatch and recovery in one cycle
     - the dispatch completes; the ROB squashes it by position
   * - Resolve of a squashed branch
     - ignored, and allowed only until the squashing recovery ends

Move elimination
----------------

In builds with ``MovElim`` an eligible move can be eliminated. Its
destination is then mapped to the register its source reads, it takes no
register from a free list, and it is dispatched with ``move_elim`` set and
``rd.preg`` equal to the register of its source operand (``rs1`` or
``rs2``). The µop needs no execution, and its sources are still given at
dispatch. A move that is not eliminated is renamed like any other µop.

An eligible move is a µop that the decoder marks as a move (see Instruction
classes) and that has a destination. A move whose source register is p0 is
always eliminated and needs no buffer entry.

Any other eliminated move makes a share of its source register P, counted
in the sharing buffer. The buffer has ``ShareEntries`` entries, each tagged
by class and register number, with three counters of ``CounterBits`` bits:

- ``referenced`` counts the shares of P made by µops not squashed. It is
  speculative, and snapshots keep it.
- ``committed`` counts the committed µops that overwrote a mapping of P.
- ``retired`` counts shares of P whose µop has committed. Only builds
  with memory bypass keep it, and in the others it stays zero.

A register without an entry has one live mapping. With an entry it has
``referenced`` + 1 − ``committed``. A mapping is live from the µop that
makes it (allocation, share or reset) until the commit of the µop that
overwrites it, or until the µop that made it is squashed.

Rules of the buffer
~~~~~~~~~~~~~~~~~~~

- **Share.** A group in R2 offers the shares of its ported roots (see
  Declines) to the buffer in every cycle until it completes renaming. The
  shares accepted in the cycle it completes take effect, and offers of
  earlier cycles have none. Shares of a register with an entry add to its
  ``referenced``. Shares of a register without one (a register allocated in
  the same group included) take the lowest free entry, with ``referenced``
  equal to the number of shares and the other counters zero. Only entries
  free at the start of the cycle can be taken.
- **Limits.** ``referenced`` never exceeds 2\ :sup:`CounterBits` − 1 (7).
  For a register with an entry, the buffer accepts its shares in order (see
  Declines) up to 7 − ``referenced`` and declines the rest. Registers
  without an entry take the free entries in the order of their lowest root
  numbers, and one that finds no free entry has all its shares declined.
- **Commit.** Each committed µop whose old mapping names a register with an
  entry adds one to ``committed``. When the new ``committed`` exceeds
  ``referenced`` (compared with one more bit, because one row can add six),
  the entry is freed and the register released, by the youngest such µop of
  the commit. The test reads ``referenced`` as it stands at the start of the
  cycle. A µop with no entry for its old register releases it. Every
  committed µop that made a share adds one to the ``retired`` of its
  register's entry, so a commit with several shares of one register adds
  them all. In builds with memory bypass each entry also has a bypass
  bit, set when a bypass share is applied to it and cleared when the entry
  is freed.
- **Trim.** In every cycle in which no recovery is in progress
  (``status_o.recovering`` low), each valid entry with ``committed`` at
  least one (and, if its bypass bit is set, ``retired`` at least one)
  loses one from ``committed``, from ``referenced`` and from ``referenced`` in every
  snapshot that holds it, and one from ``retired`` if that is at least one,
  together with that cycle's shares, commits and retires. The tests read
  ``committed``, ``retired`` and the bypass bit as they stand at the start
  of the cycle. An entry trimmed
  to ``referenced`` zero is freed. Trim keeps every difference the other
  rules read, and lets a register that is moved again and again stay below
  the limit. An entry that only moves have shared needs no ``retired``
  condition, because a move always reads a mapping whose overwriter is
  younger than the move, so every committed overwrite follows the commit of
  a sharer. A bypassed load can follow the overwrite of the mapping it
  shares, so an entry with its bypass bit set trims only against a retired
  sharer. In builds with memory bypass, once every sharer of a valid
  entry has committed and no recovery is in progress, its ``retired``
  equals ``referenced``, so the entry trims until ``committed`` is zero.
  It is then freed if its register has one live mapping and kept
  otherwise.
- **Recovery.** A restore gives every entry the ``referenced`` of the
  snapshot (an entry the snapshot does not hold gets zero). The walk takes
  one from ``referenced`` for each squashed share it undoes. An entry left
  with ``referenced`` zero and ``committed`` zero is freed. An entry whose
  ``committed`` exceeds its new ``referenced`` has no live mapping, and is
  a zombie until its register is released (see Zombie release). With move
  elimination alone this cannot happen, because the mapping a squashed
  share read is overwritten only by a younger µop, which is squashed too.
- **Same cycle.** Every other combination of share, commit, retire, walk,
  restore and trim on one entry in one cycle takes effect from all sources
  together.

Zombie release
~~~~~~~~~~~~~~

Buffer entries are numbered, and a new entry is always the lowest-numbered
free one. C2 has W release lanes, and lane i serves slot i of the commit
row, so the lanes of slots that the commit in C2 does not name are idle.
A zombie is never trimmed, and only the lowest-numbered zombie is offered
for release, from the cycle after the restore or walk step that made it.
It goes out in the first cycle in which C2 has a lane with no committed
µop whose old mapping of its class is a register other than p0, and no
other zombie goes out while it waits, even one of the other class. With
no commit in C2 every lane qualifies. The zombie takes the highest such
lane, so it is appended to its list after that cycle's commit releases of
lower lanes. It is on the list from the next cycle, and its entry is free
from then on.

Declines
~~~~~~~~

The outcome of the offers in the cycle a group completes is final. Every
accepted share takes effect, and every declined share is renamed as an
ordinary µop in that same cycle, so a decline costs no cycle. Registers are
assigned in slot order from the list position to the slots that take one,
ordinary µops and declined shares alike. A source that passes through a
declined share of its group reads that µop's new register (the youngest
such µop on its way).

Shares are grouped by root. The root of an eliminated move is found by
following its source through the older moves of its group, to a slot of the
group or to an architectural register as it stood before the group. Two
moves have the same root when they end at the same slot or at the same
architectural register. A bypass has its load's slot for its root, and so
does a move that reads the bypassed load. Moves whose root is p0 make no
share and have no root.

The roots of a group are numbered 1, 2, … in slot order of their first
share, and the group has K = min(``SharePorts``, W) ports (4 in the default
build). Every share of a root numbered above K is declined before the
buffer's rules apply. When the root of a bypassed load whose value
register is not p0 is numbered above K, only the bypass is declined for
the ports. A move that reads the load then makes no share and is not
counted (see Memory bypass). A bypass of p0 and the moves that read it are
never declined for the ports, whatever their root's number.

Roots numbered K or below can name one register. This happens when two
architectural registers map to one shared register, or when a bypass's
value register is also the root of a move, which includes a store of the
group whose data register an older slot of the group allocates. Such roots
join: the buffer takes their shares as those of one register, ordered by
root number and in slot order within a root. Under Limits above, the
shares of a register are accepted in that order up to the limit, and the
rest are declined. So the shares of a root are all accepted, all declined,
or accepted up to a slot and declined from it on, and a root is declined
only when every root of the same register with a higher number is declined
whole. A move whose source passes through a declined move has that move's
root and a higher rank in it, so it is declined too.

A bypass whose producer is a store of the group follows the same rule when
the store's data operand passes through eliminated moves of the group that
are offered to the buffer. Its root stays the load's slot with its own
number, but it names the register of those moves' root, as if every move
on the way were kept. It therefore joins that root and ranks after the
moves. When the buffer declines such a move, which then takes a new
register and passes it to the store as its data, the bypass and the moves
that read the load are declined too, under the same cause. For example,
with x3 mapped to Q at ``referenced`` 7, the group ``mv x5,x3 ; sd
x5,0(x10) ; ld x7,0(x10) ; mv x8,x7`` with the load predicted from the
store declines all three shares at the limit (``decline_saturated`` 3,
``byp_declined`` 1), and the store's ``rs2.preg`` is the move's new
register. A move declined for the ports is not such a move, because the
chain stops at it and the store's data is its new register.

Two cases of a predicted load are left free: a load whose producer leaves
flight before its group completes (see Memory bypass), and a load whose
producer's value register is p0. Whether such a load holds a root number,
and whether the moves that read it hold one, is left free, and a model
accepts the numbering with or without them. In the first case the load and
the moves that read it are renamed as ordinary µops. When such a load holds
a root number above K, the bypass is counted once in ``decline_ports``,
and otherwise no decline is counted. In the second case the load and the
moves that read it are mapped to p0 without a share.

Apart from the two cases above, the roots past K and the loads dropped
before the buffer (see Memory bypass), no share is renamed as an ordinary
µop before it is offered. The block keeps no hint on the mappings of the
map table and no count of free entries for the pipeline.

The trim depends on the cycle in which commits and recoveries fall, so the
outcome of each move is given by ``move_elim``. A model follows it and
checks the rules it can see: an eliminated move takes its source's
register, the declines of one register come in the order given above, no
root past K is accepted, a register never has
more than 2\ :sup:`CounterBits` live mappings, at most ``ShareEntries``
registers have more than one, and a register is released exactly when its
last live mapping ends by a commit.

The log keeps a share flag per slot, so that the walk, the exception share
walk and commit find the entry again. A row therefore holds shares of at
most K registers. ``status_o.share_used`` counts the entries in use at the
start of the cycle.

Memory bypass
-------------

In builds with ``MemByp`` a load can take its value from an older µop
instead of from memory. The block predicts, for the oldest eligible load of
each group, which older µop last held the value that the load will read
(its producer), and maps the load's destination to the producer's value
register as a share. The load is dispatched with ``byp_load`` set and
``rd.preg`` equal to that register. It still executes, but it never writes
its destination. The load-store unit compares the loaded value with the
register and, when they differ, sends a flush of kind bypass mismatch
naming the load.

Loads and producers
~~~~~~~~~~~~~~~~~~~

- An eligible load is an ld whose rd is not x0, or an fld. Only the oldest
  eligible load of a group can be bypassed.
- The producer of an ld is an older sd or an older eligible ld. The producer
  of an fld is an older fsd or an older fld. Narrower loads and stores never
  pair, and neither do two µops of different classes.
- The value register of a store producer is its ``rs2.preg`` and that of a
  load producer its ``rd.preg``, both as dispatched. A bypass that reads a
  store of the group through moves of the group is offered on the moves'
  root (see Declines), which is the store's ``rs2.preg`` whenever the
  bypass is accepted.
- The producer is either a store in the same group, older than the load, or
  a µop of an earlier group at most R − 1 rows before the load's row. In
  the second case it must still be in flight: not squashed, and not named
  by a commit accepted before the cycle in which the load's group completes
  renaming. With (c, cs) the commit position and U the rows in flight at
  the start of that cycle, a producer at (p, s) is in flight when
  (p − c) mod R < U, s ≥ cs if p = c, and s is below the length of row p.
- A producer whose value register is p0 maps the load to p0, with no share.

Sharing
~~~~~~~

Any other bypass is a share of the value register P under the rules of the
buffer given under Move elimination: it adds one live mapping of P, counts
against the limit on ``referenced`` and on free entries, and is declined
like an eliminated move. It is the first share of its root (see Declines),
and the moves that read the load follow it. A load with a confident
prediction that is not bypassed (``byp_declined``) is renamed as an
ordinary µop, and so is every move of its group that reads it. How they
are counted depends on where the bypass is dropped:

- The buffer declines the bypass at the limit or for want of a free
  entry. The moves that read the load rank after it in its root, so they
  are declined shares too, and the load and each such move count once
  under the bypass's cause (``decline_saturated`` or ``decline_full``).
- The load's root is numbered above K. The bypass is counted once in
  ``decline_ports``, and the moves that read the load make no share and
  are not counted.
- The bypass is dropped before the buffer, because the producer has the
  wrong kind or class, or is not in flight. Nothing is offered, no entry
  is taken and the moves that read the load make no share. No decline is
  counted, unless the producer leaves flight while the load holds a root
  number above K (see Declines).

The producer is tested for flight in the cycle in which the group
completes renaming, whether its value register is p0 or not.

The predictor's lookup and training rules are given in the architecture
document (Memory bypass). Its rule that a training write holds off a lookup,
and its rule that the first group after a mismatch drops the training
writes of its cycle, concern the base, short and long tables only. Writes
of the store distance table are never held off or dropped by either rule,
so neither rule moves the barrier of dropped stores.

Which loads are bypassed depends on predictor state trained at commit, so a
model follows ``byp_load`` and checks the rules above: the producer exists,
is in flight and has the right kind and class, the load takes its value
register, and the register accounting counts the share.

Mismatch
~~~~~~~~

A flush of kind bypass mismatch at (r, s) recovers to (r, s) like any other
flush (see Recovery), so the load itself is squashed, and the event
``byp_mismatch`` is raised when it is accepted. It may name only a bypassed
load that is in flight. The first group accepted at decode after the
mismatch is accepted makes no bypass, so the refetched load, which the
front end sends again first in that group, cannot mismatch again. A later
recovery of another kind accepted before that group cancels the rule.

Commit fields for the predictor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A commit carries, for each committed µop, the ``pc`` bits given with it at
decode, and for each committed load or store ``addr``, bits
[``AddrBits`` + 2 : 3] of its byte address (so every access within one
doubleword has the same ``addr``). ``history`` is the history given with
the group at decode. The fields of other slots are ignored.

Events and status
-----------------

``event_o`` is registered. It gives in cycle n + 1 the counts of cycle n,
the cycle in which the group completes renaming or the recovery step takes
place. All are zero in reset and in the first cycle after it.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``renamed``
     - µops of the group completing renaming
   * - ``move_eligible``, ``move_eliminated``
     - moves among them (the µops the decoder marks as moves, counted in
       every build), and moves eliminated
   * - ``zero_idiom``
     - zero idioms among them
   * - ``decline_saturated``
     - shares declined at the limit on ``referenced``
   * - ``decline_full``
     - shares of a root declined for want of a free entry
   * - ``decline_ports``
     - shares of a root numbered above K. A move that reads a load whose
       bypass is declined for the ports makes no share and is not counted.
   * - ``trim``
     - a buffer entry was trimmed
   * - ``byp_predicted``
     - the load of the group completing renaming has a confident prediction
       (never in the first group after a mismatch)
   * - ``byp_made``, ``byp_declined``
     - that load was bypassed, or was predicted and not bypassed
   * - ``byp_mismatch``
     - a bypass mismatch flush was accepted
   * - ``snap_taken``, ``snap_unavailable``
     - a snapshot was taken; a low-confidence branch found none free
   * - ``walk_cycle``
     - the walk of a mispredict or mismatch recovery undid a row (the
       exception share walk never raises it)
   * - ``stall_int_regs``, ``stall_fp_regs``, ``stall_row``,
       ``stall_dispatch``
     - a group in R2 waits for integer registers, FP registers, a row, or
       the dispatch register; every cause that holds is raised
   * - ``stall_recovery``
     - a recovery holds ``decode_ready_o`` low (every cycle with
       ``status_o.recovering`` high), whether ``decode_valid_i`` is high or
       not
   * - ``train_dropped``
     - loads and stores whose training was dropped (see the architecture
       document, Memory bypass)

``status_o`` gives ``int_free`` and ``fp_free`` (registers on each list at
the start of the cycle), ``rows_used`` (rows in flight), ``share_used``
(buffer entries in use), ``recovering`` (a recovery is in progress) and
``commit_busy`` (a commit is between acceptance and the end of its C2
cycle). ``share_used`` counts zombies. ``int_free``, ``fp_free`` and
``rows_used`` are left free while ``recovering`` is high, so a model does
not check them in those cycles. After a drain, with every µop
committed, the commit pipeline empty and no zombie left, ``int_free`` is
223 less the number of distinct integer registers other than p0 that the
architectural map names, and ``fp_free`` is 192 less the number of
distinct FP registers it names. Trims then go on one step a cycle, so
``share_used`` settles later. Let f be the first cycle in which nothing is
in flight, ``commit_busy`` and ``recovering`` are low and no zombie is
left. From cycle f + 7 (f + 2\ :sup:`CounterBits` − 1) ``share_used`` is
the number of registers other than integer p0 that two or more
architectural registers name.

Reset
-----

The block has one clock domain, so a reset applies to all of it. While
``rst_ni`` is low every ready and valid output is low, and no transfer is
accepted. Reset leaves the maps and lists as stated under Register name
space, row 0 as both the next row and the commit position, every snapshot
free, the buffer empty and no recovery in progress.

``rst_ni`` may be asserted at any time. It must be released synchronously
to ``clk_i``, within the input timing given under Ports, because the block
has no reset synchronizer. Every ready output is driven by a flop that
rises at the first clock edge at which ``rst_ni`` is high, so a transfer can
be made in the first cycle after reset. State that reset does not clear
(the rename log contents and snapshot contents) is never read before it is
written.
