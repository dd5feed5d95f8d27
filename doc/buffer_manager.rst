Buffer manager
==============

The buffer manager (``bj_buffer_manager``) owns the 16,384 cells of the shared
buffer. A cell is 64 octets and lives in one row of one of eight single-port
banks, and its address is ``{row, bank}`` with the bank in the low three bits.
Every cell is in exactly one of three states: free, held by a receive context,
or part of a frame. The unit schedules the banks, hands out free cells, counts
reads of multicast cells, frees the cells of discarded frames and keeps the
admission counters.

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Job
   * - ``bj_bm_bank``
     - One bank: slot arbiter, cell RAM, read counts, free list, credits
   * - ``bj_bm_arbiter``
     - Slot arbitration of one bank
   * - ``bj_bm_read_count``
     - Read-modify-write of the per-cell read counts
   * - ``bj_bm_free_list``
     - Free cells of one bank
   * - ``bj_bm_allocator``
     - Fills the pre-allocation FIFOs of the 18 contexts
   * - ``bj_bm_admission``
     - Cell counters, pools, ``adm_ok`` and ``alloc_dry``
   * - ``bj_bm_discard``
     - Frees the cells of discarded frames

Bank slots
----------

Each bank grants one op per cycle. An op is a cell write from one of the 18
writers, a cell read from one of the 18 readers, or a discard op (a free, with
or without a read of the row). Every request names one cell, so the eight banks
arbitrate independently, and ``wr_ready_o`` and ``rd_ready_o`` are the
combinational grants. A read op also serves every other reader that asks for
the same cell in the same cycle, so the nine readers of a broadcast cell that
arrive together take one slot instead of nine. We compare the 18 read
addresses pairwise once in ``bj_buffer_manager`` and each bank ORs the
winner's row of that matrix into its grants.

The pipeline of an op granted in cycle t is:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - t
     - Arbitration and grant
   * - t+1
     - Cell RAM read or write, read count RAM read
   * - t+2
     - Read count update and write-back, free push, row leaves the RAM
   * - t+3
     - ``rd_rsp_valid_o`` and ``rd_rsp_row_o`` of the reader, credit to the
       counters, chain row to the discard engine

Because every read has the same latency, the responses of one stream come back
in request order.

The row data moves through two crossbars of 630-bit rows: every bank selects
the row of its write winner from the 18 writers, and every reader takes its
response row from one of the eight banks. The write grant of a bank is
one-hot, so the bank ORs the rows ANDed with their grants. A priority chain
of multiplexers gives the same row, but synthesis can't see that the grant is
one-hot and keeps all 18 stages. The eight-way read select stays a chain,
because for eight inputs the AND-OR form mapped to a few more cells. The two
crossbars are still most of the unit's cells (see the area section of
``doc/timing.rst``).

Arbitration and wait bound
--------------------------

The requesters of a bank form three round-robin groups: the nine express
readers (even streams), the nine preemptable readers, and the 18 writers with
the three discard lanes (21 in all). Cycles alternate between write slots and
read slots, and odd banks start on the other phase than even banks, so in
every cycle half the banks take writes first. The order in a slot is:

.. list-table::
   :header-rows: 1

   * - Slot
     - Order
   * - Write slot
     - writes and discards, then reads (an urgent read may go first, see
       below)
   * - Read slot
     - reads, then writes and discards

A transmit side marks its read urgent (``rd_urgent_i``) while it is close to
running dry (the rule is in the next section). Urgent reads go ahead of
every other read, whichever group they belong to, and they share one
round-robin over the nine ports. The two sides of a port use the same place
in it, because only the side on the wire may be urgent, so at most nine
reads are urgent at a bank. Among the reads that are not urgent express
goes first, except that when a read grant goes to an express reader while a
preemptable read waits, the next such grant is owed to the preemptable group.
Under load the two read groups therefore alternate. Urgent grants don't move
the pointers of the two read groups or the owed grant, so a read that is
passed over keeps its place. Every slot is used when anything is waiting.

Urgent reads may also take write slots while writes wait. They do that in
bursts of up to four stolen slots (``STEAL_MAX``), and a bank starts a new
burst only after 50 cycles without a steal (``STEAL_WINDOW``), so no 49
cycles of a bank ever hold more than four stolen slots. A burst of four is
enough to serve nine urgent reads that arrive together in at most 10 cycles.

That gives these bounds, counted in cycles that a request is held without a
grant, for every requester of every group aiming at one bank:

.. list-table::
   :header-rows: 1

   * - Requester
     - Longest wait
     - Why
   * - Write, discard op
     - 49 cycles
     - 20 others and at most 4 stolen slots, one write slot every 2 cycles,
       plus the phase
   * - Urgent read, no steal at the bank in the 50 cycles before it
     - 9 cycles
     - 8 other ports, four of them in stolen write slots, plus one write slot
   * - Urgent read
     - 17 cycles
     - 8 other ports, one read slot every 2 cycles, plus the phase
   * - Express or preemptable read, no urgent read
     - 35 cycles
     - 8 of its own group and 9 of the other, one read slot every 2 cycles,
       plus the phase
   * - Express read, no preemptable or urgent read
     - 17 cycles
     - 8 others, read slots only
   * - Express read, only express reads and none urgent
     - 8 cycles
     - 8 others

The ``bank_arbiter`` job of ``make formal`` proves every bound of the table
at full size.

The write bound counts the write slots a waiting write can see. It needs the
20 others and itself, and at most four of the slots are stolen, so the wait
is 2 x (20 + 4) + 1 = 49 cycles. That holds ``tready`` low for 50 cycles,
which is 488 octets at 25 Gb/s. With the 16-octet beat in flight that still
fits the 512-octet MAC receive FIFO, while a fifth stolen slot (51 cycles,
508 octets) would not.

A read that is not urgent keeps the 35-cycle bound while no urgent read
arrives. Urgent reads can pass it, so its hard bound grows by up to 2 cycles
for every urgent read granted at the bank while it waits. Because a side is
urgent only until it has two rows in hand, that is a few reads per frame
start and side, and in the storms of the unit testbench no read waits more
than 15 cycles.

The old scheme gave express 3 slots in 4 and let 30 low requesters share the
fourth, which bounded them at 119 cycles. A fixed rotation with a slot per
requester would give 38 cycles to everybody, and read priority alone would
leave writes unbounded while readers refill. We chose the alternation because
it bounds the writes hard at a figure a MAC FIFO can cover and still lets
reads use every slot the writes leave idle, which at line rate is most of
them.

The bounds above hold for a burst that aims every requester at one bank. They
do not repeat from cell to cell, because the allocator hands out the cells of
a context in bank order, so the cells of a frame sit in consecutive banks and a
convoy that met in bank b reaches bank b + 1 one by one. At line rate the load
is about 1.3 writes and 1.3 reads per cycle over eight banks.

Transmit read bounds
--------------------

A 64-octet cell lasts 6.55 cycles at 25 Gb/s. A reader keeps two reads in
flight, because a row gives the address two cells ahead, so the turnaround of
a read must stay under the 13.1 cycles of two cells. The turnaround counts the
cycle in which the read is loaded into the reader's request register, its
wait at the bank and the 3 cycles from the grant to the row:

.. list-table::
   :header-rows: 1

   * - Case
     - Turnaround
     - Two cells at 25 Gb/s
   * - Urgent, full steal budget
     - 1 + 9 + 3 = 13 cycles
     - 13.1 cycles
   * - Urgent, budget spent
     - 1 + 17 + 3 = 21 cycles
     - 13.1 cycles
   * - Before this change (18 urgent, read slots only)
     - 2 + 35 + 3 = 40 cycles
     - 13.1 cycles

``bj_tx_reader`` keeps to the first row of the table with these rules:

* The read of cell 2 is loaded in the cycle the frame starts, from the
  staged ``next1``. If a staging read still waits in the request register it
  moves to a parked register and goes out again after the frame reads, so a
  start never waits for two grants in a row. The bank sees the request
  change without a grant, which is harmless because the arbiter keeps no
  state for a request it has not granted.
* Every later frame read is loaded in the cycle the row that names it
  returns (its ``next2`` goes straight into the request register).
* ``rd_urgent`` is high while the frame has reads left and fewer than three
  of the reader's rows are in its FIFO, held, or granted and on their way
  back. It is registered from the next cycle's state, so it is high together
  with the read it covers.
* ``bj_tx_adapter`` passes the flag on only while its side has a frame in
  flight. The preemptable side keeps its flag while an express frame starts,
  because the MAC goes on taking its beats until it preempts the frame, so
  both sides of a port can be urgent for a while.

At a frame start cells 0 and 1 come from staging and last 13.1 cycles at
25 Gb/s. Cell 2 is loaded in the start cycle, waits at most 9 cycles and is
back 3 cycles after its grant, 13 cycles after the start. Cell 3 follows the
same way from the cycle cell 2 is granted. A frame whose sides all started
together meets again only in the bank of cell 2, because the next cells lie
in the next banks and the convoy leaves each bank one side per cycle. Eight
rows of read-ahead (52 cycles at 25 Gb/s) cover the rest of the frame.

Each side has two request registers towards the banks, the second one on
the other side's read stream while that stream has nothing urgent of its
own (``doc/tx_port.rst``, "Reader"). The two frame reads of a side therefore
wait at their banks at the same time, and a side whose every read waits the
full 9 cycles still gets two cells per turnaround. ``tb_tx_port_net`` checks
this in every run with a case that grants every urgent read after exactly
9 cycles, and no side runs dry. The ``bank_arbiter_urgent`` proof still
assumes that the two sides of a port are never urgent together, which the
reader no longer keeps to, so the case of a port whose two urgent reads meet
at one bank is covered by simulation only.

The full-budget bound needs the bank to have stolen no write slot in the 50
cycles before the urgent reads arrive. A side reads a bank once every eight
cells, which is 52 cycles at 25 Gb/s, so the sides of one convoy come back to
a bank after its budget has recovered. The argument fails when the cells of
a frame do not lie in consecutive banks, which happens when banks run out of
free cells and the allocator skips them. Waits then fall back to the
17-cycle bound, and a side can run dry. We kept two-ahead pointers and two
staged cells because the convoy case is the one that failed and the rule
above fixes it at a cost of 2 cycles of write bound. A hard bound for
every placement of cells would need four addresses ahead in every row and
four staged cells, which doubles the staging RAM.

The cut-through reader shares the express read stream of its port
(``bj_tx_ct_rdmux``) and flags nothing itself. While the side reader of that
stream is urgent, its flag also covers a cut-through read that holds the
stream.

Other receive waits
-------------------

A context that needs a pre-allocated cell waits for its stream's fill. Each
bank serves one stream pointing at it per cycle, round-robin over 18, and a
served stream moves on to the next bank, so a fill comes within 17 cycles at a
bank with free cells. An empty bank is skipped at one bank per cycle, which
can add 7, and the fill reaches the FIFO output one cycle later, so the wait
is at most 27 cycles. This assumes the stream is entitled, otherwise
``alloc_dry_o`` is high and the context cuts the frame instead of waiting.

It also assumes that a bank with free cells exists, which the fill pool
guarantees only while every reserve fits in the buffer:

  9 x (``ADM_RESERVE_EXP`` + ``ADM_RESERVE_PRE``) + 64 <= 16,384

With larger reserves a context under its reserve is never dry, but its
reserve can't be backed by free cells, so it waits until cells come back.
``tb_bm_cell_wait`` failed for that reason: its last phase sets the express
reserve to all 16,384 cells and lets the contexts take every cell, after which
a context waited with ``alloc_dry_o`` low and every bank empty. The test now
checks the bound only while the reserves fit.

The entitlement of a stream under its reserve is taken from its own hand in
the current cycle (``used + held`` plus a pop not yet in ``held``, the cells
in its FIFO and the fill of this cycle), not from the pool pipeline. With the
pipeline a stream one cell short of its reserve stayed entitled for the four
cycles of pipeline lag and could fill up to four cells past it without the
pool check, and 18 streams doing that at once would have taken more than the
64-cell margin from the unused reserves of others.

A receive context also waits for a place in its header FIFO. The forwarding
arbiter (``bj_fwd_arbiter``) grants one header per cycle, express first, but
after two express grants made while a preemptable header waits the next
grant goes to the preemptable group. ``hdr_ready`` rises within 13 cycles
for an express context and within 27 for a preemptable one, as the
``fwd_arbiter`` job of ``make formal`` proves. Frames of 64 octets or more
start at least 8.6 cycles apart at 25 Gb/s, so at most three headers arrive
while one waits, and the four places of the header FIFO are enough.

Read counts
-----------

Every bank has a read count RAM (``READ_COUNT_W`` bits per cell, two-port).
A cell write clears the count, and every read op adds the number of readers it
served. When the new count
equals ``rd_req.fanout``, the cell is pushed back onto its bank's free list and
one cell is credited to ``(rd_req.stream, rd_req.aclass)``. The update is a
two-stage read-modify-write: stage 1 reads the count and stage 2 adds the
readers and writes it back. A broadcast frame is read in consecutive slots of one bank, so
the op in stage 1 reads the RAM in the same cycle as the op ahead of it writes.
The RAM then returns the old count, and we forward the value written in the
previous cycle when the rows match. For example, nine reads of one cell in nine
consecutive slots give counts 1 to 9 and a single free on the ninth, where
without forwarding the count would stop at 5 and the cell would leak. When the
nine reads arrive in one cycle they are one op and the count goes from 0 to 9
at once. The
count, the free and the credit all happen in the cell's own bank slot, so the
banks never compete for the free lists or the counters.

Free lists and allocation
-------------------------

Each bank keeps its free rows in two parts: a bump pointer over rows never
handed out since reset, and a FIFO of freed rows in a two-port RAM. A
four-entry skid buffer in front hides the RAM read latency, so a bank can give
one cell per cycle.

The allocator keeps one pre-allocation FIFO of ``PREALLOC_DEPTH`` cells per
stream, popped by ``alloc_valid_o``, ``alloc_cell_o`` and ``alloc_ready_i``.
Each stream points at one bank and asks it for a cell while its FIFO has room
and the admission unit entitles it. The pointer moves to the next bank after a
fill and skips empty banks, so a context's cells rotate over the banks. Each
bank serves one of the streams pointing at it per cycle, round-robin, so up to
eight fills happen per cycle.

Admission
---------

The counters are ``used[s]`` (cells charged to context s), ``class_used[p][c]``
and ``port_used[p]``. A write charges one cell to the writing stream, its port
and ``wr_req.aclass``. A free by read count or by discard credits the stream
and admission class named in the read or discard request, which is the class
charged at the write because the class travels with the frame. Cells that a
context has popped but not yet written are tracked as ``held[s]`` and are not
charged.

``adm_ok_o[s][c]`` is high when ``used[s] < reserve(s)``, or when
``port_used[p] < adm_threshold`` of the port, ``class_used[p][c] <
class_threshold[c]`` and the shared pool is above zero. The reserve is
``reserve_exp`` for even streams and ``reserve_pre`` for odd ones. The shared
pool is the free cells less the sum over all contexts of
``max(0, reserve(s) - used[s])``. Free cells here are the cells in the bank
free lists and in the pre-allocation FIFOs, which is also ``free_cells_o``.
``adm_ok_o`` is registered and follows the counters by about seven cycles.

The allocator uses a second pool, the fill pool, so that a context under its
reserve can always get a cell. For it a context's cells in hand are
``used + held`` plus the cells waiting in its pre-allocation FIFO, and the fill
pool is the cells in the bank free lists less the sum of
``max(0, reserve(s) - hand(s))``. A stream is entitled to a fill when its hand
is under its reserve, or when the fill pool is above 64 cells. The margin covers
the fills that are in flight while the registered pool catches up (six cycles at
up to eight fills per cycle). With the margin the bank free lists always hold
at least the unused reserves, so a suspended preemptable frame can't take the
cells an express context needs. ``alloc_dry_o[s]`` is high when the stream's
hand has reached its reserve and the fill pool is at or below the margin.

Discard engine
--------------

A discard request carries the first three cells and the cell count. The engine
has three lanes, and a request goes to the lowest idle lane. A lane issues one
discard op per cycle to the bank of its next cell. Cell 0 is freed without a
read. Cell k from 1 on is freed and also read when the frame has a cell k+2,
because its row's ``next2`` is that cell. The lane thus keeps two reads in
flight and frees a long frame at one cell every two cycles. A frame of up to
three cells needs no read at all and is freed at one cell per cycle, so the
three lanes together take one short frame per cycle, above the worst case of
about 0.65 frames and 1.3 cells per cycle. The lane stops after ``cells`` cells.
A discarded cell's read count is not touched, and each freed cell is credited to
the request's stream and class.

Initialization and reset
------------------------

Reset clears all control state. The free lists start full because of the bump
pointers, and the read counts need no initialization because every write
clears the count of its cell. ``init_done_o`` is therefore high from the second
cycle after reset. RAM contents are not reset.

Status
------

.. list-table::
   :header-rows: 1

   * - Output
     - Content
   * - ``free_cells_o``
     - Cells in the free lists and the pre-allocation FIFOs
   * - ``ctx_used_o[s]``
     - ``used[s]``
   * - ``class_used_o[p][c]``
     - ``class_used[p][c]``

All three are registered. At idle with no frame in the buffer,
``free_cells_o`` equals 16,384 less the cells the contexts hold.

Assertions
----------

The unit asserts handshake stability on every interface (a read request may
change while it waits, but it is never withdrawn), one op per bank and cycle,
write slots kept for writes except the budgeted urgent steals, urgent reads
first, the owed read served, read counts that never pass the fanout, counters
that never go negative,
and, with ``BJ_ASSERT_ON``, a debug bitmap of free cells that catches a double
free and a write, read or allocation of a cell in the wrong state.

Verification
------------

``dv/unit/bm/tb_buffer_manager.sv`` checks every handshake against the bounds
above (49 cycles for writes and discard ops, 35 for reads). Besides its
random, broadcast, admission, pool-dry and reset phases it runs the worst
alignment in three ways. In the first every cell of every stream is in bank
0, and writers, readers and discard lanes ask as fast as they can. No read
is flagged urgent there, so no write slot is stolen. In the second every
context takes its cells in bank order from bank 0, every port receives the
same sequence of frame sizes at line rate, and the readers model a transmit
side with staging reads, two frame reads in flight, eight rows of read-ahead
and beats taken at line rate. Each side has a MAC receive FIFO model checked
against 512 octets at 25 Gb/s and 256 below. This runs at three speed mixes
(ports 0 to 3 at 25 Gb/s and 4 to 7 at 10 Gb/s, all at 10 Gb/s, and
25 Gb/s with 1 Gb/s) and once with broadcast only. The third run, aligned
starts, sends 9,216-octet and 1,518-octet frames from every port to another
port at 25 Gb/s, so all sides start together with cell 2 of every frame in
bank 2, and repeats that with the ports skewed by 0, 1, 2, 3, 5, 8 and 13
cycles. A transmit cell that comes back after the model's line-rate need is
counted late, and ``tb_bm_storm`` fails on any.

In all three the readers model the rules of the transmit read bounds
section: cell 2 issued in the start cycle with a waiting staging read
parked, each later read issued as the row naming it returns, the urgent
flag, and one side per port on the wire.

The admission phases compare ``adm_ok_o`` with a model at idle, including
the shared pool and headroom boundaries, and an overload phase sets the
headroom to 24 cells per context, lets the contexts write frames of up to
24 cells faster than the readers take them, and fails if a frame is
truncated or none is refused.

.. list-table:: ``tb_buffer_manager``, seed 1
   :header-rows: 1

   * - Run
     - Read wait
     - Write wait
     - Receive FIFO peak
     - Worst transmit slack
   * - One bank
     - 35
     - 41
     - not modeled
     - not modeled
   * - Storms, all mixes
     - 9
     - 14
     - 68 octets
     - 7.1 cycles
   * - Aligned starts, all skews
     - 11
     - 12
     - 76 octets
     - 8.1 cycles

The headroom overload phase refused 257,527 frames at their first beat and
truncated none, with at least 326 cells free. ``tb_bm_storm`` (four storm
sets and the aligned starts) was not run on this version.
