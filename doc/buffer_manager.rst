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
   * - ``bj_bm_wheel``
     - Wheel position and the owner lane of every bank
   * - ``bj_bm_bank``
     - One bank: grant, cell RAM, read counts, free list, credits
   * - ``bj_bm_wheel_grant``
     - Owner and spare grant of one bank
   * - ``bj_bm_read_count``
     - Read-modify-write of the per-cell read counts
   * - ``bj_bm_free_list``
     - Free cells of one bank
   * - ``bj_bm_allocator``
     - Fills the pre-allocation FIFOs of the 18 contexts
   * - ``bj_bm_admission``
     - Cell counters, pools, ``adm_ok`` and ``alloc_dry``
   * - ``bj_bm_discard``
     - Frees the cells of discarded frames on four wheel lanes

Bank ops
--------

Each bank grants one op per cycle. An op is a cell write from one of the 18
writers, a cell read from one of the 18 readers, or a discard op (a free, with
or without a read of the row). Every request names one cell, so the eight banks
decide independently, and ``wr_ready_o`` and ``rd_ready_o`` are the
combinational grants. A read op also serves every other reader that asks for
the same cell in the same cycle, so the nine readers of a broadcast cell that
arrive together take one op instead of nine. We compare the 18 read
addresses pairwise once in ``bj_buffer_manager`` and each bank ORs the
winner's row of that matrix into its grants.

The pipeline of an op granted in cycle t is:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - t
     - Wheel grant
   * - t+1
     - Cell RAM read or write, read count RAM read
   * - t+2
     - Read count update and write-back, free push, row leaves the RAM
   * - t+3
     - ``rd_rsp_valid_o`` and ``rd_rsp_row_o`` of the reader, credit to the
       counters, chain row to the discard engine

Because every read has the same latency, the responses of one stream come back
in request order.

A write with ``wr_req.unused`` set is an unused cell that a receive context
gives back (a cell it popped but did not fill). The bank treats it as a write
op in the grant, but it skips the cell RAM and the read count, and pushes the
cell onto its free list at t+2 like a discard. It is not charged at the grant
and not credited at the free, so the counters never see it.

The row data moves through two crossbars of 630-bit rows: every bank selects
the row of its write winner from the 18 writers, and every reader takes its
response row from one of the eight banks. The write grant of a bank is
one-hot, so the bank ORs the rows ANDed with their grants. A priority chain
of multiplexers gives the same row, but synthesis can't see that the grant is
one-hot and keeps all 18 stages. The eight-way read select stays a chain,
because for eight inputs the AND-OR form mapped to a few more cells. The two
crossbars are still most of the unit's cells (see the area section of
``doc/timing.rst``).

Bank wheel
----------

The banks are shared by 22 lanes on a fixed wheel. Each port has a write lane
for its two receive contexts and a read lane for its two transmit streams,
and the discard engine has four lanes of its own:

.. list-table::
   :header-rows: 1

   * - Lanes
     - Owner
   * - 0 to 8 (``LANE_WRITE0 + p``)
     - Write streams 2p and 2p+1 of port p
   * - 9 to 17 (``LANE_READ0 + p``)
     - Read streams 2p and 2p+1 of port p
   * - 18 to 21 (``LANE_DISC0 + d``)
     - Discard engine lane d

``bj_bm_wheel`` keeps the position t, which runs from 0 to ``WHEEL_LEN`` - 1
(21) and starts at 0 after reset. In a cycle at position t, bank b belongs to
lane (t - ``WHEEL_OFFSET[b]``) mod 22. The offsets are 0, 3, 6, 8, 11, 14, 17
and 19 for banks 0 to 7, so every bank has exactly one owner in every cycle,
no lane owns two banks at once, and every lane comes to every bank once per
turn of 22 cycles, in bank order, two or three cycles after the bank before.
The owner lanes are registered, so a bank sees a flop and not the offset
arithmetic.

For example, the read lane of port 0 is lane 9. It owns bank 0 at position 9,
bank 1 at 12, bank 2 at 15, bank 3 at 17, bank 4 at 20, bank 5 at 1 of the
next turn (23), bank 6 at 26 and bank 7 at 28, and it is back at bank 0 at 31.
At position 0 the banks belong to lanes 0, 19, 16, 14, 11, 8, 5 and 3, which
are the write lane of port 0, discard lane 1, the read lanes of ports 7, 5
and 2, and the write lanes of ports 8, 5 and 3.

Owner and spare visits
----------------------

At its lane's visit the owner gets the bank whenever it has an access there:

* A write lane takes the express stream's write if it names a cell of this
  bank, else the preemptable stream's.
* A read lane takes the express stream's read first, else the preemptable
  one, and every other reader asking for the same cell rides along.
* A discard lane takes its op if the op's cell is in this bank.

When the owner has nothing for this bank, the visit is a spare visit and goes
to one other access waiting at the bank, round-robin over the 18 writes, the
18 reads and the four discard ops (40 requesters). Spare visits are part of
the design: they let a reader or writer whose own visit is far away use a bank
that would otherwise sit idle, and at light load most accesses are served that
way. Only the spare round-robin keeps state, and its pointer moves only on a
spare grant, so a request that is changed before its grant leaves nothing
behind.

That gives these bounds, counted in cycles that a request waits without a
grant:

.. list-table::
   :header-rows: 1

   * - Requester
     - Longest wait
   * - Express write or read, discard op
     - 21 cycles (``WHEEL_LEN`` - 1), its lane's next visit
   * - Preemptable write or read
     - 21 cycles while its express side has no access at that bank at the
       visit; a visit taken by the express side adds a turn

The preemptable side has no hard bound, but its express side moves to the next
bank after every grant, because the cells of a frame lie in consecutive banks.
In the random phases of the unit testbench, where a context's cells land in
any bank, a preemptable read waited up to 56 cycles and a write up to 46. In
the run that keeps every cell in bank 0 the express side has an access at
bank 0 at almost every visit, and the preemptable side waits more than a
thousand cycles, which bank-order placement rules out in the switch.

Bursts
------

The cells of a frame are placed in bank order, so cell k+1 is in the bank after
cell k. A reader or writer that has its next request in its request register
in the cycle after a grant therefore meets its next bank at its lane's next
visit, two or three cycles later, and moves one cell per visit, which is eight
cells per 22 cycles or 0.36 cells per cycle. A 25 Gb/s port needs 0.15.
Only the first access of a burst waits for its visit, up to 21 cycles.

For reads the row of cell k names cell k+2 (``next2``) and comes back
3 cycles after the grant, while the visit to the bank of cell k+2 comes 4 to
6 cycles after it. A reader that loads ``next2`` into its request register as
the row arrives keeps the burst going. A transmit side must cover the first
wait and the row latency, 24 cycles or 3.7 cells at 25 Gb/s, with rows it
already holds when the frame starts, and it must read ahead while its FIFO
has room, because a visit it lets pass comes back only a turn later.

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
readers and writes it back. A broadcast cell is read by consecutive read lanes in consecutive cycles at one bank, so
the op in stage 1 reads the RAM in the same cycle as the op ahead of it writes.
The RAM then returns the old count, and we forward the value written in the
previous cycle when the rows match. For example, nine reads of one cell in nine
consecutive cycles give counts 1 to 9 and a single free on the ninth, where
without forwarding the count would stop at 5 and the cell would leak. When the
nine reads arrive in one cycle they are one op and the count goes from 0 to 9
at once. The
count, the free and the credit all happen in the op of the cell's own bank, so the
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
and ``port_used[p]``. A write of a used cell charges one cell to the writing stream, its port
and ``wr_req.aclass``. A free by read count or by discard credits the stream
and admission class named in the read or discard request, which is the class
charged at the write because the class travels with the frame. Cells that a
context has popped but not yet written are tracked as ``held[s]`` and are not
charged. An unused cell write takes its cell out of ``held[s]`` without a
charge (``release_valid_i`` of ``bj_bm_admission``), and its free two cycles
later brings no credit.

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
has four lanes (``NUM_DISC_LANES``), which are wheel lanes 18 to 21, and a
request goes to the lowest idle lane. A lane offers one discard op at a time,
for its next cell, and the op waits for the lane's visit to that bank or a
spare visit. Cells 0 to 2 are known from the request. Cell 0 is freed without
a read. Cell k from 1 on is freed and also read when the frame has a cell
k+2, because its row's ``next2`` is that cell. The read and the free are one
op, so the lane needs no visit of its own for the read. The lane stops after
``cells`` cells. A discarded cell's read count is not touched, and each freed
cell is credited to the request's stream and class exactly once, at its free.

Because cells of a frame lie in consecutive banks, the row of cell k comes
back 3 cycles after its grant and the lane's visit to the bank of cell k+2
comes 4 to 6 cycles after it, so a lane frees a long frame at every visit,
0.36 cells per cycle. The four lanes together reach 1.45 cells per cycle,
which is the ingress rate of 64- and 65-octet frames on all ports, but only
for frames long enough to keep a lane busy. A short frame first waits for its
lane's visit to the bank of its cell 0, 11 cycles on average, so 2-cell frames
go at about 0.57 cells per cycle in all, plus what spare visits add.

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

The unit asserts handshake stability on its write and discard interfaces
(a read request may change or be withdrawn while it waits, because a bank
grants from the requests of the cycle alone, and a transmit side lets a
staging read go for a visit that its port's other side needs), a wheel
position in range
that steps by one, owner lanes that follow the offsets and never meet at two
banks, bank order two or three cycles apart, one op per bank and cycle, grants
only to requesters at the bank and to the owner first, no idle bank while an
access waits, no RAM access for an unused cell, read counts that never pass
the fanout, counters that never go negative, and, with ``BJ_ASSERT_ON``, a
debug bitmap of free cells that catches a double free and a write, read or
allocation of a cell in the wrong state.

Verification
------------

The ``bank_wheel`` job of ``make formal`` proves the wheel and the grants at
the formal size (8 lanes, 2 ports): every bank serves the lane of the formula,
every lane visits every bank exactly once per turn in bank order, and every
bank grants at most one access, only to requesters at the bank, the owner's
access first and never none while one waits. ``cell_free`` proves the free
timing of the eight banks on the wheel, including unused cell writes, and
``cell_discard`` proves the four discard lanes.

``dv/unit/bm/tb_buffer_manager.sv`` keeps its own wheel position from reset
and checks every bank in every cycle: at the owner's visit the owner's access
(express first) must be granted, and a spare visit must go to some waiting
access. Express accesses and discard ops are also checked against the 21-cycle
bound. Besides its random, broadcast, admission, pool-dry and reset phases it
runs the worst alignment in three ways. In the first every cell of every
stream is in bank 0, and writers, readers and discard lanes ask as fast as
they can. In the second every context takes its cells in bank order from bank
0, every port receives the same sequence of frame sizes at line rate, and the
readers model a transmit side with four staged cells, two frame reads in
flight, eight rows of read-ahead and beats taken at line rate. Each side has a
MAC receive FIFO model checked against 512 octets at 25 Gb/s and 256 below.
This runs at three speed mixes (ports 0 to 3 at 25 Gb/s and 4 to 7 at
10 Gb/s, all at 10 Gb/s, and 25 Gb/s with 1 Gb/s) and once with broadcast
only. The third run, aligned starts, sends 9,216-octet and 1,518-octet frames
from every port to another port at 25 Gb/s from several skews. A transmit
cell that comes back after the model's line-rate need is counted late, and
the bench fails on any.

``tb_bm_storm`` is a bench of its own with the same storm phases. Its
transmit sides stage five cells at 25 Gb/s, two at 10 Gb/s and one below, and
read in bank order at their lane's visits. Its receive contexts keep a ring
of complete cells (two in the first two storm sets, four in the rest). It
checks late cells, the MAC receive FIFOs, cell ownership, row data, frees and
charges back to zero, and the counters at idle.

``tb_bm_wheel`` checks the wheel from the port list alone. It keeps its own
wheel position and checks in every cycle that a bank gives one access, that
the owner lane's access (express first) wins its visit, that a spare visit is
used while others wait there and that no requester loses more than one spare
visit to each other one, that rows come back 3 cycles after their grant with
the data written, and that every cell is offered, written, read and freed in
order. A last phase takes all 16,384 cells through the allocator once and
returns them as unused writes.

The readers stage four cells, because the first frame read of a frame can
wait 21 cycles for its visit and its row comes 3 cycles after that, 25 cycles
against the 26.2 cycles that four cells last at 25 Gb/s. With the two staged
cells of the reader before the wheel, 7 cells came back late at seed 1, all
of them cell 2 or 3 of a frame and at most 2.9 cycles late.

The admission phases compare ``adm_ok_o`` with a model at idle, including
the shared pool and headroom boundaries, and an overload phase sets the
headroom to 24 cells per context, lets the contexts write frames of up to
24 cells faster than the readers take them, and fails if a frame is
truncated or none is refused.

.. list-table:: ``tb_buffer_manager``, seed 1
   :header-rows: 1

   * - Run
     - Read wait (express/preemptable)
     - Write wait
     - Discard wait
     - Receive FIFO peak
     - Worst transmit slack
   * - One bank
     - 21/1036
     - 1199
     - 21
     - not modeled
     - not modeled
   * - Storms, all mixes
     - 13/14
     - 15
     - 12
     - 78 octets
     - 15.2 cycles
   * - Aligned starts, all skews
     - 14/14
     - 17
     - 10
     - 107 octets
     - 8.2 cycles

The long preemptable waits of the one-bank run are the express side taking
every visit of its lane, because all cells are in bank 0 there. The headroom
overload phase refused 259,875 frames at their first beat and truncated
none, with at least 316 cells free. The run wrote 890 unused cells and
counted 795,951 spare visits.
