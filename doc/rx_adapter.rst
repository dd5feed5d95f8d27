Receive adapter
===============

Each port has one ``bj_rx_adapter`` with two receive contexts
(``bj_rx_context``), side 0 for express frames and side 1 for preemptable
ones. The contexts share nothing but the port configuration and the time, so a
preemptable frame that the MAC merge suspends simply waits mid-frame while any
number of express frames pass on the other context. Stream numbers are
``2 * PORT + side``. Port 8 gets its beats from ``bj_rx_gearbox``.

Operation
---------

A context takes one 128-bit beat per cycle and collects four beats into a
64-octet cell. We keep two cell buffers: while one waits for its bank write,
the next cell fills the other. A buffer goes through these states:

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - ``BUF_FREE``
     - Being filled, or empty
   * - ``BUF_CHECK``
     - Holds a frame's last cell while its FCS check runs (two cycles)
   * - ``BUF_TAIL``
     - Holds the last cell of a cut frame until the rest of the frame has
       been thrown away
   * - ``BUF_WRITE``
     - Write request offered on ``wr_valid_o``

Writes leave in the order the cells were closed. The context always owns the
cell it is filling and, when it closes a cell that is not the last, the two
cells after it, which go into the row as ``next1`` and ``next2``. Cells are
popped from ``alloc_*`` whenever fewer than three are held. The cells left
over at the end of a frame start the next one, so the head cell is known at
the first beat.

The first beat is stamped with ``{time_i.sec, time_i.ns}``, which goes into
the head row. Rows of later cells carry a zero timestamp. Port 8 takes the
stamp from ``rx_ts_i`` instead, because its first 128-bit beat reaches the
context only after the host's second beat and the gearbox's output register.
The first beat also gives the class. It is ``cfg_i.prio_map[pcp]``, where
``pcp`` comes from the C-tag when octets 12 and 13 are 0x81 0x00, else from
``cfg_i.default_pcp``. On port 8 a frame with ``rx_host_i.directed`` set takes
``rx_host_i.tclass`` instead.

The header record is pushed into a four-entry FIFO when the second beat is
accepted. It holds the first 32 octets, or ``len`` octets when the frame ends
on its second beat, and the octets past ``len`` are zero. Its tag counts
headers per context (modulo 256). The host sideband is zero except on port 8.

The CRC loop runs one beat per cycle over full beats only, as one XOR tree per
CRC bit. The last beat, which may be partial, is checked outside the loop in a
two-stage pipeline of eight octets per stage. The last cell's write is
offered once the check is done, so its row carries the final ``err`` flag. The
end record and the error statistic follow one cycle after the grant of the
frame's last cell, which also means every earlier cell write was granted.

Cut-through progress and stream
-------------------------------

The express context of a network port also drives ``ct_prog_o``
(``bj_ct_prog_t``) from ``bj_rx_ct_prog``, for the last frame it started to
store. Its counters and flags form ``count`` (``bj_ct_count_t``), which the
transmit side's reader registers as a whole. ``cells`` counts the frame's
write grants, and ``done`` and ``err`` follow the FCS check, or the cut for
an oversize or truncated frame. ``settled`` is computed against the tag shown
in the next cycle from the two cell buffers: it is low while a buffer holds a
closed cell of an earlier frame that is not granted in this cycle.

``bj_rx_ct_ring`` keeps the last 64 stored beats, each with its cell, in a
1R1W RAM (``bj_ram_tp``, 64 x 160 bits) written at a free-running pointer, so
frames follow each other in the ring without gaps. We flag the frame's final
stored beat ``last`` as it is written, which for a cut frame is the beat that
closes its last cell, because the replay must know where a frame ends without
waiting for ``done``. A 64-bit flop vector beside the RAM holds the same flag
per slot so the replay sees it when it issues the read.

A replay request (``ct_replay_i``, from the top level's OR of the claims that
name this port) is accepted when its tag is the shown frame's and that frame
has not yet stored 63 beats. An idle replay starts in the next cycle from the
frame's first slot, and a busy one queues the request (two entries) and
starts it in the cycle after it issues the current frame's last beat. Each
cycle the replay reads one slot while it is behind the write pointer, and
once it has caught up it takes the beat being written instead, so a beat
leaves one cycle after its handshake. The RAM output and the bypass register
feed ``ct_stream_o`` through one 2-to-1 multiplexer, with ``valid``, ``tag``
and ``index`` from flops. The replay never holds ``tready`` low, and the
preemptable contexts drive a zero record and stream.

See "Cut-through" in ``doc/interface.rst`` for the fields and the timing.

End record
----------

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``len``
     - Octets stored in the cells, FCS included (at most 9,216)
   * - ``cells``
     - Cells written for the frame
   * - ``err``
     - Error cause, see below
   * - ``cell0`` to ``cell2``
     - First three cell addresses. ``cell1`` and ``cell2`` are only meaningful
       when the frame has that many cells
   * - ``tag``
     - Same as the header

When several errors apply, the first of these is reported: ``RXERR_TUSER``
(``err`` on the last beat), ``RXERR_OVERSIZE``, ``RXERR_TRUNC``,
``RXERR_RUNT`` (fewer than 64 octets) and ``RXERR_FCS``. The ``err`` bit of
beats other than the last is ignored. A frame of 9,216 octets is not
oversize. A longer one is cut when its 144th cell closes, and that cell is
written flagged last and err.

Drops at the first beat
-----------------------

A frame dropped at its first beat writes no cell and sends no header, and its
other beats are accepted and thrown away. The first cause that applies is
counted:

.. list-table::
   :header-rows: 1

   * - Order
     - Cause
     - Statistic
   * - 1
     - ``cfg_i.enable`` low
     - ``drop_port_down``
   * - 2
     - The frame ends on its first beat (16 octets or fewer)
     - ``drop_short``
   * - 3
     - ``COMMIT_DEPTH`` headers sent and not yet retired
     - ``drop_commit_full``
   * - 4
     - ``adm_ok_i[class]`` low, or no cell held while ``alloc_dry_i`` is high
     - ``drop_admission``

Pool dry
--------

When a cell that is not the last closes and the context holds fewer than
three cells, it needs another one. With ``alloc_dry_i`` high it cuts the
frame: the closing cell is written last and err, the rest of the frame is
thrown away and the end record says ``RXERR_TRUNC``. With ``alloc_dry_i`` low
it waits for the cell with ``tready`` low. The write of a cut frame's last
cell is held until the frame's last beat has been seen, because a ``tuser``
error there still takes priority.

Ready and waits
---------------

``rx_ready_o`` never depends on ``rx_valid_i`` or the beat. It is low in reset,
before ``init_done_i``, and in these waits:

.. list-table::
   :header-rows: 1

   * - Wait
     - Condition
     - Longest
   * - Bank write
     - The buffer to fill next still holds a cell
     - W + 1 cycles
   * - Cell
     - A cell closes with fewer than three cells held and the pool not dry,
       or a frame starts with none held
     - 27 cycles
   * - Header
     - Second beat with the header FIFO full
     - Until ``hdr_ready_i``

W is the longest time a write request waits for its bank, counted as the
cycles with ``wr_valid_o`` high and ``wr_ready_i`` low. It is 49 cycles (see
``doc/buffer_manager.rst``), so ``tready`` is low for at most 50 cycles on
that account. The cell wait bound is also derived there. A buffer is busy from
the cycle its cell closes until the cycle after its grant. That is W + 1
cycles for a cell that is not the last and W + 3 for a last cell, because of
the FCS check. Meanwhile the other buffer takes the following beats, and
``tready`` drops only when it is full as well. The longest wait is W + 1
cycles. It happens when a frame that ends on its second beat follows another
frame's last cell, so the next first beat waits for that last cell's grant.
Back-to-back frames of 64 octets at one beat per cycle lose no cycle as long
as W is at most 1, and full cells inside a frame lose none while W is at
most 3. Two frames in a row that each end on their second beat cost one cycle
even with W = 0, which only runts of 17 to 32 octets can do.

While a frame is dropped or cut, ``rx_ready_o`` stays high until its last
beat.

The header FIFO holds four headers, and a header is pushed at a frame's
second beat. The forwarding arbiter serves express contexts first and
round-robin, but after two express grants made while a preemptable header
waits the next grant goes to the preemptable group. An express header
therefore waits at most 13 cycles and a preemptable one at most 27, and a
full FIFO needs four frames in that time, which frames of 64 octets or more
can't do (they start at least 8.6 cycles apart at 25 Gb/s). Runt storms can exceed one
header per cycle and will stall ``tready``.

Statistics
----------

``stat_o`` pulses once per frame outcome. ``frame`` marks every frame that was
not dropped at receive, good or in error, and comes with the end record, one
cycle after the grant of the frame's last cell, because only then is the
length known. ``len`` and ``cast`` are valid in that cycle only:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``len``
     - Octets stored, FCS included, the same as the end record's ``len``
   * - ``cast``
     - ``CAST_BROADCAST`` when octets 0 to 5 are all 0xFF,
       ``CAST_MULTICAST`` when bit 0 of octet 0 is set, else
       ``CAST_UNICAST``

The error bits of a frame come in the same pulse. The drop bits come at the
first beat of a dropped frame, which has no ``frame`` pulse. A frame cut by a
reset before its end record is not counted.

Management port gearbox
-----------------------

``bj_rx_gearbox`` packs pairs of 64-bit beats into one 128-bit beat, the first
64-bit beat in the low half. A last beat in the low half gives a 128-bit last
beat with ``keep`` only in the low half. The beat's ``err`` is the OR of the
``tuser`` bits of its halves. At a frame's first beat the gearbox picks the
side ``cfg_i.preempt[mgmt_sb_i.tclass]`` and presents the sideband captured
there with every beat of the frame on ``rx_host_o`` of that side. In the same
way it keeps ``{time_i.sec, time_i.ns}`` of the cycle of the frame's first
``mgmt_rx`` handshake and presents it on ``rx_ts_o``, so the stamp does not
depend on how long the host pauses before its second beat. It holds one
output beat and carries one frame at a time.

Verification
------------

``dv/unit/rx/tb_rx_adapter.sv`` drives both contexts of port 0 with behavioral
models of the allocator, the bank writes, the header sink and the retire
source, and checks every row, header, end record and statistic against a model
of the rules above. It covers frames of 17 to 300 octets, 1,518, 9,216, 9,217,
9,300 and 9,400 octets, ``tuser``, bad FCS, runts, short frames, every drop
cause, two truncations, a suspended preemptable frame with express frames
passing, the length and destination kind of every frame statistic (a quarter
of the frames are broadcast), and a reset in the middle of a frame on both
sides, whose tails must come out as FCS errors. On side 0 it also checks the
progress record in every cycle, and claims frames at random points from the
first beat to 70 beats in, at most three outstanding. Every stream beat must
be the next beat of the oldest claimed frame, with its octets, ``last``,
``err`` and cell, each claimed frame must be carried whole, and a claim at 63
beats or more must carry nothing. At the end of the phase of long express
frames every claimed replay must have ended, once it has had one cycle for
each beat still to carry. A claim at 62 stored beats while the ingress sends a
beat every cycle trails the frame by 62 cycles, so such a replay can still run
after the phase's end records. The reset in the middle of a frame comes while
a replay runs, and the stream must be idle during the reset. With ideal sinks
and frames of three beats or more it requires ``tready`` high on every cycle.
The gearbox is checked on its own with frames of 1 to 80 octets, and a second
gearbox feeds a port 8 adapter to check the sideband, the directed class and
the stream numbers in its headers. The host pauses for up to 40 cycles after a
frame's first beat, and every port 8 head row must carry the time of that
beat's handshake.

The testbench takes ``+stir=<n>`` to draw ``n`` more random numbers each time
a side of port 0 chooses its next beat, which shifts the whole stimulus. The
suite runs it as it is and as ``tb_rx_adapter_stir1`` with ``+stir=1``, where
one replay of the long express frames is still running when their phase has
drained.
