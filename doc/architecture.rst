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
buffer and the log's share flags.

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
       branches, RAW and WAW links of the group that R1 loads
   * - ``rmr_rename_pipe``
     - skid buffer, R1 with its decode, R2, last-group register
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
     - K root ports for shares and walk decrements, allocation, commit
       match and free test, retire, restore, trim, zombie release
   * - ``rmr_clock_gate``
     - nothing
     - technology wrapper of the clock gate on each snapshot bank
   * - ``rmr_rename_r2``
     - nothing
     - R2 register select: every allocation's register for each count of
       declines below it, picked late by the declines
   * - ``rmr_rename_r2_state``
     - R2 move, bypass and share state, the bypassed load and the moves
       through it
     - value selects of the bypass, the bypassed load and the moves through
       it decoded on the way into R2
   * - ``rmr_rename_share_ports``
     - nothing
     - port fields and registers, ports that meet on one register, the
       buffer's answers turned into declines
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
                      │ chains, ports     │ assign, select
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
       buffer will be empty and no recovery is in progress. The group that
       R1 loads, from the skid buffer or the port, is decoded on the way
       in (fields, classes, moves, in-group RAW and WAW links), and R1
       registers the decode beside the group.
   * - R1
     - 24 map reads (rs1, rs2, rs3 and the old destination per slot). For
       every operand not produced in the group, a pointer to the youngest
       writer in the group completing R2 this cycle, if any. Move chains,
       root numbers and ports, and the bypass decision.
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

R2 never reads the banks. It uses a window of six registers at the head.
Each bank reads, at a registered row, the one position it holds among the
six past the window, and a rotation by the head's bank puts the reads in
list order. The pops of a group are a base count, registered in R2, and
the declined shares, which come late in the cycle. The window and the reads
are shifted by the base count into twelve source flops, and the extra count
is registered beside them. The window is taken from these flops by the
registered count at the start of the next cycle, so the late count steers
only the head, the window count and the bank rows, whose next values are
formed for every extra count ahead. The extra count comes as a
thermometer, sorted from the declined slots, whose edge selects. A bank
that advances its row at some count also does at every larger one, so its
row advances straight from the thermometer bit of the first such count.
The pop itself also comes late, and selects between the popped and held
values last. The window and the bank rows compare the free count only with
counts up to 12, so they read it clipped at 13, which is formed from the
row and bank differences of the head and tail and not from the full
distance. Only positions below the
free count at the start of the cycle are valid, so a register released at
the end of cycle t is in the window from t + 2. A head restore, return or
copy empties the window, and the next cycle reads from the new head.

Releases are packed in lane order from the tail, one to a bank, so each bank
takes at most one write a cycle. The valid lanes below each lane are counted
as a thermometer, whose edge and the tail's bank pick the lane's bank
without an adder. The committed head advances by the
allocations of committed µops. Twelve head snapshots hold the head after
the branch's allocations, each on its own gated clock. The allocations up to
the branch also come as a thermometer, whose edge selects the captured head
among the head offsets.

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

The rename side has K ports, K = min(``SharePorts``, W), with
``SharePorts`` = 4 in the default build. A port carries one root register
of the group in R2: its class and number, whether the group allocates it,
its final tag, the number of shares it offers, a joined bit, a mask of the
ranks that lie at or before the branch of a snapshot taken by the group,
and a mask with the rank of the bypassed load. Two ports of a cycle can
name one register (see Move elimination). The pipeline then marks every
port of that register but the lowest as joined, and the lowest offers the
shares of all of them, with its count, ranks and masks taken over the
joined order. A joined port takes part in the match, which keeps the late
join off the match, but never updates or allocates an entry. Each entry is
therefore updated by at most one port, and the buffer needs no pairwise
grouping of its own.

Each port is compared with every entry. The buffer answers each port with
a thermometer of the ranks that would be accepted, whatever the port's
count. A port that matches an entry gets the ranks up to the entry's
headroom, which is the complement of ``referenced`` because the limit is
all ones. A port that offers a share, matches no entry and is not joined
needs a new entry. New registers are ranked in port order, and the k-th
takes the k-th entry free at the start of the cycle. The rank is not
counted after the match. Each port tests every set of lower ports for all
holding new registers, and its new register fits when, for every such
set, more entries are free than the set holds. The count of free entries
is a thermometer of registered bits. The answer of a new register holds
every rank up to the limit, or none when it does not fit, in which case
the port's full bit is raised. The order of the free entries comes from the
registered valid and zombie bits alone. Each answer is formed per entry
from registered counters, so the match only steers an AND-OR and the
count stays off it. The pipeline reads the answer at the ranks it offers
(see Move elimination). When the group completes, the entry adds the
ranks of the answer that lie within the port's count, or takes the count
on allocation. Both outcomes are formed and the late apply selects last.

The walk's decrements use the same K ports with a count each, because the
pipeline is empty during a recovery. The six commit lanes have match ports
of their own. Each lane makes the free test itself: its rank among the lanes
that name one register is compared with ``referenced`` less ``committed``
of the entry it matches, which gives the test on the next value without the
wider adder. The youngest such lane releases the register.

In builds with memory bypass the commit side also has six retire lanes,
one a slot. A committed slot that made a share offers its new register,
each lane is compared with every entry, and an entry adds the number of
lanes that match it to ``retired`` in the same C2 cycle. No grouping by
register is needed, because the count per entry is the number of its
matches. The lanes come from the C2 registers and end in ``retired``, so
they stay off the free test and the release path.

A trim takes one from ``referenced``, ``committed`` and ``retired`` and adds
one to the bias. A snapshot stores ``referenced`` plus the bias, so a
restore reads the stored value less the current bias. This gives the same
value as taking one from every snapshot at each trim, and leaves snapshot
storage written only at capture. The bias is zeroed when the entry is
allocated.

Snapshot capture stores the buffer's next state, less the shares of slots
younger than the branch. Declines come in rank order, so the shares a
snapshot keeps are the accepted ranks that the port's snapshot mask holds. A capture never meets a restore, a walk or a trim, so the stored
value is the current biased value plus those shares. Valid bits of the
snapshots are cleared when their entry is freed or becomes a zombie.

Each entry of a build with memory bypass has a bypass bit, set when a
bypass share is applied and cleared with the entry. The bypass is applied
when the port accepts the rank that its bypass mask names. An
entry without the bit trims on ``committed`` alone, like the
move-elimination build, and a trim lowers ``retired`` only when it is at
least one. The retired counter and the bypass bit with a single retire
lane cost 136 to 181 µm² (the buffer synthesized alone with and without
that lane, and in the move-elimination build), and the six retire lanes
take about 235 µm² more in ``make synth`` of the default build. We keep
them, because without
them a trim could take the last reference of a register that a bypass
shared after its overwrite (the Trim rule of the interface specification).

The buffer keeps no free-entry count and no hint output. It declines on its
own state in the cycle the group completes, and a decline costs no cycle.

Move elimination
----------------

R1 follows every operand through the moves of its group, so each operand
points at its root, and keeps the set of slots it passed through. Every
move is a candidate. A move whose root is p0 is eliminated without a share.
The other shares are grouped by root, as a slot of the group, a slot of the
group completing R2 in that cycle, or an architectural register read from
the map. A move whose root is the predicted load joins the load's root, and
when the bypass is made the load itself is the first share of that root.
R1 numbers the roots in slot order of their first share. The first K get a
port, and every share of a later root is declined in R1 and renamed as an
ordinary µop (cause ``decline_ports``). For each port R1 registers the root
pointer, the count, the capture count and the bypass flag, and for each
slot its port and its rank in the root.

A bypass is made only when its root gets a port or its value register is
p0, and a bypass of p0 and the moves that read it make no share, so the
shares of the load's root are never cut. The bypass decision is the last
result of R1, so the root numbers, the cuts, the eliminated moves and the
allocation counts and ranks are formed from the moves alone for a taken
and for a dropped bypass, and the decision selects one of each at the end.
So are the moves at which a chain stops and, for each move, the one-hot
selects of its root (a slot of the group or of the last group) and whether
the root is the load, which R2 reads first. The fit of the bypass tests
for K first shares of roots below the load by a sort of their slots, not
by their count.

R2 forms each port's register with one select, like an operand, from the
slot of the port's first share. Roots with different pointers can still
name one register: two architectural registers mapped to one shared
register, a value register from the rename log, or a store of the group
whose data register an older slot allocates and which a bypass and a move
both reach. R2 compares the early registers of all ports pairwise, and a
port that names the register of a lower live port joins the lowest such
port. Its shares rank after those of the target and of the joining ports
below it, so each slot's rank is shifted by the counts below it, and the
target offers the sum. The shares of every set of lower ports are counted
ahead from the registered ports, by a sort of their slots, so the joins
only pick the set of lower ports at the same target and shift the slot's
own rank by its count. The snapshot and bypass ranks go to the buffer as
masks over the joined order, and the buffer keeps the accepted ranks that
a mask holds. A register allocated by the group has one early name,
whichever root reaches it, and distinct slots have distinct early names,
so the compare finds every case in which two roots reach one register
with every move on their way kept. The compares and shifts use early
values and run beside the buffer's match. Joining instead of declining
keeps ``move_calls.c`` at every move eliminated, where swaps and argument
moves often reach one register under two names.

Two cases differ from the final registers, and the interface
specification states the outcome of both. Only a live port joins, so a
bypass whose producer fails the flight test in R2 adds neither its count
nor its ranks to the target, although its port fields were registered in
R1. A bypass whose producer is a store of the group, with its data read
through moves of the group, names the early register of those moves' root
and joins that root, even when the buffer declines a move and the store's
data becomes the move's new register. The bypass then ranks after the
declined move and is declined with it. Joining it on the final register
instead would need the declines before the port register and a second
match, which R2's decline path cannot take.

A slot is declined when the answer of its target port does not hold its
rank in the joined order, or when its port was not offered. Each slot that
can take a register has W + 1 candidates, the window entry at its rank plus
each count of declines below it, formed early in ``rmr_rename_r2``. The
declines pick one late, so a declined move takes a register in slot order
in the same cycle, the later allocations of its class move up by one, and
an operand whose chain passed a declined move reads the youngest such
move's register. The pops are the early count plus the declines, which the
free lists take as a thermometer. The register stall reserves
one register for each share, each bypassed load and each move that reads
it, unless it is eliminated onto integer p0, so the window always covers
the declines.

The map table keeps no hints, and R1 reads no free-entry count.

Roots per group
~~~~~~~~~~~~~~~

We chose K from the distinct registers that the completing groups offer to
the buffer, counted in the harness on the default build with pre-decline
and hints switched off in a scratch copy of the RTL (``replay_moves``,
``replay_move_calls``, ``replay_move_loop``, ``replay_move_pressure`` and
``bypass_store_reload``, seed 1). Groups without a share are left out. The
last columns give the shares whose root is numbered above K, which a
K-port buffer declines. The counts are of distinct registers, and roots
that name one register are counted once. In the RTL such roots can still
take two ports, which the table does not show.

.. list-table::
   :header-rows: 1

   * - Program
     - 1 root
     - 2
     - 3
     - 4
     - 5
     - 6
     - shares
     - past 2
     - past 3
     - past 4
   * - ``moves.S``
     - 1,755
     - 1,242
     - 826
     - 497
     - 38
     - 0
     - 12,000
     - 1,934
     - 573
     - 38
   * - ``move_calls.c``
     - 1,526
     - 2,119
     - 536
     - 614
     - 0
     - 0
     - 11,825
     - 1,965
     - 614
     - 0
   * - ``move_loop.S``
     - 2,000
     - 0
     - 0
     - 0
     - 0
     - 0
     - 2,000
     - 0
     - 0
     - 0
   * - ``move_pressure.S``
     - 392
     - 142
     - 149
     - 128
     - 111
     - 802
     - 7,920
     - 4,095
     - 2,803
     - 1,730
   * - ``store_reload.S`` (bypass)
     - 1,930
     - 200
     - 0
     - 0
     - 0
     - 0
     - 2,330
     - 0
     - 0
     - 0

With K = 3, 573 of the 12,000 shares of ``moves.S`` would be declined, which
would take its figure below the 88.69% it has now. K = 4 declines 38 there
and none in ``move_calls.c``. ``move_pressure.S`` fills the buffer on
purpose, and most of its shares past the ports would be declined as full
anyway. The figures of the built RTL are given in the known issues.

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
word, and the base table leaves 9 bits unused. The store distance table
holds four entries in each 64-bit word, with index bit 0 as the bank, bits
2 to 1 as the lane and bits 9 to 3 as the word. Its load bit is written but
not read.

We kept the two register-file macros for the distance table. An entry
needs 14 bits that are read (valid, fp, the sequence row and slot), which
is 14,336 bits for 1,024 entries. At about 0.042 µm² a bit even the
single-port fakeram would need about 600 µm² for them, against 550 µm² for
the two ``fakeregfile_128x64``. The platform's shapes under 550 µm² hold at
most 12 bits an entry (three ``fakeram_512x8``), or 8 bits (two
``fakeram_512x8``, one ``fakeram7_256x32`` or two ``fakeregfile_64x64``).
A sequence row of 8 bits or fewer wraps at 256 rows, and an age sweep of
128 or more words at one word a cycle cannot keep every entry younger than
that. The single-port shapes would also put the load's read and write on
one port, and ``fakeram_512x8`` would stretch the reset sweep to 512 cycles.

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

No lookup is made in a cycle in which the base, short or long table takes
a training write, during the reset sweep, or for a group without an
eligible load. Such a group is unpredicted and its load is not trained.
The first group after a bypass mismatch is the exception: its lookup is
always made, and the writes of those three tables due in that cycle are
dropped and counted, so that its mismatch mark reaches the provider.

Both rules concern the base, short and long tables only. The store
distance table has its own read and write ports, so its training writes
never hold off a lookup and are never dropped by the first group after a
mismatch. No store is lost to that rule, and it never moves the barrier.

The pipeline then finds the producer. A distance row of 0 names a slot of
the same group, which must be an older sd or fsd of the load's class. A
row of the group completing R2 in that cycle is read from the last-group
register next cycle. Whether that value register is integer p0 is known
in R1 from R2's registered state alone. A store's data or a destination is
p0 only through a zero idiom, a move eliminated onto p0, a bypass of p0 or
a p0 read from the map (x0 included) or from the last group, and no share
names p0, so no decline changes it. An assertion compares this test with
the registers of every group that completes. Any other row is read from
the rename log in R1, whole, and registered. R1 drops the bypass when the
slot has the wrong kind or class, or is no longer in flight as seen in R1.
R2 makes the flight test again in each cycle it holds the group, for every
bypass from an earlier group, a bypass of p0 included. The test is made a
cycle ahead, on the next commit position, rows in flight and row lengths
of the rename log, and registered, so the offers leave flops. It is made
for both bypasses that R2 can hold next, its own and R1's, and the advance
of R1 selects between them last. The failure of the test, with R2's next
valid bit, is registered as well, and so are the bypassed load and the
moves through it, decoded on the way into R2. An assertion compares each
with the test and the state of the cycle.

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
The load, the store and the dropped stores of a request lie in one commit
row, and commit gives that row in the load's sequence number of every
request, with or without a load. Commit also gives the youngest dropped
store, and the youngest dropped store that is older than the load, both
found from the memory kinds that it reads at acceptance. The predictor
takes the request's row from there. The request reaches the predictor in the cycle after C2.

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
older and has the same index, and otherwise the entry read. Such a store
lies in the load's row, so only its class and slot are kept. The actual
distance is valid when that entry is valid, has the load's class, and its
row difference (load's sequence row less the entry's, modulo 2^10) is at
most R − 1, and, for a difference of 0, its slot is below the load's.

A store that commit drops leaves its entry stale, and a load that read it
would learn a producer older than the true one. The predictor therefore
keeps a barrier, the sequence number of the youngest dropped store. An
entry read from the table that is older than the barrier gives no actual
distance. The barrier for a request is the youngest of its own dropped
stores that are older than the load, and the register when it has none.
The youngest dropped store of every request updates the register, whether
it is older or younger than the load. In a row of sd X, ld X, sd Y and
sd Z, commit trains sd Z, the load is barred by sd X, and sd Y moves the
register. A store whose write the age sweep displaces (see below) updates
the register in the same way.

The register is retired when a request's row is R or more rows past it,
because an entry older than it can then give no distance in any case. It is
also retired once two laps of the age sweep have passed without a request,
because the sweep has cleared every older entry by then. Requests are
therefore less than 384 cycles apart while a barrier is held, so its age at
any request is below R + 386 rows and the modulo-2^10 test is exact.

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

Age sweep
~~~~~~~~~

Sequence rows wrap at 2^10, so an entry left in the distance table for
1,024 rows or more would alias to a short distance. We keep every valid
entry younger than that with an age sweep, which reads a word of both banks
through their read ports and clears its old entries at the next edge.

- When the reset sweep ends, its pointer goes on as the age pointer and
  steps through the 128 words of the banks, starting at word 1. A word is
  read at each edge at which no training load needs a read port. A word
  that has waited three cycles is read anyway, and the load of that cycle
  trains nothing and is counted in ``train_dropped``. A load forwarded from
  its own store needs no read.
- An entry is old when its sequence row lies two or more granules of
  64 rows behind the latest request (row bits 9 to 6, modulo 16), or when
  a whole lap of the sweep has passed without any request.
- The clear takes the bank's write port. A training write to that bank at
  the same edge is lost and counted, and a lost store moves the barrier.
  A lost load write does not, even where it stands for the older store of
  its own request at the same index. The entry then keeps the producer
  before that store, and a later load of the address can train a distance
  to a value that the store has overwritten, which costs a mismatch flush.
  A lane that training wrote at the edge of the read is not cleared.
- A load is counted in ``train_dropped`` once, whether its read, its write
  or both were lost.

The bound follows from commit advancing at most one row a cycle. A lap
takes at most 4 × 128 = 512 cycles. A check that keeps an entry finds it
less than 128 rows behind the latest request. While checks go by granules,
that request's row is at most 259 rows behind the commit row: a lap
without requests ends at most 256 cycles after the last request, and a
request reaches the predictor three cycles after its acceptance. Every
valid entry is therefore less than 128 + 259 + 512 = 899 rows old, and the row difference
of an entry read by training is exact. A clear by age takes
entries at least 65 rows old, which can give no distance. A clear after a
lap without requests can take a younger entry when commit has advanced
fewer than R rows in that time, which loses one training.

Area budget
-----------

The area target allows the features 0.2 times the plain build, which was
2,660 µm² over the plain build's 13,298 µm² in ``make synth`` when the split
was made. We split that sum by part as below.
A part's figure is its area in the default build less that in the plain
build, and ``make synth`` prints each against its budget from
``syn/area_budget.tsv``.

The Before column is ``make synth`` of the design with pre-decline, hints
and six rename ports, and the Now column ``make synth`` of the RTL as
described here. The Estimate column was drawn from synthesized parts before
the RTL was written:

- the buffer synthesized alone under the same libraries and clock, in the
  old form (2,856 µm²) and with K root ports (2,455 µm² for K = 4; 2,167,
  2,303 and 2,702 µm² for K = 2, 3 and 6), the difference taken from the
  Before figure;
- the whole default build synthesized from a scratch copy in which R1 never
  pre-declines and no hint is read, which leaves the hint and entry-need
  logic unused (rename pipeline 770 µm², map table 31 µm², total
  19,239 µm²);
- the other parts as they are.

The port logic of R1 and R2 (root numbering, per-port counts, the port
register select and the compares of ports that meet) and the walk's grouping in
recovery were not synthesized before this estimate, so those two rows are
lower bounds.

.. list-table::
   :header-rows: 1

   * - Part
     - Holds
     - Before (µm²)
     - Estimate (µm²)
     - Now (µm²)
     - Budget (µm²)
   * - RAM macros
     - the base, short and long tables and the two banks of the store
       distance table
     - 712
     - 712
     - 712
     - 712
   * - Predictor logic
     - lookup hold and tag registers, training stage, barrier, reset and
       age sweeps, hashes and write selects
     - 147
     - 147
     - 153
     - 100
   * - Sharing buffer
     - 32 entries and their counters and bypass bits, 12 snapshots of
       ``referenced`` and valid bits, K root ports, 6 commit lanes, 6
       retire lanes, trim and zombie release
     - 2,921
     - 2,520
     - 2,849
     - 1,100
   * - Rename log
     - a wide-memory bit per slot, lookup fields and share flag per row,
       commit sequence row, the producer-row read port, the commit row's
       memory-kind read port
     - 872
     - 860
     - 895
     - 330
   * - Rename pipeline
     - bypass in R1 and R2, move chains, root ports in R1 and R2, the late
       re-rank of declined shares, the added events, PC and history in the
       skid buffer
     - 911
     - 770 or more
     - 1,073
     - 300
   * - Commit map
     - the choice of load and store at acceptance, and their slots,
       classes, PC, addresses and lookup fields, the history and the
       sequence row held through C1, C2 and the request register
     - 260
     - 258
     - 167
     - 70
   * - Map table
     - nothing beyond the plain build
     - 252
     - 31
     - 32
     - 30
   * - Recovery
     - the exception share walk and the walk's grouping by register
     - 59
     - 59 or more
     - 127
     - 18

With 194 µm² in units without a budget (mostly the free lists' late pop
select), the estimate comes to about 5,550 µm² of features against the
2,660 µm² that the target allows, a ratio near 1.42. The plan saves about
780 µm² of the 3,670 µm² excess and leaves about 2,890 µm² over, more once
the two lower bounds are filled in. It does not meet the area target, and
we name no cut that covers the rest.

The buffer alone is 1,400 µm² over its budget. Of the
2,455 µm² of the buffer synthesized alone, the snapshots (storage, capture
and restore) take about 895 µm², and the six commit lanes, with the
committed counters and the trim that only commits drive, about 895 µm²
(the buffer synthesized with the restore or the commit inputs held low).
Four root ports take 288 µm² more than two, and the walk's use of them
111 µm².

As built, the features add 6,261 µm² (with 255 µm² in units without a
budget), and the default build is 19,617 µm², 1.469 times the plain build's
13,356 µm² (``make synth``). The six retire lanes of the buffer, which a
trim of every committed sharer needs, take about 235 µm² of that. Against
the Before figures the RTL saves 128 µm² on the parts with a budget, where
the estimate promised about 780. The ports that join on one register, the
snapshot and bypass rank masks, the port register selects and the walk's
grouping cost more than the estimate allowed, the predictor's age sweep and
the log's memory-kind read port add to their parts. With the timing
restructures of R1, R2 and the free lists of release 1.3 the default build
grew by 102 µm² over release 1.2, 59 µm² of it in the pipeline, and the
plain build shrank by 4 µm². The miss is listed in the known issues
against the requirement's figure.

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
     - The cycle after the acceptance of a mispredict or a mismatch flush,
       in any state. Snapshots whose branches are squashed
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
     - Entered from any state in the cycle after an exception is accepted,
       which ends a walk in progress. Waits until C1 and C2 are empty,
       copies the architectural map and
       the committed heads, frees every snapshot and cuts the log at the
       commit position. With sharing, a share walk follows: one row a cycle
       from the tail and row lengths as they stood at the copy, down to the
       commit row, over the rows whose group made a share (the others are
       skipped in no time), subtracting the shares of the slots not yet
       committed. It starts from the current tail, so rows a branch walk
       has already undone are not subtracted again.

The walk and the exception share walk give shares back through the buffer's
K ports. A row never holds shares of more than K registers, because its
group offered at most K roots, and roots that named one register were
joined on one port. The recovery unit groups the shares of the walked row
by register with pairwise compares of the slots' registers and share flags,
numbers the registers in slot order of their first share, and sends each
with the count of its squashed shares on its own port. An assertion checks
the bound of K registers per row. The grouping is done a cycle ahead, on
the row that the rename log reads into its walk register. The port of every
slot and the register of every port are registered beside the row, so the
port registers leave the unit from flops, and the walk cycle only counts
the slots still to be undone, whose range is found a cycle ahead as well.

The read-ahead cycle then holds the next row, the log read and the
grouping, and the next row is made early for it:

- Every snapshot is tested against a point in the cycle the point is
  accepted, and the restore cycle picks the nearest snapshot from these
  registered tests. A snapshot captured in that same cycle is tested from
  its capture inputs, and the free of squashed snapshots uses the same
  tests.
- The port registers of the row read ahead are loaded in every cycle, but
  a port is valid only in a walk or share-walk cycle, by the state of that
  cycle. A recovery accepted in the cycle before therefore drops them, and
  the row is read and grouped again for the walk that follows.
- Each row of the exception share walk is found a cycle ahead. The first
  one is found in every cycle before the copy, from the tail that the log
  will hold after that cycle's cut. Only a group that takes a row in the
  acceptance cycle can still move that tail, and its row, if the group
  made a share, is then the youngest one in flight.

Snapshots resolved during a recovery are freed at the end of its last
cycle, not in the first idle cycle after it. By then the branch may have
committed and its row left flight, and a recovery accepted in that idle
cycle would measure ages from the new commit row and could take the stale
snapshot for a restore.

An accepted mispredict or mismatch enters Restore next, in any state, and
an accepted exception enters Exception, where it waits for the copy.
Because the tail has already moved back over the rows undone, a retarget
walks on from there, and a snapshot chosen then is never younger than the
rows already undone.
