Remora-RAT architecture
=======================

Remora-RAT renames up to six µops a cycle in two stages and reclaims
physical registers at commit. This note describes the design as built. The
ports and the behaviour seen at them are specified in the interface
specification (``interface.rst``), which is the reference where the two
differ.

We follow the sharing scheme of "Cost-Effective Physical Register Sharing"
(sections on the in-flight shared register buffer and its users). Move
elimination and memory bypass are its two users.
The plain build has the same row, log and recovery structure, without the
buffer, the hints and the log's share flags.

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Holds
     - Job
   * - ``rmr_rat``
     - nothing
     - top, wires the units
   * - ``rmr_group_decode``
     - nothing
     - register fields and classes, moves, zero idioms, memory kinds,
       branches, RAW and WAW links in the group
   * - ``rmr_rename_pipe``
     - skid buffer, R1, R2, last-group register
     - stalls, R1 forwarding pointers, destination assignment, operand
       select, log row, snapshot capture request
   * - ``rmr_map_table``
     - 31 integer and 32 FP mappings, 12 map snapshots
     - 24 read ports, slot-ordered writes, mid-group capture, restore, walk
       undo, copy from the architectural map
   * - ``rmr_free_list`` (two)
     - circular list, six-register window, head, tail, committed head, 12
       head snapshots
     - six pops and six releases a cycle
   * - ``rmr_rename_log``
     - 42 rows of six entries, row lengths, row share flags, tail, commit
       position, commit sequence row, and with bypass a wide-memory bit per
       slot and the lookup fields per row
     - row allocation, commit position, cuts, five read ports (memory
       kinds of the commit row, C1, walk, producer row, and the row
       lengths)
   * - ``rmr_commit_map``
     - C1 and C2 registers, architectural map, the trained load's and
       store's fields in C1, C2 and the request register
     - releases, committed heads, choice of the trained load and store
   * - ``rmr_recovery``
     - snapshot valid bits, positions and resolved bits, recovery point,
       state
     - intake, acceptance, restore, walk, exception copy and share walk
   * - ``rmr_share_buffer``
     - 32 entries, 12 snapshots of valid bits and biased ``referenced``
       counters
     - share match and allocation, commit match and free test, retire,
       restore, walk decrement, trim, zombie release
   * - ``rmr_clock_gate``
     - nothing
     - technology wrapper of the clock gate on each snapshot bank
   * - ``rmr_rename_r2``
     - nothing
     - R2 register select: every allocation's register for each count of
       declines below it, picked late by the declines
   * - ``rmr_rename_dispatch``
     - dispatch register
     - dispatch response of a completed group, hold while dispatch stalls
   * - ``rmr_rename_events``
     - event register
     - event counts of the group in R2, stall causes
   * - ``rmr_rename_bypass``
     - no-bypass flag, predicted load slot, producer value and position
     - lookup launch, producer in R1, value and flight test in R2
   * - ``rmr_bypass_pred``
     - base, short and long tables and the store distance table in
       macros, lookup hold register, training stage, barrier, sweep
     - prediction for one load a group, training at commit
   * - ``rmr_ram_sp``, ``rmr_ram_1r1w``
     - nothing (the macro, or flops for other shapes)
     - technology wrappers of the single-port and register-file macros

Block diagram
-------------

::

   decode ──► skid ──► R1 ──────────────► R2 ──────────► dispatch reg ──► dispatch
                      │ decode, links     │ assign, select
                      │ map reads ◄───────┤ map write, capture
                      │                   │ pops ◄──── free lists ◄── releases
                      │                   └ log row write ──► rename log
   commit ──► C1 (log read) ──► C2 (architectural map, releases, committed heads)
   resolve, flush ──► recovery ──► restore, walk undo, cut, copy

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Accept
     - The group goes into R1, or into the skid buffer when R1 cannot
       advance. ``decode_ready_o`` is a flop that is high when the skid
       buffer will be empty and no recovery is in progress.
   * - R1
     - Decode. In-group RAW and WAW links. 24 map reads (rs1, rs2, rs3 and
       the old destination per slot). For every operand not produced in the
       group, a pointer to the youngest writer in the group completing R2
       this cycle, if any.
   * - R2
     - Destinations from the free-list windows in slot order. One select
       per operand among this group's new registers, the last group's
       registers and the registered map value. Map write, pops, log row
       write, snapshot capture, dispatch register load.

R1 advances only when R2 completes or is empty in the same cycle, so every
pointer formed in R1 refers to the group completing R2 in that cycle. That
group's destinations are kept in the last-group register for R2's use in
the next cycle. R1 is recomputed every cycle from its register, so a group
that waits in R1 always takes the map as it stands when it advances.

R2 completes when both windows cover its allocations, a row is free and the
dispatch register is empty or being emptied. A recovery accepted in a cycle
lets the group in R2 complete that cycle, because its row and registers are
undone by the restore or the walk. The skid buffer, R1, R2 and the dispatch
register are then emptied at the end of the cycle.

Free list
---------

Each list is held in six interleaved banks, one per slot of a group, so that
list position p lies in bank p mod 6 at row p / 6. Six consecutive
positions then fall in six different banks, and each bank serves one read
and one write a cycle. The integer list has 228 positions (38 rows) for its
223 registers and the FP list 192 (32 rows). The free count, taken from the
head and tail, says when a list is full. Every pointer is a wrap bit, a row
and a bank, and wraps by compare and subtract.

R2 never reads the banks. It uses a window of six flops, which holds the
registers at the head. Each bank reads, at a registered row, the one
position it holds among the six past the window, and a rotation by the
head's bank puts the reads in list order. The next window is taken from the
window and the reads by the pop count. The pop count is registered in R2
and the pop itself comes late, so both next states are formed and the pop
selects between them last. Only positions below the free count at the
start of the cycle are valid, so a register released at the end of cycle t
is in the window from t + 2. A head restore, return or copy empties the
window, and the next cycle reads from the new head.

Releases are packed in lane order from the tail, one to a bank, so each bank
takes at most one write a cycle. The committed head advances by the
allocations of committed µops. Twelve head snapshots hold the head after
the branch's allocations, each on its own gated clock.

Rename log and rows
-------------------

Each row entry holds the destination's class and number, whether a register
was allocated, and the new and old mappings. The log also holds the row
lengths, the tail row, the commit position and the number of rows in
flight.

The share flag of a slot is not stored. A destination that was mapped
without an allocation is a share unless it maps to integer p0, which is
never shared, so the log rebuilds the flag at each read port from the
other fields. Each row keeps one flag of its own, set when its group made a
share, which the exception share walk reads for every row at once.

A row length counts the slots that have not been undone. A cut sets a row's
length and moves the tail to just after it (or to it, for length zero). If
every kept slot of the cut row has been committed, the row is freed and the
commit position moves on. Commit accepted in the same cycle is applied
first. Restore, walk and exception all use the same cut.

The C1 read port serves commit, and a second read port serves the walk.
The walk's row, and its length, are read a cycle ahead into registers, so
the row select stays off the paths of the undo and the buffer's
decrements. With bypass, a narrow port returns the memory kinds of the
commit row in the cycle a commit is accepted, and the producer-row port
serves R1.

Commit
------

C1 holds the accepted request with its row and first slot, and reads the
row. C2 holds the entries it read and, for each committed slot with a
destination, writes the architectural map (the youngest slot wins), releases
the old mapping unless it is p0, and advances the committed heads. The
block never refuses a commit outside reset.

With bypass, the load and the store that the commit trains are chosen in
the cycle it is accepted, from the memory kinds of the commit row. C1 then
holds only their slots, PC and addresses, the history and the sequence row.
The classes and the row's lookup fields are added from the C1 read, because
the row can be written again from the end of C1 on, and the request goes on
through C2 to the predictor.

Sharing buffer
--------------

Each entry holds a valid and a zombie bit, the class and register number,
``referenced``, ``committed`` and ``retired`` counters, and a trim bias, all
of ``CounterBits``. A register with no entry is singly mapped.

The six rename ports carry R2's share requests in slot order. Requests for
one register are grouped by comparing the ports pairwise, and each request
gets its rank in its group. A request that matches an entry is declined for
saturation when its rank exceeds the entry's headroom (the complement of
``referenced``, because the limit is all ones). Registers without an entry
are counted in slot order of their first request, and the ones past the
entries free at the start of the cycle are declined as full. Each entry
tests every rank against its own counter, and the free count gives a test
for each rank among the new registers, both from registered state, so the
matches only steer short selects. The declines depend only on the requests
and on registered state, so the pipeline's completion can wait for them. When the group completes, each new register
takes the free entry whose rank among the free entries equals its own rank.

The walk's decrements use the same match ports, because the pipeline is
empty during a recovery. The six commit lanes have match ports of their
own. Each lane makes the free test itself: its rank among the lanes that
name one register is compared with ``referenced`` less ``committed`` of the
entry it matches, which gives the test on the next value without the wider
adder. The youngest such lane releases the register.

A trim takes one from ``referenced``, ``committed`` and ``retired`` and adds
one to the bias. A snapshot stores ``referenced`` plus the bias, so a
restore reads the stored value less the current bias. This gives the same
value as taking one from every snapshot at each trim, and leaves snapshot
storage written only at capture. The bias is zeroed when the entry is
allocated.

Snapshot capture stores the buffer's next state, less the shares of slots
younger than the branch. A capture never meets a restore, a walk or a trim,
so the stored value is the current biased value plus the older shares of
the group. Valid bits of the snapshots are cleared when their entry is freed
or becomes a zombie.

The free-entry count that R1's pre-decline reads is summed over the
registered valid and zombie bits, so no path runs into it from R2's offers
or declines. Shares and allocations are formed for every offer, and the
late apply, which takes only the accepted offers, selects last. A new
entry is matched and grouped on the register R1 ranked for its root, and
its tag is written from the final register, which a decline below it can
move.

Each entry of a build with memory bypass has a bypass bit, set when a
bypass share is applied and cleared with the entry. An entry without it
trims on ``committed`` alone, like the move-elimination build, and a trim
lowers ``retired`` only when it is at least one.

Move elimination
----------------

R1 follows every operand through moves of its group that are candidates for
elimination, so each operand points at its root, and keeps the set of slots
it passed through. A candidate whose source reads a mapping with a
saturation hint, or whose root's new entry the free-entry count cannot
cover, is renamed as an ordinary µop from the start. Needs are counted by
root: the offers of one root need one entry, and none if the root's
mapping carries a shared hint, which the map table keeps beside the
saturation hint. R2 offers the rest to the buffer and completes whatever
the buffer declines. R1 hands over the root slot of each move decoded,
so the register named in an offer passes a single select from the window.
Each slot that can take a register has W + 1 candidates, the window entry
at its rank plus each count of declines below it, formed early in
``rmr_rename_r2``. The declines pick one late, so a declined move takes a
register in slot order in the same cycle, the later allocations of its
class move up by one, and an operand whose chain passed a declined move
reads the youngest such move's register. Every operand and destination is
one select over the final registers of the slots, the bypass value and its
early root, and the bypass value itself picks among candidates formed
before the declines. The pops
are the early count plus the declines, which the free lists take through
a late one-hot select. The register stall reserves one register for each
offered share, so the window always covers the declines.

Memory bypass
-------------

The bypass predictor ``rmr_bypass_pred`` holds a tagless base table and two
tagged tables, each in one single-port ``fakeram_64x20`` macro behind
``rmr_ram_sp``, and the store distance table in two ``fakeregfile_128x64``
macros behind ``rmr_ram_1r1w``. Every table is read at most once a cycle.

Tables
~~~~~~

.. list-table::
   :header-rows: 1

   * - Table
     - Entries
     - Entry, most significant first
     - Index
   * - base
     - 64
     - distance row (6), distance slot (3), confidence (2)
     - fold(pc, 6)
   * - short
     - 64
     - valid, tag (8), distance row (6), distance slot (3), confidence (2)
     - fold(pc ^ hs, 6)
   * - long
     - 64
     - valid, tag (8), distance row (6), distance slot (3), confidence (2)
     - fold(pc ^ hl, 6)
   * - store distance
     - 1,024
     - valid, load, fp, sequence row (10), sequence slot (3)
     - fold(addr, 10)

fold(x, n) is the XOR of the n-bit pieces of x taken from bit 0 upwards,
the last piece padded with zeros. hs is the low 8 bits and hl the low 16
bits of the group's history, zero-extended to the PC width. The tags are
fold(pc, 8) ^ rev(fold(hs, 8)) for the short table and
fold(pc, 8) ^ rev(fold(hl, 8)) for the long one, where rev reverses the
order of 8 bits. A table entry uses the low bits of the macro's 20-bit
word, and the base table leaves 9 bits unused.

A distance is a row difference (0 to R − 1) and the producer's slot. A
commit sequence number is the number of rows the commit position has left,
modulo 2^10, followed by the slot, so the row difference of two sequence
numbers needs no division.

Lookup
~~~~~~

The pipeline launches the lookup in the cycle a group enters R1, for the
oldest eligible load of that group, with its PC bits and the group's
history. The three tables are read at that edge. In R1 the provider is the
long table if its entry is valid with a matching tag, else the short table
on the same test, else the base table. The prediction is made when the
provider's confidence is 2 or 3, and the candidate producer row is the
load's row less the distance row, modulo R. The outputs stay valid while
R1 holds the group.

No lookup is made in a cycle in which any table takes a training write,
during the reset sweep, or for a group without an eligible load. Such a
group is unpredicted and its load is not trained. The first group after a
bypass mismatch is the exception: its lookup is always made, and the
training writes due in that cycle are dropped and counted, so that its
mismatch mark reaches the provider.

The pipeline then finds the producer. A distance row of 0 names a slot of
the same group, which must be an older sd or fsd of the load's class. A
row of the group completing R2 in that cycle is read from the last-group
register next cycle. Any other row is read from the rename log in R1, whole,
and registered. R1 drops the bypass when the slot has the wrong kind or
class, or is no longer in flight as seen in R1. R2 makes the flight test
again in each cycle it offers the share. The test is made a cycle ahead,
on the next commit position, rows in flight and row lengths of the rename
log, and registered, so the offers leave flops. An assertion compares it
with the test on the state of the cycle.

The rename log keeps, for each row, the provider, its confidence, the
distance, and a mismatch mark that is set on the first group after a bypass
mismatch. A group that was not looked up keeps the provider code none
(``RmrProviderNone``), so no separate lookup bit is stored. Each slot keeps
one bit for a wide memory µop (an ld with a destination, an fld, an sd or an
fsd), and a store keeps its data register in the otherwise unused
new-register field. A store has no destination, so a narrower store is
marked in bit 0 of its rd field. The log turns these back into the memory
kind (``rmr_log_mem_e``) at its read ports: a wide µop with a destination is
a load, one without a destination a store, and a marked slot without a
destination a narrower store.

Training
~~~~~~~~

Commit trains at most one load and one store per commit request. The load
is the oldest committed ld or fld with a destination, and the store the
youngest committed store of any width. Other committed loads of those kinds
and other stores are dropped and counted in ``train_dropped``. The load
carries its row's lookup fields when it is the row's oldest eligible load.
The request reaches the predictor in the cycle after C2.

In the first training cycle the distance table is read at the load's index,
and written at the same edge:

- by the store, when it is younger than the load or there is no load: sd
  and fsd write {1, 0, fp, sequence number}, a narrower store writes the
  entry invalid;
- by the load otherwise, with {1, 1, fp, sequence number};
- by both, when they fall in different banks (bank = index bit 0). When
  they fall in the same bank on different entries, the load's write is
  dropped and counted, because a lost load entry only lengthens a later
  distance. On the same entry the younger wins.

A read returns the entry as it was before the writes of the same edge. The
load's actual producer is the store of the same request when that store is
older and has the same index, and otherwise the entry read. The actual
distance is valid when that entry is valid, has the load's class, and its
row difference (load's sequence row less the entry's, modulo 2^10) is at
most R − 1, and, for a difference of 0, its slot is below the load's.

A store that commit drops leaves its entry stale, and a load that read it
would learn a producer older than the true one. The predictor therefore
keeps a barrier, the sequence number of the youngest dropped store. An
entry read from the table that is older than the barrier gives no actual
distance. The barrier for a request is its own youngest dropped store when
that store is older than the load, and otherwise the register, which every
dropped store updates. A barrier is never retired, so once it is about
1,024 rows old it can block short distances until the next dropped store. Sequence rows wrap at 2^10, so an
entry older than 1,024 rows can alias to a short distance. That only trains
a false distance, which validation catches.

In the second cycle the load trains the tables, if it carries lookup fields
(provider P with confidence c and distance D):

- mismatch mark: P's confidence becomes 0;
- actual distance valid and equal to D: P's confidence rises by one, up to 3;
- actual distance valid and different: if c > 0, P's confidence falls by
  one; if c = 0, P takes the actual distance with confidence 1. In both
  cases, if P is not the long table, the next longer table takes an entry
  at its index with valid set, its tag, the actual distance and
  confidence 1;
- actual distance invalid: if c > 0, P's confidence falls by one.

A tagged entry written by training is always valid with the load's tag.
The provider is written only when its entry changes from what the lookup
read, and the entry taken in a longer table is always written. A load
without lookup fields writes no predictor table.

After reset the predictor sweeps every word of every table to zero, one
word of each macro at each of the first 128 clock edges with ``rst_ni``
high. The first of these edges ends the cycle before the first cycle after
reset, so the sweep covers cycles 0 to 126 after reset. During the sweep no
lookup is made and every training request is dropped and counted. Decode is
accepted as usual.

Area budget
-----------

The area target allows the features 0.2 times the plain build, which was
2,660 µm² over the plain build's 13,298 µm² in ``make synth`` when the split
was made. We split that sum by part as below.
A part's figure is its area in the default build less that in the plain
build, and ``make synth`` prints each against its budget from
``syn/area_budget.tsv``. The figures in the table are those of the RTL as
described here.

.. list-table::
   :header-rows: 1

   * - Part
     - Holds
     - Now (µm²)
     - Budget (µm²)
   * - RAM macros
     - the base, short and long tables and the two banks of the store
       distance table
     - 712
     - 712
   * - Predictor logic
     - lookup hold and tag registers, training stage, barrier, sweep,
       hashes and write selects
     - 147
     - 100
   * - Sharing buffer
     - 32 entries and their counters and bypass bits, 12 snapshots of
       ``referenced`` and valid bits, 13 match ports, trim and zombie
       release
     - 2,921
     - 1,100
   * - Rename log
     - a wide-memory bit per slot, lookup fields and share flag per row,
       commit sequence row, the producer-row read port, the commit row's
       memory-kind read port
     - 898
     - 330
   * - Rename pipeline
     - bypass in R1 and R2, share offers, move chains, entry needs and
       pre-decline in R1, the late re-rank of declined shares, the added
       events, PC and history in the skid buffer
     - 911
     - 300
   * - Commit map
     - the choice of load and store at acceptance, and their slots,
       classes, PC, addresses and lookup fields, the history and the
       sequence row held through C1, C2 and the request register
     - 171
     - 70
   * - Map table
     - saturation and shared hints
     - 252
     - 30
   * - Recovery
     - the exception share walk
     - 59
     - 18

Together with 194 µm² in units without a budget (mostly the free lists'
late pop select), the default build is 19,636 µm², 1.475 times the plain
build (``make synth``). The known issues
list the parts that are over their budget.

Gated snapshot clocks
---------------------

The map table's twelve snapshot banks and the buffer's snapshot counters
are written only at capture. Each bank has its own clock gate
(``rmr_clock_gate``), so a capture costs no select per bit. The wrapper holds
a latch model for simulation, and synthesis places the library's integrated
clock gate in its place and times its enable.

Recovery
--------

The recovery unit keeps, for each snapshot, a valid bit, the branch
position and a resolved bit, and an age matrix written at capture. A
recovery point is (row, kept slots) and compares by age from the commit
row. While a recovery is in progress, ages stay measured from the commit
row of its first acceptance. Commit goes on during a walk but no row is
reallocated, so every row in flight keeps its order, and a snapshot whose
branch has committed meanwhile stays older than any new point and is never
chosen for a restore.

.. list-table::
   :header-rows: 1

   * - State
     - Work
   * - Idle
     - A resolved snapshot is freed at the end of the cycle, unless a
       recovery is accepted in it. A request is accepted as the interface
       specification states.
   * - Restore
     - The cycle after any acceptance. Snapshots whose branches are squashed
       are freed. The nearest snapshot at or younger than the point, found
       with the age matrix, restores the map and both heads, and the log is
       cut after its branch. With no such snapshot nothing is restored.
   * - Walk
     - One row a cycle from the tail down. Each squashed slot gives its old
       mapping back to the map (the oldest slot of the row wins), its
       allocation back to its list's head and its share back to the buffer,
       and the row is cut. The walk ends
       with the point's own row, which is skipped when its length does not
       exceed the kept slots, as it is for a branch that ends its group.
   * - Exception
     - Waits until C1 and C2 are empty, copies the architectural map and
       the committed heads, frees every snapshot and cuts the log at the
       commit position. With sharing, a share walk follows: one row a cycle
       from the tail and row lengths as they stood at the copy, down to the
       commit row, over the rows whose group made a share (the others are
       skipped in no time), subtracting the shares of the slots not yet
       committed. It starts from the current tail, so rows a branch walk
       has already undone are not subtracted again.

Snapshots resolved during a recovery are freed at the end of its last
cycle, not in the first idle cycle after it. By then the branch may have
committed and its row left flight, and a recovery accepted in that idle
cycle would measure ages from the new commit row and could take the stale
snapshot for a restore.

Any acceptance, in any state, enters Restore next. Because the tail has
already moved back over the rows undone, a retarget walks on from there,
and a snapshot chosen then is never younger than the rows already undone.
