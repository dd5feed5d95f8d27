Bojnice-TSN interface specification
===================================

Bojnice-TSN is a shared-buffer, output-queued TSN Ethernet switch core with
eight network ports, a management port (port 8) and one 320 MHz clock. This
document is what the testbench and the reference model are written from. It
states what is seen at the ports and in the registers. The internal design is
described in ``doc/design.rst`` and the unit notes beside it.

Clock and reset
---------------

Everything runs on ``clk_i``. ``rst_ni`` is active low and asserts
asynchronously. Its release must be synchronous to ``clk_i``; the chip places a
reset synchronizer (``bj_reset_sync`` is provided for that) in front of the
core. Reset clears all control state. There is one clock domain, so a reset
always resets the whole core.

After reset the core initializes its memories (free lists, tables). This takes
at most 16,384 cycles and ends when ``STATUS.INIT_DONE`` reads 1. Until then:

* no stream interface asserts ``tready`` or ``tvalid``,
* table commands wait (``TBL_CMD.BUSY`` stays set),
* every register can be read and written from the first cycle after reset.

A reset in the middle of traffic drops every frame in the switch. A MAC that
held part of a frame while ``tready`` was low may deliver the rest of it after
reset. That tail fails the FCS check (see below) and is discarded. A reset
ends a frame being sent without its last beat, so the MAC's transmit side
must be reset with the core.

Top-level ports
---------------

Port and side indices are packed array dimensions. Side 0 is the express MAC
service interface and side 1 the preemptable one.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Meaning
   * - ``rx_tvalid_i``, ``rx_tready_o``, ``rx_tlast_i``, ``rx_tuser_i``
     - [8][2]
     - in, out, in, in
     - Receive AXI4-Stream per network port and side. ``tuser`` is the
       error flag and is looked at on the last beat.
   * - ``rx_tdata_i``, ``rx_tkeep_i``
     - [8][2][128], [8][2][16]
     - in
     - Receive data and byte enables
   * - ``tx_tvalid_o``, ``tx_tready_i``, ``tx_tlast_o``, ``tx_tuser_o``
     - [8][2]
     - out, in, out, out
     - Transmit AXI4-Stream per network port and side
   * - ``tx_tdata_o``, ``tx_tkeep_o``
     - [8][2][128], [8][2][16]
     - out
     - Transmit data and byte enables
   * - ``hold_req_o``
     - [8]
     - out
     - Hold request to the port's MAC merge sublayer
   * - ``preempt_active_i``
     - [8]
     - in
     - Preemption active status from the MAC merge sublayer
   * - ``mgmt_rx_tvalid_i``, ``mgmt_rx_tready_o``, ``mgmt_rx_tlast_i``,
       ``mgmt_rx_tuser_i``, ``mgmt_rx_tdata_i`` [64], ``mgmt_rx_tkeep_i`` [8]
     -
     - in
     - Management port into the switch. ``mgmt_rx_tuser_i`` marks an error on
       the frame's last beat and must be low on the others.
   * - ``mgmt_rx_sb_i``
     - 21
     - in
     - Host sideband, sampled with the first beat of a frame
   * - ``mgmt_tx_tvalid_o``, ``mgmt_tx_tready_i``, ``mgmt_tx_tlast_o``,
       ``mgmt_tx_tuser_o``, ``mgmt_tx_tdata_o`` [64], ``mgmt_tx_tkeep_o`` [8]
     -
     - out
     - Management port out of the switch
   * - ``mgmt_tx_sb_o``
     - 89
     - out
     - Sideband, valid with every beat of a frame
   * - ``s_axil_*``
     - 16-bit address, 32-bit data
     - slave
     - AXI4-Lite register access
   * - ``irq_o``
     - 1
     - out
     - Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``
   * - ``exp_eligible_o``
     - [8]
     - out
     - High in every cycle in which an express frame of the port is eligible
       and has not started. Used to measure the express delay.

Stream format
-------------

Octet 0 of a beat is ``tdata[7:0]`` and is the first octet on the wire.
``tkeep`` is contiguous from bit 0, and only the last beat of a frame may be
partial. Frames carry their 4-octet FCS in both directions. A frame is 64 to
9,216 octets long, FCS included.

Every received frame's FCS is checked over the octets received. A frame is in
error when ``tuser`` is high on its last beat or its FCS does not match. The
error outcomes are:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
     - Counter
   * - Frame ends on its first beat (16 octets or fewer, on the management
       port too)
     - Dropped at receive
     - ``RX_DROP_SHORT``
   * - Port disabled at the first beat
     - Dropped at receive
     - ``RX_DROP_PORT_DOWN``
   * - Admission refused at the first beat
     - Dropped at receive
     - ``RX_DROP_ADMISSION``
   * - Eight frames of the context awaiting commit
     - Dropped at receive
     - ``RX_DROP_COMMIT_FULL``
   * - ``tuser`` at the last beat
     - Discarded
     - ``RX_ERR_TUSER``
   * - FCS mismatch
     - Discarded
     - ``RX_ERR_FCS``
   * - Shorter than 64 octets
     - Discarded
     - ``RX_ERR_RUNT``
   * - Longer than 9,216 octets
     - Truncated, then discarded
     - ``RX_ERR_OVERSIZE``
   * - Buffer exhausted mid-frame
     - Truncated, then discarded
     - ``RX_ERR_TRUNC``

A frame with several errors counts once, under the first of ``TUSER``,
``OVERSIZE``, ``TRUNC``, ``RUNT``, ``FCS`` that applies. Discarded frames are
also counted in ``COMMIT_COUNT[RX_ERROR]``. The ``RX_FRAMES`` counters count
every frame that was not dropped at receive. Such a frame is counted when it
has been stored, with its length in octets and its destination kind
(unicast, multicast, or broadcast when the DA is all ones). The length
includes the FCS and is the number of octets stored. For a frame truncated as
oversize that is 9,216, and for a frame truncated because the buffer ran out
it is the octets up to the end of the last cell written, so the rest of the
frame is not counted.

``tready`` is low only before ``INIT_DONE`` and for short waits: a cell write
waiting for its bank (at most 49 cycles, which holds ``tready`` low for at
most 50), a pre-allocated cell (at most 27 cycles while the buffer is not
dry for the context) and a place in the context's header FIFO. An express
header waits at most 13 cycles for the forwarding pipeline and a preemptable
one at most 27, and a 4-deep header FIFO can't fill in that time with frames
of 64 octets or more,
so no context waits for a header place. The 27-cycle bound holds while every
reserve fits in the buffer, that is while 9 x (``ADM_RESERVE_EXP`` +
``ADM_RESERVE_PRE``) + 64 is at most 16,384. A MAC that keeps receiving while
``tready`` is low must buffer 50 cycles of its line rate, and a receive FIFO
of the following size is enough:

.. list-table::
   :header-rows: 1

   * - Port speed
     - MAC receive FIFO
   * - 25 Gb/s
     - 512 octets
   * - 10 Gb/s or less
     - 256 octets

50 cycles at 25 Gb/s are 488 octets, and the rest of the 512 covers the beat
in flight. At 10 Gb/s the same wait is 195 octets. The management port has
no wire behind it, so its host simply holds ``tvalid``.

On transmit, a MAC that takes the beats of a frame at its line rate (one
128-bit beat every 1.64 cycles at 25 Gb/s and every 4.1 cycles at 10 Gb/s)
never finds ``tvalid`` low between the first and the last beat of a frame,
whatever the other ports and sides do. The same holds for the management port
at one 64-bit beat per cycle. A MAC may take beats faster than its line rate,
and ``tvalid`` can then drop in the middle of a frame, but never for longer
than the time the MAC has gained. The line-rate figures assume a MAC that
takes a beat whenever it holds at most 64 octets not yet sent.

Inside the switch this rests on the bank wheel of the buffer manager and on
the depth of staging. Each port has one read lane, which visits the eight
banks in order once per turn of 22 cycles, 2 or 3 cycles apart, and the cells
of a frame lie in consecutive banks. A side loads its next cell read in the
cycle after each grant, so it takes every visit of its lane while it has room
for the row and gets a cell every 2 or 3 cycles, against one cell per 6.55
cycles on a 25 Gb/s wire. At a visit the port's express side goes first. Its
staging reads stand back from a bank that the preemptable side's frame read
needs, so that a staging read never costs a frame a turn. Reads carry no
urgency.

A read that misses the visit of its bank gets the bank a full turn later.
That can happen to the first read of a frame, and to a side that had no room
for its next row when the lane passed. The row then takes 3 cycles to come
back and 2 more to reach the MAC, so the longest wait is 22 + 3 + 2 = 27
cycles. A side starts a frame only when the cells staged for it last that
long at the port's speed, or hold the whole frame:

.. list-table::
   :header-rows: 1

   * - Speed
     - Cycles per 64-octet cell
     - Cells staged before a start
   * - 1 Gb/s
     - 163.8
     - 1
   * - 2.5 Gb/s
     - 65.5
     - 1
   * - 10 Gb/s
     - 16.4
     - 2
   * - 25 Gb/s
     - 6.55
     - 5

Each side keeps up to 6 rows of its frame in hand (in its cell FIFO or on
their way back), one more than the deepest staging, because a side that
finds no room when the lane passes waits a turn and by then holds one row
fewer. The first beat of a frame leaves from the staged cells while the
first read waits, and from then on the side refills in one pass of its lane
whenever it has room. The management port's host takes one 64-bit beat per
cycle, a cell per 8 cycles, and the port stages 5 cells whatever its speed
setting.

The harness ``tx_no_underrun`` checks this rule on one side at the reduced
size of the proofs (a wheel of 8 cycles, banks 1 cycle apart, 2 cells staged
at 25 Gb/s) with a MAC that takes beats at exactly 25 Gb/s from any phase. It
is a bounded check of 24 cycles after reset in ``make formal``, because the
unbounded proof did not decide. The rule needs the cells of a frame in bank
order. The allocator hands each receive context its cells from the banks in
turn and skips a bank with no free cell, so that holds while every bank has
free cells. When banks run empty a frame can skip a bank, and its reader can
then miss a visit and wait a turn inside the frame.

Management port
---------------

The host sends frames on the 64-bit ``mgmt_rx`` stream with the sideband
below on the first beat. A frame goes to the express or the preemptable
context of port 8 by its sideband class and port 8's ``PORT_PREEMPT``.

.. list-table:: ``mgmt_rx_sb_i``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [20]
     - ``directed``
     - Send to ``dest`` without a lookup
   * - [19:12]
     - ``dest``
     - Network port mask for directed frames
   * - [11:9]
     - ``tclass``
     - Class of the frame (directed frames use it as their class)
   * - [8]
     - ``ts_req``
     - Egress timestamp requested
   * - [7:0]
     - ``ts_tag``
     - Tag returned with the timestamp

Frames to the host leave on the 64-bit ``mgmt_tx`` stream. Port 8's express
side goes first when both sides have a frame waiting, and sides change only at
frame boundaries.

.. list-table:: ``mgmt_tx_sb_o``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [88:9]
     - ``ts``
     - Ingress timestamp, 48-bit seconds above 32-bit nanoseconds
   * - [8:5]
     - ``port``
     - Ingress port
   * - [4:2]
     - ``tclass``
     - Queue class
   * - [1:0]
     - ``reason``
     - 0 forwarded, 1 flooded, 2 trapped

The ingress timestamp is the time counter's value in the cycle in which the
frame's first beat was accepted.

Forwarding
----------

The switch parses the first 32 octets. DA is octets 0-5 and SA octets 6-11.
Octets 12-13 equal to 0x8100 mark a C-tag whose TCI is octets 14-15 (octet 14
is the high octet): PCP is TCI[15:13], DEI TCI[12] and VID TCI[11:0]. A C-tag
with VID 0 is a priority tag.

Classification
   The frame's PCP is the tag's PCP, or ``PORT_VLAN.DEFAULT_PCP`` for an
   untagged frame. Its class is ``PORT_PRIO_MAP`` of that PCP. Directed host
   frames take the sideband class. The class selects the egress queue.

Ingress VLAN
   Untagged and priority-tagged frames take ``PORT_VLAN.PVID``, tagged frames
   their own VID. ``ACCEPT`` 1 (tagged only) drops untagged and priority-tagged
   frames, and ``ACCEPT`` 2 (untagged only) drops VID-tagged frames. With
   ``INGRESS_FILTER`` set, a frame is dropped when its ingress port is not in
   the VLAN's member set. Both are counted in ``COMMIT_COUNT[VLAN]``.

Directed host frames
   Sent to the sideband ``dest`` ports that are enabled, unchanged, with no
   VLAN rules and no lookup.

Traps
   A DA of 01-80-C2-00-00-00 to 01-80-C2-00-00-0F is sent to port 8 only,
   unchanged, with reason 2 and no VLAN rules, whatever port 8's ``ENABLE``.

Lookup
   A DA that hits in the FDB (key: the VLAN's FID and the DA) goes to the
   entry's port, or to the group's port mask for a group entry. A port number
   of 9 or more gives no port. A broadcast always floods, and so does a miss,
   to the VLAN's member set (reason 1). The destination set is then limited to the VLAN's member set, the
   ingress port is removed, and so is every disabled port. An empty set drops
   the frame (``COMMIT_COUNT[NO_DEST]``).

Egress edits
   A port outside the VLAN's untag set sends the frame tagged.

   .. list-table::
      :header-rows: 1

      * - Received
        - Egress untagged
        - Egress tagged
      * - Untagged
        - Unchanged
        - Tag pushed, TCI = {PCP, 0, VID}
      * - Priority-tagged
        - Tag popped
        - VID replaced, PCP and DEI kept
      * - VID-tagged
        - Tag popped
        - Unchanged

   The tag is inserted or removed at octet 12. An edited frame gets a new FCS,
   and an unchanged frame keeps its own. A popped frame that would have fewer
   than 60 octets before its FCS is padded with zero octets to 60.

Table commands
   Header lookups take one header per cycle. The VLAN table, the multicast
   groups and the stream filters each keep a second copy that only table
   commands read, and every write goes into both copies in the same cycle. A
   table read therefore takes no lookup slot, and a header whose lookup reads
   an entry after a write sees the new entry. A VLAN table write takes one
   header slot and is done within three cycles of its start.

Learning and aging
------------------

The switch learns the source address of every good frame received on a
network port whose ``PORT_CTRL.LEARN`` (bit 10) is set. Learning is off on
every port after reset. The key is the frame's FID (from its VLAN, as in the
lookup) and its SA, and a learned entry is a dynamic unicast entry (group 0,
static 0) whose destination is the ingress port.

Learning
~~~~~~~~

A frame requests learning when all of these hold:

* it came from a network port (0 to 7) with ``LEARN`` set,
* it is not trapped (its DA is not 01-80-C2-00-00-00 to 01-80-C2-00-00-0F),
* its SA is unicast (bit 0 of octet 6 is 0),
* the SA lookup missed, or it hit a dynamic unicast entry of another port.

Trapped frames and directed host frames therefore never learn. The request
is made at commit, and only for a frame that is enqueued on at least one
port. A frame with a receive error, or one dropped by the forwarding rules,
by stream filtering or at every queue, learns nothing. An SA that hits an
entry of the ingress port makes no request, but the hit refreshes the entry
for aging (see below).

Requests wait in a learn FIFO of 16 entries. A request that finds the FIFO
full is dropped (event ``learn_drop_fifo``). From the FIFO, the request is
applied to the table:

.. list-table::
   :header-rows: 1

   * - Key in the table
     - Outcome
     - Event
   * - Absent, a way of the set free
     - Inserted in the lowest free way
     - ``learned``
   * - Absent, all four ways taken
     - Request dropped, no entry replaced
     - ``learn_drop_full``
   * - Dynamic unicast entry of another port
     - Destination set to the new port (station move)
     - ``moved``
   * - Dynamic unicast entry of the same port
     - Entry refreshed for aging
     - None
   * - Static entry, or a group entry
     - Nothing changes
     - None

A key is never present twice. Learning never replaces or changes a static
entry and never evicts another key. The events are the fields of
``bj_fdb_evt_t`` (``learned``, ``moved``, ``aged``, ``learn_drop_full`` and
``learn_drop_fifo``). Each is a one-cycle pulse that carries no frame data
(no length or port) and is one count of its counter, and it can raise an
interrupt. The counter and interrupt registers belong to the register map.

A learn request is made by commit one cycle after the queue manager accepts
the frame. The entry is written at most 80 cycles after the request, and
every header that enters forwarding after the write sees it. The bound holds
with the FIFO full and with a scan or a flush running, because learning
takes turns with them. Each table read, write or delete that runs meanwhile
adds at most 4 cycles. When commit and the queue manager are not backlogged,
this means a frame whose first beat is received 300 cycles after the last
beat of the learning frame is forwarded with the learned entry.

Learning is never held back by a flush or an aging scan. The update engine
takes learn requests and walk steps in turn, so it takes about one learn
every two cycles while a walk runs and one every cycle otherwise. A table read,
write or delete goes ahead of both. The learn FIFO therefore overflows only
when requests arrive faster than that for a while, for example minimum-size
frames with new source addresses on every network port at line rate during a
flush or scan. A flush never waits for the learn FIFO to drain, so a request
still in the FIFO when the flush passes its set is applied after it.

Aging
~~~~~

Aging removes dynamic entries that are not used. An entry is used when it is
written (by learning or a table write) and when a lookup hits it:

* as DA, for a frame that is neither directed nor trapped,
* as SA, for a frame that meets the first three conditions for learning.

The hit counts even when the frame is dropped later. A table read
(``TBL_CMD`` with ``OP`` 0) does not count as a use, and neither does a
flush that leaves the entry in place. Static entries are never aged.

``AGE_PERIOD`` (0x0030) sets the period P in units of 1,024 cycles. Zero,
the reset value, turns aging off. A nonzero value starts a timer that ticks
every P. Each tick starts a scan of all sets, which runs alongside lookups and
learning and takes at most S = 2 x sets + 64 cycles (4,160 cycles at full
size). An entry is removed by a scan when no use was recorded in the two whole
periods before that scan's tick, nor in the part of the current period before
the scan reached its set. For an entry whose last use is at time t this gives
a window:

* the entry is still present (lookups hit it) up to t + 2P,
* the entry is gone by t + 3P + S.

For example, with ``AGE_PERIOD`` = 312,500 (P = 1 s at 320 MHz) an unused
entry lives between 2 s and 3 s. At full size a value from 1 to 4 is
allowed, but then a scan can outlast the period and the next tick waits for
the scan to finish, which stretches that period. At reduced size (S = 576)
every nonzero value gives exact periods. A flush also delays a running scan
by its own length, and so stretches the period in the same way.

Writing ``AGE_PERIOD`` with a new value restarts the timer. Turning aging
on, or changing the period, counts as a use of every entry present, so no
entry is removed earlier than 2P after the write. A scan that is running when
aging is turned off still finishes. Each removed entry gives one ``aged``
event. The events go out at one a cycle, so they can trail the removals
when many entries age out together.

Flush
~~~~~

A flush is a table command (target FDB, ``OP`` 3) that removes every entry
that matches its selection in ``TBL_WDATA``:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [11:0]
     - ``FID``
     - FID to match
   * - [19:16]
     - ``PORT``
     - Port to match (0 to 8)
   * - [24]
     - ``BY_FID``
     - Remove only entries of ``FID``
   * - [25]
     - ``BY_PORT``
     - Remove only unicast entries whose destination is ``PORT``
   * - [26]
     - ``STATIC``
     - Remove static entries as well

With neither ``BY_FID`` nor ``BY_PORT`` the flush removes every entry (every
dynamic entry, unless ``STATIC`` is set). With both, an entry must match both.
Group entries are never matched by ``BY_PORT``. The flush never fails. It
finishes within S cycles and returns in ``TBL_RDATA`` [15:0] the number of
entries it removed. Removals by flush give no ``aged`` event.

Where learning meets other requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Lookups are never stalled by learning, aging, flushes or FDB table commands. All
changes to the FDB are made by one update engine, one key at a time, in the
order it takes them, so every change sees the result of the one before.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - A learn and a table write of one key
     - Applied in the order the engine takes them, so the later one wins. A
       write always succeeds over a learned entry. A learn that comes after a
       static write changes nothing
   * - A learn and a table delete of one key
     - Applied in order. A learn that comes after the delete inserts the key
       again
   * - A learn during a flush
     - A learn taken after the flush passed the key's set stays. To be sure
       a port's addresses are gone, clear its ``LEARN`` before the flush
   * - A scan removing an entry that a lookup hits
     - The age-out wins. A scan step reads its set (cycle c) and writes it two
       cycles later. A header whose lookup reads the set before cycle c counts
       as a use and keeps the entry. A header whose lookup reads the set in
       cycle c or later finds no entry: its DA is unknown (the frame floods),
       and its SA misses, so the frame requests learning as for a new address.
       A header is therefore forwarded with an entry exactly when its hit
       counts for aging
   * - Two frames with one new SA
     - Two requests, one insert. The second request finds the key and
       changes nothing, or moves it if the ports differ


Per-stream filtering and policing
---------------------------------

Per-stream filtering and policing (PSFP, IEEE 802.1Q clause 8.6.5) identifies
a frame's stream from its header, and the stream's filter then names a maximum
SDU, a stream gate and optionally a flow meter. The gate is looked at as the
header passes the forwarding pipeline. The maximum SDU, the gate's octet limit
and the meter are applied at commit, where the frame length is known. A frame
that matches no stream can still be filtered by its priority through a
wildcard filter. A frame that finds no filter passes unfiltered.

Directed host frames and trapped frames are never identified. Every other
frame is, from these header fields:

.. list-table:: Identification tuple
   :header-rows: 1

   * - Field
     - Value
   * - DA, SA
     - Octets 0-5 and 6-11
   * - VID
     - The frame's VLAN (its own VID when VID-tagged, ``PVID`` otherwise)
   * - PCP
     - The frame's PCP (the tag's PCP, ``DEFAULT_PCP`` when untagged)
   * - EtherType
     - Octets 12-13, or octets 16-17 when a C-tag is present (priority tags
       included)
   * - TAGGED
     - 1 for a VID-tagged frame, 0 for an untagged or priority-tagged one

Octets past the end of a short frame read as zero in the tuple. A C-tagged
frame of 17 octets therefore has the EtherType octet 16 followed by 0x00, and
is identified like any other frame (it is a runt, so it is then discarded).

Stream identification
~~~~~~~~~~~~~~~~~~~~~

The stream identification table (``TBL_CMD.TARGET`` 5) has 256 entries. Every
valid entry is compared with the tuple, and the lowest matching index gives
the stream handle. In ``MODE`` 1 (DA plus VID) an entry matches when DA and
VID are equal, and TAGGED is equal too when ``TAGGED_CARE`` is set. SA, PCP,
EtherType and the masks are ignored. In ``MODE`` 0 (masked tuple) each DA, SA,
VID and PCP bit is compared where its mask bit is 1, the EtherType is compared
when ``ETYPE_CARE`` is set and TAGGED when ``TAGGED_CARE`` is set. An all-zero
mask therefore matches every frame.

.. list-table:: Stream identification entry
   :header-rows: 1

   * - Bits
     - Field
   * - [47:0]
     - ``DA`` (first address octet in [47:40])
   * - [95:48]
     - ``SA`` (first address octet in [95:88])
   * - [107:96]
     - ``VID``
   * - [110:108]
     - ``PCP``
   * - [126:111]
     - ``ETYPE``
   * - [127]
     - ``TAGGED``
   * - [175:128]
     - ``DA_MASK``
   * - [223:176]
     - ``SA_MASK``
   * - [235:224]
     - ``VID_MASK``
   * - [238:236]
     - ``PCP_MASK``
   * - [239]
     - ``ETYPE_CARE``
   * - [240]
     - ``TAGGED_CARE``
   * - [248:241]
     - ``HANDLE``
   * - [249]
     - ``MODE``
   * - [255]
     - ``VALID``

Bits [254:250] are reserved, ignored on write and read as 0.

Stream filters
~~~~~~~~~~~~~~

The filter table (target 6) has 256 entries indexed by the stream handle.

.. list-table:: Stream filter entry
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [13:0]
     - ``MAX_SDU``
     - Largest frame length passed, in octets; 0 disables the check
   * - [19:14]
     - ``GATE``
     - Stream gate, 0 to 63
   * - [20]
     - ``METER_EN``
     - Apply flow meter ``METER``
   * - [28:21]
     - ``METER``
     - Flow meter, 0 to 255
   * - [29]
     - ``BLOCK_OVERSIZE``
     - Block the filter after a frame longer than ``MAX_SDU``
       (StreamBlockedDueToOversizeFrameEnable)
   * - [30]
     - ``BLOCKED``
     - Read only: the filter is blocked (StreamBlockedDueToOversizeFrame)
   * - [31]
     - ``ENABLE``
     - Filter in use; a frame whose filter has ``ENABLE`` 0 is not filtered
   * - [32]
     - ``WILDCARD``
     - The filter takes unidentified frames of priority ``PRIORITY`` instead
       of the frames of stream handle f
   * - [35:33]
     - ``PRIORITY``
     - Priority (PCP) of the frames a wildcard filter takes

A frame is given its filter as follows. A frame that matches a stream
identification entry uses filter f, where f is the entry's handle, and it is
filtered when that filter has ``ENABLE`` 1 and ``WILDCARD`` 0. Its filter is
never a wildcard one, even when filter f is disabled or is itself a wildcard
filter, and then the frame passes unfiltered. A frame that matches no entry
uses the wildcard filter of its priority: the lowest-numbered filter with
``ENABLE`` 1, ``WILDCARD`` 1 and ``PRIORITY`` equal to the PCP of the
frame's identification tuple (the tag's PCP, or ``DEFAULT_PCP`` when the
frame is untagged). When there is none, the frame passes unfiltered. So an
identified stream always comes ahead of the wildcards, as the more specific
filter in IEEE 802.1Q clause 8.6.5.3 does, and among wildcard filters of one
priority the lowest index wins.

As an example, take an identification entry for DA 02-00-00-00-00-01 with
handle 5, filter 5 enabled, and filters 10 and 40 enabled as wildcards for
priority 3. A frame to that DA uses filter 5 whatever its PCP. An
unidentified frame with PCP 3 uses filter 10, and one with PCP 5 is not
filtered. At commit a frame taken by a wildcard filter is treated like an
identified frame of that filter, so the counters, maximum SDU, gate, meter
and oversize block are those of the wildcard filter.

At commit a filtered frame meets these checks in order, and the first that
applies decides its outcome:

.. list-table::
   :header-rows: 1

   * - Check
     - Outcome
     - ``COMMIT_COUNT``
     - PSFP result
   * - Receive error
     - Discarded
     - ``RX_ERROR``
     - ``PSFP_DROP_OTHER``
   * - VLAN rules or empty destination set
     - Discarded
     - ``VLAN`` or ``NO_DEST``
     - ``PSFP_DROP_OTHER``
   * - Length L above ``MAX_SDU``
     - Discarded
     - ``MAX_SDU``
     - ``PSFP_DROP_SDU``
   * - Gate closed when the header passed, or held closed by a closure
     - Discarded
     - ``STREAM_GATE``
     - ``PSFP_DROP_GATE``
   * - Octet limit of the gate exceeded
     - Discarded
     - ``STREAM_GATE``
     - ``PSFP_DROP_GATE``
   * - Meter red, or yellow with ``DROP_YELLOW``
     - Discarded
     - ``METER``
     - ``PSFP_DROP_RED``
   * - None of these
     - Queued (and counted under ``QUEUE`` if no copy is accepted)
     - as without PSFP
     - ``PSFP_PASS``

L is the frame length as received, FCS included (64 to 9,216). The frames
that stop at an earlier check do not charge the gate's octet count or the
meter.

Commit offers every frame to PSFP as a policing request (``pol_valid_o`` with
``pol_req_o``, a ``bj_police_req_t``) in the cycle in which it takes the
frame, so requests come in commit order, and cut-through frames are offered
too. ``psfp``, ``filter``, ``sgate``, ``meter_en``, ``meter``, ``max_sdu`` and
``dei`` are those of the forwarding result, also when ``psfp`` is 0, and
``len`` is L from the end record. ``gate_closed`` is set when ``res.drop`` is
``DROP_STREAM_GATE``. ``early_drop`` stands for the first two checks of the
table and is set when any of these holds:

* ``end.err`` is not ``RXERR_NONE``,
* ``res.drop`` is ``DROP_VLAN`` or ``DROP_NO_DEST``,
* ``res.drop`` is ``DROP_NONE`` and ``res.dest`` is zero.

Any other drop cause leaves ``early_drop`` at 0, whatever ``res.dest`` holds.
A frame dropped at a closed gate therefore reaches the gate check unless it
also has a receive error.

A frame that is discarded because L is above ``MAX_SDU`` sets ``BLOCKED`` of
its filter when ``BLOCK_OVERSIZE`` is set (IEEE 802.1Q clause 8.6.5.3). While
``BLOCKED`` is set, every frame of the filter that reaches the ``MAX_SDU``
check is discarded there, whatever its length, with the same outcome as an
oversize frame. Frames are taken in commit order, so the frame committed
right after the oversize frame is already discarded. A frame stopped by an
earlier check never sets ``BLOCKED``. A table write of the filter clears
``BLOCKED`` (and sets ``BLOCK_OVERSIZE`` from the written entry), except that
a block set in the cycle of that write stays set. ``BLOCKED`` is 0 after
reset. Every filtered frame gives one PSFP result (``bj_psfp_stat_t``) to the
statistics block, with its filter and gate, for the per-filter counters.

Stream gates
~~~~~~~~~~~~

The 64 stream gates run their lists in the gate engine, which shows each
gate's state (open, internal priority value IPV, and a tick at the start of
every list interval). A filtered frame samples its gate in the sixth cycle
after its header handshake, the eighth after its second beat when the header
arbiter is free. A closed gate discards the frame. An open gate
with an IPV sets the frame's queue class to the IPV. The admission class,
under which the frame's cells were charged, does not change.

A gate can also be held closed by two closures, each enabled in
``GATE_CTRL``. A frame that reaches a gate found closed when its header passed
sets ``CLOSED_INVALID_RX`` when ``CLOSE_ON_INVALID_RX`` is set. A frame that
reaches an open gate is counted in the gate's ``GATE_OCTETS``. When
``GATE_OCTET_MAX`` is not 0 and ``GATE_OCTETS`` + L would exceed it, the frame
is discarded instead, is not counted, and sets ``CLOSED_OCTETS`` when
``CLOSE_ON_OCTETS`` is set. ``GATE_OCTETS`` clears at every tick of the gate,
and the count saturates at 0xFFFFFF. A closure holds the gate closed for every
later frame, whatever its list, until software writes 1 to the closure's bit
in ``GATE_STATUS``. A closure set in the same cycle as that write stays set.

Gate g has its registers at 0x4000 + 0x10 x g. The rest of the region up to
0x4FFF is unmapped.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0
     - ``GATE_CTRL``
     - RW
     - 0
     - [0] ``CLOSE_ON_INVALID_RX``, [1] ``CLOSE_ON_OCTETS``
   * - 0x4
     - ``GATE_OCTET_MAX``
     - RW
     - 0
     - [23:0] octets per interval, 0 for no limit
   * - 0x8
     - ``GATE_STATUS``
     - W1C
     - 0
     - [0] ``CLOSED_INVALID_RX``, [1] ``CLOSED_OCTETS``
   * - 0xC
     - ``GATE_OCTETS``
     - RO
     - 0
     - [23:0] octets counted in the current interval

Flow meters
~~~~~~~~~~~

The 256 flow meters (target 7) are two-rate, three-color meters as IEEE
802.1Q clause 8.6.5.1.3 and MEF 10.3 define them, with one rank. Time is
counted in ticks of 16 clock cycles (50 ns at 320 MHz) from reset. Rates are
in units of 2^-16 octets per tick, which is 2,441.40625 b/s, so the largest
rate is about 40.96 Gb/s. Buckets are in octets, and the token counts
``TC`` and ``TE`` are held in units of 2^-16 octets.

.. list-table:: Flow meter entry
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [23:0]
     - ``CIR``
     - Committed rate, 2^-16 octets per tick
   * - [47:24]
     - ``CBS``
     - Committed burst, octets
   * - [71:48]
     - ``EIR``
     - Excess rate, 2^-16 octets per tick
   * - [95:72]
     - ``EBS``
     - Excess burst, octets
   * - [96]
     - ``CF``
     - Coupling flag
   * - [97]
     - ``COLOR_AWARE``
     - 0 color-blind, 1 color-aware (DEI 1 comes in yellow)
   * - [98]
     - ``DROP_YELLOW``
     - Discard yellow frames
   * - [99]
     - ``MARK_RED_ENABLE``
     - A red frame sets ``MARK_RED``
   * - [100]
     - ``MARK_RED``
     - Read only: every frame is red while set

A write sets the meter's ``TC`` to CBS x 2^16, ``TE`` to EBS x 2^16,
clears ``MARK_RED`` and makes the tick of the write the meter's last update.
Frames are metered one per cycle in commit order. For a frame at tick t on a
meter last updated at tick u:

1. D = min(t - u, 2^32 - 1), C = ``TC`` + D x ``CIR``, and ``TC`` =
   min(C, CBS x 2^16). The overflow V is C less the new ``TC``.
2. ``TE`` = min(``TE`` + D x ``EIR`` + V (only when ``CF`` is set),
   EBS x 2^16), and u = t.
3. While ``MARK_RED`` is set the frame is red. Otherwise a frame that comes
   in green with L x 2^16 <= ``TC`` is green and ``TC`` drops by L x 2^16. A
   frame not green with L x 2^16 <= ``TE`` is yellow and ``TE`` drops by
   L x 2^16. Any other frame is red and sets ``MARK_RED`` when
   ``MARK_RED_ENABLE`` is set.

A frame comes in yellow when ``COLOR_AWARE`` is set and its DEI is 1, and
green otherwise. Red frames take no tokens, and yellow frames discarded by
``DROP_YELLOW`` take theirs. The tick t of a frame is sampled in the commit
stage, and a reference model should allow one tick of refill per frame of difference.
Commit takes one frame per cycle, but it leaves a gap of one or two cycles
when a frame would follow a frame of the same meter by one or two cycles
across a tick boundary, so a flood on one meter still commits at least 14
frames in 16 cycles. Every meter is zero after reset, so a filter must not
enable a meter before it is written.

A yellow frame that is queued is marked drop eligible (IEEE 802.1Q clause
8.6.5.1.3) on every egress where it leaves tagged, and leaves with DEI 1 and
a new FCS:

.. list-table::
   :header-rows: 1

   * - Received
     - Egress tagged, yellow frame
   * - Untagged
     - Tag pushed, TCI = {PCP, 1, VID}
   * - Priority-tagged
     - VID replaced, PCP kept, DEI 1
   * - VID-tagged
     - DEI 1, PCP and VID kept

Egress untagged copies carry no DEI and are sent as for a green frame.
Green frames, frames of a filter without a meter and unfiltered frames keep
the DEI they arrived with. A frame that arrived with DEI 1 and is yellow
again still gets a new FCS, which equals the old one. Metered frames never
cut through, so no cut-through frame is marked.

Table commands and timing
~~~~~~~~~~~~~~~~~~~~~~~~~

Bits that the filter and meter entries do not name are ignored on write and
read as 0, and so is ``BLOCKED`` on write. The three tables take reads and writes only. Other operations, and indices of
256 or more, fail with ``ERR``. A write returns zero ``TBL_RDATA``, and a read
returns the entry (all 256 bits of the table data in ``TBL_WDATA0`` to
``TBL_WDATA7`` and ``TBL_RDATA0`` to ``TBL_RDATA7``). A stream
identification or filter write is seen whole by every later header. Commit
takes no new frame while a meter command waits for the frames in policing
and is served, so a meter write applies to the frames committed after it. Every table is zero after reset, so no
frame is filtered until software writes an entry. The forwarding latency stays
8 cycles with PSFP.

Queues and admission
--------------------

Buffer space is counted in 64-octet cells. A frame of L octets takes
ceil(L / 64) cells, and a runt takes one.

Admission is decided at a frame's first beat. Each receive context ``s`` of
port ``p`` has a reserve (``ADM_RESERVE_EXP`` or ``ADM_RESERVE_PRE``). A frame
of class ``c`` is admitted when the context's charged cells are below its
reserve, or when all of these hold: the port's charged cells are below
``PORT_ADM_THRESHOLD``, the port's cells of class ``c`` are below
``CLASS_THRESHOLD[c]``, the shared pool has a free cell, and the fill pool
holds more than ``ADM_HEADROOM`` + 64 cells. The shared pool is the free cells
less the unused part of every reserve. The fill pool counts only the free
cells that no context holds ahead, less the part of every reserve that the
context's charged and held cells don't cover. The 64 cells are the margin the
pre-allocation keeps for itself. Cells are charged as they are written and
released when the last copy has read them or the frame is discarded. A frame
admitted under its reserve can't run out of cells. The counts used at the
first beat may lag by a few cycles, and frames already admitted keep going,
so the counts can pass a threshold by the frames in flight (at most one per
context).

The headroom keeps room for the frames that are already being received.
With the default of 432 cells (one 1,518-octet frame of 24 cells for each of
the 18 receive contexts) a frame of up to 1,518 octets that was admitted
from the shared pool always finds its cells, so under overload frames are
refused whole at their first beat (``RX_DROP_ADMISSION``) instead of being
truncated (``RX_ERR_TRUNC``). A longer frame can still run the buffer dry
and be truncated. For example, when two ports send 1,518-octet frames at line
rate into one egress, the buffer fills until the fill pool is down to 496
cells (432 + 64), and from then on a frame is admitted from the shared pool
only when the egress has sent enough to lift the fill pool above that
again. The reduced build has 2,048 cells
and a default headroom of 54.

After commit, each copy of a frame is offered to queue (egress port, class).
The copy is dropped (``TAIL_DROP[c]`` of the egress port) when the queue would
then hold more than ``QUEUE_CELL_THRESHOLD[c]`` cells or
``QUEUE_FRAME_THRESHOLD[c]`` frames, or when the descriptor pool refuses it
by the rule below. A frame with no copy left is discarded
(``COMMIT_COUNT[QUEUE]``).
Each receive context always holds up to three cells ahead of its next frame,
so ``FREE_CELLS`` reads 16,330 (16,384 less 3 for each of the 18 contexts)
when the switch is idle.

The descriptor pool has 16,384 entries. Each of the 72 queues keeps one
empty entry as its tail, so up to 16,312 copies can be queued and
``FREE_DESC`` reads 16,312 when every queue is empty. A popped entry returns
to the pool within 72 cycles.

Part of the pool is kept for express copies. A copy is express when its class
is express on its egress port (``PORT_PREEMPT`` bit clear) at the enqueue,
and preemptable otherwise. Let A be ``FREE_DESC`` at the enqueue, that is the
free entries less those promised to copies still being linked, n the copies
of the frame that pass their thresholds, and e those of them that are
express. Then:

* the e express copies are accepted when e <= A,
* the n - e preemptable copies are accepted when n + ``DESC_RESERVE`` <= A,
  together with the express ones.

So a frame with a preemptable copy is taken only when ``DESC_RESERVE``
entries are left free after all its copies, and only express copies take
the last ``DESC_RESERVE`` entries. When just the first test passes, the
express copies are accepted and the preemptable copies are tail drops. For
example, with ``DESC_RESERVE`` at 512 and 515 entries available, a broadcast
of class 2 to seven ports where class 2 is express on ports 0 to 3 and
preemptable on ports 4 to 6 gets four copies on ports 0 to 3, and ``FREE_DESC``
drops to 511. Cut-through copies take no entry and pass this check
unchanged. A reserve of 0 makes the pool one shared pool again.

The default reserve of 512 entries (``NUM_DESC / 32``, 64 in the reduced
build) holds 64 express copies for each of the eight network ports. An
express queue that is served at its line rate holds a handful of frames, and
64 covers a burst of 64 minimum-size frames into one egress, so a storm of
preemptable copies can fill the rest of the pool (16,312 - 512 = 15,800
entries) without dropping an express copy. Software that runs longer express
bursts should raise it. The frame and cell thresholds of the preemptable
classes still limit each queue on its own.

The queue manager links one copy per cycle, so
multicast is limited to one queued copy per cycle for the whole switch, and a
longer burst fills the commit FIFOs and is dropped at receive
(``RX_DROP_COMMIT_FULL``).

Commit serves the express contexts first, so such a burst of preemptable
frames does not hold up express frames. Commit takes an express frame
whenever one is ready (round-robin over the express contexts), and a
preemptable frame only when no express frame is ready and the preemptable
frames already taken but not yet enqueued or discarded have fewer than 16
copies in all (counted over their destination ports). The count is
registered, so a frame's copies count from the cycle after it is taken. They
stop counting in the cycle after its enqueue handshake, whatever the answer,
or in the cycle of its retire pulse for a frame discarded without an
enqueue. An express frame then waits at commit for at most 24 preemptable
copies plus the express frames ahead of it. For example, with ports 4 to 7 sending preemptable broadcast of
64 octets at 10 Gb/s and ports 0 to 3 sending express unicast at 25 Gb/s,
express frames must see no drop and leave at their full rate, while the
preemptable contexts drop the frames that don't fit. The preemptable group has no guaranteed share, because any share
would be taken from express frames, but express unicast alone can't keep
commit busy in every cycle.

Transmission
------------

Each class of a port is express (``PORT_PREEMPT`` bit clear) or preemptable.
Express classes leave on side 0 and preemptable classes on side 1. A change of
``PORT_PREEMPT`` takes effect at the class's next frame boundary, and a frame
in progress finishes on its side. Each side sends the highest eligible class
first (class 7 is highest).

A frame is selected in the cycle its side decides to send it, and it starts
in the cycle its first beat is offered (``tvalid`` rises). With the sink ready
the first beat is offered 4 cycles after selection. A frame of a class is
eligible when all of these hold:

* it is at the head of its queue with its first cells staged in the
  transmit adapter,
* the class's transmission gate is open in that cycle,
* it passes length-aware gating, when that applies to its side,
* the class's credit is zero or more, when the class is shaped,
* no frame of the same class is still being sent on the other side,
* for the preemptable side, ``hold_req_o`` is low,
* while preemption is inactive, the other side has no frame on the wire
  and, for the preemptable side, express does not go first (see Preemption
  inactive).

A frame is on the wire from the cycle its first beat is offered to the
handshake of its last beat, both cycles included, and in flight from its
selection to that handshake.

Gates and hold
~~~~~~~~~~~~~~

The gate engine gives each network port a gate state (``bj_port_gate_t``)
in every cycle: ``open[c]`` per class, ``ttc[c]``, the time in ns until the
class's gate closes (0 while closed, 0xFFFFFFFF when no close is ahead), and
``hold`` from the schedule. The management port's gates are always open, with
``ttc`` 0xFFFFFFFF and no schedule hold.

``hold_req_o`` is the OR of ``PORT_CTRL.SW_HOLD``, delayed by one cycle after
the register write takes effect, and the schedule's ``hold`` of the same
cycle, so the schedule's hold edges reach ``hold_req_o`` in the cycle they
happen. While ``hold_req_o`` is high the preemptable side starts no frame,
whatever the source of the hold. A preemptable frame selected just before the
hold rose keeps its first beat back until ``hold_req_o`` falls. A frame
already on the preemptable side goes on, because cutting it is the MAC merge
sublayer's job.

The first beat of a frame, on either side, is offered only in a cycle in
which the gate of its class is open and, when length-aware gating applies to
its side in that cycle, the frame fits. For a frame selected in cycle ``s``,
the check at its selection stands in cycles ``s + 1`` to ``s + 4``, which the
check's 32 ns allow for. From cycle ``s + 5`` on, the port checks the frame
again in every cycle, with its own wire time ``W`` and the ``ttc`` of its class
as presented 3 cycles earlier:

``W + 10 <= ttc[c]``, with ``ttc[c]`` as presented in cycle ``t - 3``.

The 10 ns cover the 3 cycles of that check, so a first beat offered in cycle
``t`` ends on the wire by the close. A first beat kept back past ``s + 4``, by
a hold, a closed gate, preemption going inactive, the other side's frame or a
slow fetch, therefore waits until its frame fits a window, and it is offered
in the first cycle in which the gate is open, the hold is low, the frame fits
and, with preemption inactive, the other side lets it go (see Preemption
inactive). Once shown, a beat stays until it is taken.

Length-aware gating
~~~~~~~~~~~~~~~~~~~

The sent length ``L'`` of a frame follows from its descriptor length ``L``
and its egress edit: ``L + 4`` for a pushed tag, ``max(L - 4, 64)`` for a
popped tag and ``L`` otherwise. A descriptor with ``L`` 0 (length unknown)
counts as ``L'`` = 9,216 whatever its edit. The wire time of the frame at the
port speed ``R`` (1, 2.5, 10 or 25 Gb/s from ``PORT_CTRL.SPEED``) counts
preamble and inter-frame gap, and is rounded up to whole nanoseconds:

``W = ceil((L' + 20) * 8 / R)`` ns

A frame of class ``c`` that is subject to length-aware gating is eligible in
cycle ``t`` only when

``W + 32 <= ttc[c]``, with ``ttc[c]`` as presented to the port in cycle ``t - 3``.

The 32 ns cover the 3 cycles of the pipelined check and the 4 cycles from
selection to the first beat (21.9 ns at 3.125 ns per cycle), with the rest as
margin for a first beat that follows the last beat of the frame before. The
wire is modelled as starting the frame with its first beat. A MAC's own delay
from the first beat to the first octet on the line is the MAC's to absorb.
``ttc`` of 0xFFFFFFFF always passes, and ``ttc`` of 0 always fails. So a
class under length-aware gating starts no frame in the first 3 cycles after
its gate opens.

For example, a 1,518-octet frame at 10 Gb/s has ``W`` = ceil(1538 x 0.8) =
1,231 ns and needs ``ttc`` of 1,263 ns or more. At 25 Gb/s a 64-octet frame has
``W`` = ceil(84 x 0.32) = 27 ns and needs 59 ns.

The express side always applies length-aware gating. The preemptable side
applies it only while preemption is inactive, because otherwise the MAC merge
sublayer preempts the frame at the next hold.

Preemption inactive
~~~~~~~~~~~~~~~~~~~

``preempt_active_i`` is sampled one cycle late. While the sampled value is
low, the two sides of the port are one transmitter. A frame is on the wire
from the cycle its first beat is offered to the handshake of its last beat.
A side selects a frame, and offers a first beat, only in a cycle in which the
other side has no frame on the wire, so the earliest is the cycle after the
other side's last beat handshake. The length check of a selection is made in
that cycle like any other.

Express goes first. The preemptable side neither selects nor offers a first
beat while the express side is idle with a frame eligible but for the
preemptable frame on the wire, or has a selected frame whose first beat is
not kept back by its gate or its length check. A selected frame of either
side whose first beat is kept back, by a hold, a closed gate or the length
check, does not hold the transmitter. The other side selects and sends its
own frames meanwhile, and the kept-back first beat waits while they are on
the wire.

A frame that started while preemption was active can still be on the wire
when the status falls. The other side's first beat then waits for its last
beat.

Credit-based shaper
~~~~~~~~~~~~~~~~~~~

Any class of any port can be shaped by the credit-based shaper of IEEE 802.1Q
(clause 8.6.8.2 and Annex L). It is enabled by ``cbs_enable[c]`` of the port
and runs at ``idle_slope[c]``, given in kb/s. The send slope is the idle slope
less the port rate from ``PORT_CTRL.SPEED`` (1,000,000, 2,500,000,
10,000,000 or 25,000,000 kb/s). A shaped class is eligible while its credit
is zero or more.

Credit is counted in units of 1/320,000 bit, so one cycle at an idle slope of
1 kb/s earns exactly one unit, and a frame costs
``(L' + 20) * 8 * 320,000`` units. The credit is a 40-bit two's complement
number that saturates at -(2^39 - 1) and 2^39 - 1 units (about 1.72 Mbit
either way). It is 0 after reset and while ``cbs_enable[c]`` is clear. In
every cycle, for a shaped class:

.. list-table::
   :header-rows: 1

   * - Condition in the cycle
     - Credit change
   * - The class has no frame waiting, none in flight, and its credit is
       above 0
     - Set to 0
   * - Otherwise, the gate of the class is open and the class has a frame
       waiting, a frame in flight, or credit below 0
     - Plus ``idle_slope[c]`` units
   * - A frame of the class was selected
     - Minus the frame's cost

A frame is waiting when the queue of the class is not empty or a frame of the
class has been taken from the queue into the port and not yet selected. The
credit register applies each row one cycle after the cycle in which its
condition holds. Charging the whole cost at the
selection while the idle slope keeps running during the frame gives the
same credit as the send slope over the wire time, once the frame has left the
wire. So the send slope never appears in the arithmetic, and a change of port
speed needs no rescaling of the credit. It changes only the wire time of the
following frames. While the gate is closed the credit does not grow, positive
or negative. An idle slope above the port rate is not checked.

The shaped rate follows the idle slope. While a shaped class is backlogged,
its gate stays open and no higher class sends, the wire bits
``(L' + 20) * 8`` of its frames selected in any window of at least 64,000
cycles (200 us) differ from ``idle_slope`` x the window length by at most one
frame of the class plus one cycle of idle slope, provided the port can carry the idle slope. Higher
classes keep strict priority over a shaped class, and lower classes send
while it has negative credit.

Transmit statistics
~~~~~~~~~~~~~~~~~~~

Each side reports every frame it sends in the cycle after its last beat's
handshake, with the octets sent (the sum of ``tkeep`` bits over the frame,
FCS included), its cast from the destination address (broadcast when all ones,
multicast when the first octet's bit 0 is set, unicast otherwise), its class
and its error flag (``tuser`` on its last beat). The ``TX_FRAMES`` counters
count these events.

Egress timestamps
~~~~~~~~~~~~~~~~~

For every frame whose descriptor asks for a timestamp (host frames sent with
``ts_req``), a network port captures the time counter's value (48-bit
seconds and 32-bit nanoseconds, without the fraction) in the cycle the frame's
first beat is offered. The port then reports the frame's ``ts_tag`` and that
time, one or two cycles later. When both sides of a port start such a frame
in the same cycle, the express side's report goes first. The fixed delay
between the first beat being offered and the first octet on the line belongs
to the MAC and is not included. Port 8 reports no egress timestamps.

Prefetch and express delay
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each port takes up to two frames of every class out of their queue before it
sends them and stages their first cells (the count for the port's speed given
under Stream format), so that short frames can follow each other at line rate
and a long frame does not run dry while its first read waits. Such frames no
longer count in ``QUEUE_FRAMES``, and a cell's admission charge is released
once every copy has read it, which for the staged cells can be before the
frame is sent. A stalled egress therefore holds two frames of each class
outside its queues.

A frame becomes eligible only once its cells are staged. Staging reads go
through the side's read lane in bank order. The first one waits at most one
turn (22 cycles) and its row 3 more cycles. Each later staged cell is named
by the row two before it, whose pointer reaches the staging block about 5
cycles after that row's grant, by which time the lane has usually passed the
cell's bank, so the read waits for the next turn. Five staged cells at
25 Gb/s can therefore take about three turns and the RAM, some 75 cycles
after the pop, and more when the side's own frame reads or, for express
heads, a preemptable frame's reads take the same banks. This wait ends
before eligibility and is not part of the express delay below.

``exp_eligible_o`` is high while an express frame is eligible by the rules
above and the express side is idle, and stays high until the frame's first
beat is offered. The first beat of a stored frame is offered within 8 cycles
of the first cycle of eligibility, whatever the preemptable side is doing,
unless its gate closes in that time or preemption is inactive while a
preemptable frame is on the wire (see Preemption inactive). A cut-through
frame's first beat also waits for the lead of its ingress (see Cut-through),
so the bound does not apply to it.

Cut-through
-----------

A frame that arrives on the express context of a network port can be sent
before it has been received in full. Commit decides this when the frame's
forwarding result arrives, enqueues every copy with length zero right away,
and claims the express side of every egress port it uses. The transmit side
then reads the frame while it is still being written, taking its beats from a
stream that the receive context replays for the claim, and from the banks
where the stream can't serve. Every other frame is stored and forwarded as
before.

Decision
~~~~~~~~

A forwarding result that reaches commit in cycle ``t`` is registered, and the
decision is made in cycle ``t + 1``. The frame cuts through when all of these
hold in that cycle, with ``i`` its ingress port, ``c`` its queue class and
``e`` any port of its destination set:

* it was received on side 0 (express) of a network port, and ``e`` is a
  network port (a copy to port 8 makes the whole frame store and forward),
* the result has no drop cause and a destination set that is not empty,
* ``PORT_CTRL.CT_ENABLE`` is set on ``i`` and on every ``e``,
* ``PORT_PREEMPT[c]`` is clear on every ``e`` (the class is express there),
* the result asks for no flow meter (``meter_en`` clear, see "Flow meters"),
* when the result names a stream filter (``psfp`` set), the filter has
  ``BLOCK_OVERSIZE`` and ``BLOCKED`` clear, and its stream gate has
  ``GATE_OCTET_MAX`` 0, ``CLOSE_ON_INVALID_RX`` clear, and both bits of
  ``GATE_STATUS`` clear,
* no earlier frame of the context awaits commit, which means commit's own
  pending count of the context (``pending_o``) is 0,
* ``PORT_CTRL.SPEED`` of every ``e`` is no higher than that of ``i``,
* the express side of every ``e`` is idle, which means its ``ct_idle`` bit
  from the transmit port is set and commit has enqueued no copy of an
  express class of ``e`` to ``e`` in the last 16 cycles (copies of classes
  with ``PORT_PREEMPT`` set at ``e`` go to the preemptable side and do not
  count),
* the gate of class ``c`` at every ``e`` stays open long enough for a
  9,216-octet frame: ``W + 128 <= ttc[c]``, with ``W`` the wire time of
  "Length-aware gating" for ``L'`` = 9,216 and ``ttc[c]`` as presented to
  commit in cycle ``t``,
* no enqueue request, stored or cut-through, is waiting for the queue
  manager from an earlier cycle,
* the ring of ``i`` still holds the frame's first beat: in cycle ``t + 1``
  the progress record of ``i`` does not show this frame (same ``tag``) with
  ``beats`` above ``CT_CLAIM_MAX_BEATS`` (48).

The wire times are fixed per speed:

.. list-table::
   :header-rows: 1

   * - Egress speed
     - ``W`` for 9,216 octets
     - ``ttc[c]`` needed
   * - 1 Gb/s
     - 73,888 ns
     - 74,016 ns
   * - 2.5 Gb/s
     - 29,556 ns
     - 29,684 ns
   * - 10 Gb/s
     - 7,389 ns
     - 7,517 ns
   * - 25 Gb/s
     - 2,956 ns
     - 3,084 ns

The 128 ns (41 cycles) cover the time from the decision to the transmit
side's own length check of the copy, whose descriptor length of 0 counts as
9,216 octets. A frame that fails any condition is stored and forwarded in
the usual way, and no condition is looked at again later.

The result of an express header reaches commit ``FWD_LAT`` (8) cycles after
the header's handshake with forwarding. An express header reaches the
header arbiter one cycle after the second beat, its handshake comes one
cycle later at the earliest, and it waits there at most 13 cycles (10 while
no preemptable header waits). A VLAN table write also skips one header grant.
So the decision comes 11 to 23 cycles after the second beat's handshake when
no table command intervenes. A frame cut through keeps its
context's pending count up until its end record has retired it, so a frame
right behind it on the same context is stored when its own decision comes
first. The pending count of a stored frame drops at the earliest 17 cycles
after its last beat's handshake: 3 to the last cell's grant, 1 for the end
record, 1 for the context FIFO, 8 of policing, 1 for the verdict FIFO, 1 to
the frame register, 1 to the queue manager's answer and 1 for the count
register. For a frame with an accepted copy it falls only when the queue
manager reports the frame's last accepted copy linked (``link_done``, one
cycle after the link), so it stays up while the frame waits behind a busy
linker. A discard, a refusal by every queue and the end record of a
cut-through frame lower the count at their outcome.

PSFP polices a cut-through frame at its end record like any other frame, and
its counters count the frame by that verdict. The verdict does not stop the
frame, which is already on its way, so we only let a frame cut through when
the only discard left for it at the end record is ``MAX_SDU``. A stream gate
that is closed at the header already gives the result a drop cause, and a
frame over the filter's ``MAX_SDU`` is stomped by the transmit side (see
below). Meters, octet limits, the closures on invalid frames and octets, and
the block after an oversize frame are all decided at the end record, so a
frame whose filter or gate uses any of them is stored and forwarded. The
filter and gate flags that commit sees are registered copies, one cycle
behind the table write or closure that changes them, and a write in the
decision window is not checked.

A frame that fails only the last condition is counted in ``CT_LATE_COUNT``.
The ring keeps 64 beats, and the 16 beats of margin cover the beats that
arrive between the decision and the start of the replay. A record that
already shows the context's next frame means the frame has ended, and it
cuts through as before. At line rate a decision is never late. At 25 Gb/s
the decision comes at most 23 cycles after the second beat's handshake,
when the frame has about 16 beats. A test can make a
decision late only by delivering beats faster than the line rate while the
header is held back. For example, the receive MAC can send a burst of
short frames on the express context followed by a long frame, all at one
beat per cycle, so that the long frame's header waits in the context's
header FIFO behind the earlier headers, while all other contexts keep the
header arbiter busy. Commit itself never delays a decision, because the
result is registered and decided in the next cycle whatever the frame
register is doing.

The 16-cycle guard covers what ``ct_idle`` can't see yet: a copy enqueued
just before, which reaches the head of its queue two cycles after the
handshake (up to nine cycles later for the last copy of a broadcast) and is
seen in the registered idle bit one cycle after that.

The pending count of the context is also what keeps a cut-through frame
behind every earlier frame of its context (see "Ordering"). An earlier frame
is either still in commit or in the linker, which fails the pending
condition, or in a queue or staged at the egress, which fails the idle
condition.

Enqueue and claims
~~~~~~~~~~~~~~~~~~

A frame that cuts through is enqueued in the decision cycle ``t + 1``,
ahead of any stored frame. The queue manager takes a cut-through frame in
the cycle it is offered, even while it is still linking the copies of an
earlier multicast frame, and writes every copy straight into the head cache
of its empty queue in that cycle (the linker waits for one cycle). The
descriptor carries ``cut`` = 1, ``len`` = 0, ``cells`` = 0, ``head`` the
frame's head cell (from the header record), ``second`` 0, and the other
fields as for a stored frame. The usual queue thresholds apply, with 0 cells.
A copy whose queue is not empty is refused like a tail drop. This can only
happen after a change of ``PORT_PREEMPT`` in the decision window, which is
otherwise not checked. A cut-through copy holds no descriptor entry, so it
does not lower ``FREE_DESC``.

In cycle ``t + 2``, together with the queue manager's answer, commit pulses
``ct_claim[e]`` (``bj_ct_claim_t``) for every port ``e`` whose copy was
accepted, and the copy is at the head of its queue in the same cycle. The claim carries the ingress port, the frame's tag and the frame's
``max_sdu`` (0 for no limit). A refused copy is never claimed. From the
claim until the editor has taken the claimed frame's last beat from the
cut-through reader, the port's express side starts no other frame, and it
selects the claimed frame as soon as that frame reaches the head of its
queue. A stored express frame can start right after that last beat, like any
frame behind another on the side, while the reader still issues the read
requests that free the frame's last cells. Commit counts a port as busy from the
decision cycle on (through the 16-cycle guard), so two frames never cut
through to one port together, and a stored frame can't start on a claimed
side because the side was idle with empty queues at the decision. Copies of
a multicast or broadcast frame cut through together, each port claimed.

``ct_idle[e]`` from transmit port ``e`` is set while the port's express side
has no frame in flight or staged, all the queues of its express classes are
empty, and the cut-through reader is free, which it is once the last cell of
its frame has been read. It is registered on the transmit side.

Progress record, ring and stream
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The express context of each network port drives a progress record
(``bj_ct_prog_t``, whose one field ``count`` is a ``bj_ct_count_t``) in every
cycle, for the last frame it started to store:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``active``
     - A frame is shown. Set at the first frame stored after reset
   * - ``tag``
     - The shown frame's tag, as in its header record, from its first beat
       until the first beat of the context's next stored frame
   * - ``beats``
     - Beats of the frame stored so far (a frame cut short stops at its
       closing cell)
   * - ``cells``
     - Cells of the frame whose bank write has been granted
   * - ``done``
     - The frame has ended, and ``beats`` and ``err`` are final
   * - ``err``
     - With ``done``, the frame must leave stomped
   * - ``settled``
     - Every cell of every frame before the shown one has been written
       (of every frame, while ``active`` is clear)

Cell ``k`` holds beats ``4k`` to ``4k + 3``. The record is registered, so a
beat accepted in cycle ``u`` shows in ``beats`` in cycle ``u + 1``, and a cell
write granted in cycle ``u`` shows in ``cells`` (or in ``settled``, for an
earlier frame) in cycle ``u + 1``. A read of a cell requested from that cycle
on is ordered after its write. A context holds at most two closed cells that
are not written. A frame dropped at its first beat leaves the record alone.
The next frame can start while the last cell of the frame before still waits
for its write, and a reader of that earlier frame then waits for
``settled``.

``done`` is set once the frame's error outcome is known. For a frame that
ends normally this is two cycles after its last beat, when the FCS check is
done, so ``done`` shows three cycles after the last beat's handshake, with
``err`` set for ``tuser``, a runt or an FCS error. A frame cut short as
oversize or because the buffer ran out shows ``done`` and ``err`` in the
cycle after the cut. With ``done`` set, the frame's last beat is beat
``beats - 1``. A runt that cut through ends at its head cell, which is always
written flagged last and in error. The next frame of the context starts in a
cell of its own.

Besides the record, every beat the context stores goes into its ring, a RAM
of ``CT_RING_BEATS`` (64) beats filled in the order of storing, across frame
boundaries, each beat with the cell it is written to. Nothing outside the
context reads the ring. Readers get the beats from the context's cut-through
stream (``bj_ct_stream_t``), which the context drives in every cycle:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``valid``
     - A beat is carried in this cycle
   * - ``tag``
     - Tag of the claimed frame the beat belongs to
   * - ``index``
     - Beat number within the frame, from 0
   * - ``beat.beat``
     - The beat as received. ``last`` is set on the frame's final stored
       beat, which for a frame cut short is the beat that closes its last
       cell. ``err`` is the beat's ``tuser``, or set on the closing beat of a
       frame cut short
   * - ``beat.addr``
     - The cell the beat is written to

The stream has no ready. The FCS outcome is not in the stream, because it is
known only after the last beat, and a reader takes it from ``done`` and
``err`` in the record.

Replay
^^^^^^

A claim names its ingress port (``ct_claim[e].ingress``), and the context of
ingress ``i`` sees a replay request in every cycle in which any
``ct_claim[e]`` pulses with ``ingress`` = ``i``. All copies of a frame are
claimed in the same cycle, so one replay serves every reader of the frame.
A request in cycle ``c`` starts a replay when its tag is the ``tag`` of the
frame the context shows at that time and at most 62 beats of that frame have
been stored by the end of cycle ``c - 1``. The stream then carries:

* beat 0 in cycle ``c + 2``,
* beat ``n + 1`` one cycle after beat ``n`` or one cycle after its own
  handshake at the ingress, whichever is later.

So the replay sends one beat per cycle until it has caught up with the
ingress, and from then on each beat one cycle after it is accepted. It ends
with the beat flagged ``last``, and every beat of the frame is carried
exactly once, in order. For example, a frame claimed with 20 beats stored at
25 Gb/s (a beat every 1.64 cycles) is carried at one beat per cycle and
catches up after about 33 cycles.

A request that comes while an earlier frame of the context is still being
replayed waits, and its replay starts with beat 0 in the cycle after the
earlier frame's last beat is carried, so frames replay in the order they were
stored. Up to two requests wait. A request that finds two waiting, one whose
tag is not the shown frame's (the frame has ended and the next has started),
and one that finds 63 or more beats stored, starts no replay. The claimed
readers then take every beat of that frame from the banks. A reset clears the
replay and the waiting requests, and the stream carries nothing until the
next claim.

Commit refuses to cut a frame through when ``beats`` of its record exceeds
``CT_CLAIM_MAX_BEATS`` (48) at the decision, and a claim follows the decision
by one or two cycles. The context stores at most one beat per cycle, and the
record is one cycle behind, so at most 48 + 3 = 51 beats are stored when a
claim arrives. A claimed frame therefore always starts its replay with beat 0
still in the ring. From then on the replay falls no further behind the
ingress, because it sends one beat per cycle while it is behind and the
ingress stores at most one, so no beat is overwritten before it is carried.
A frame that waits behind another replay lies later in the ring than the
replay's position, so the same holds for it.

Freeing
~~~~~~~

Every cell of a cut-through copy is released exactly once, after the
progress counters show it written. The reader issues one read request for
every cell of the frame, in order and up to the cell flagged last, through
the express read stream of its port with the copy's ``fanout`` (see
"Reading from the banks" below for when each is issued). The read both
returns the row and counts the copy in the cell's read count. Where the
cell's beats have already gone out of the reader's window, the row is
dropped, and the read served only as the release. Since the count update
comes after the cell's write, the cell is freed when its last copy has read
it, whichever way its beats were sent. A runt ends at its head cell, which
is the only cell it wrote, so it releases that one cell.

The frame's end record still goes through commit in order with the other
frames of its context. For a cut-through frame commit enqueues nothing at
that point. It requests source learning when the frame is good and at least
one copy was accepted, discards the frame's cells when every copy was
refused, and retires the frame. A frame that turns out bad after its copies
were enqueued is not discarded, because its copies read and free every cell.

Commit counts a cut-through frame once, with the queue manager's answer to
its enqueue: ``COMMIT_COUNT[0]`` when at least one copy was accepted,
``COMMIT_COUNT[QUEUE]`` when none was. Its end record adds no count, so a
cut-through frame that ends in error is counted in ``RX_ERR_*`` at receive
and as enqueued at commit.

Latency
~~~~~~~

The cut-through latency is counted from the handshake of a frame's first
beat at the ingress to the cycle the first beat of its copy is offered at the
egress. The target is 64 cycles at every allowed speed pair (25 to 25, 25 to
10, 10 to 10, 2.5 to 2.5, 1 to 1 Gb/s and every pair with a slower egress),
with other traffic present. The header can only go out with the second beat,
which at the ingress line rate comes this much later than the first:

.. list-table::
   :header-rows: 1

   * - Ingress speed
     - Second beat after the first
   * - 25 Gb/s
     - 1.6 cycles
   * - 10 Gb/s
     - 4.1 cycles
   * - 2.5 Gb/s
     - 16.4 cycles
   * - 1 Gb/s
     - 41 cycles

From the second beat, the header takes one cycle into its FIFO, at least one
more to its handshake with forwarding because the header arbiter's grant is
registered, and then the forwarding latency of 8 cycles to its result.
Commit decides one cycle later and enqueues in the same cycle, and
the copy is at the head of its queue, and the port claimed, one cycle after
that. The transmit side then waits for its lead (see "Claim and start"
below) and offers the first beat 4 cycles after selection. At 1 to 1 Gb/s
the lead is one beat, so the budget is set by the path alone. The table
gives the cycle of each step for a header that finds the arbiter free and
for the worst case, in which every express and every preemptable header
arrives at once and this one is served last. While a preemptable header
waits, the header arbiter gives the preemptable group one grant after every
two express grants, so the header waits 13 cycles, for eight express and
four preemptable grants and then its own.

.. list-table::
   :header-rows: 1

   * - Step
     - Arbiter free
     - Worst case
   * - Second beat at the ingress
     - 41
     - 41
   * - Header in its FIFO
     - 42
     - 42
   * - Header handshake
     - 43
     - 55
   * - Forwarding result at commit
     - 51
     - 63
   * - Decision, enqueue handshake and head-cache write
     - 52
     - 64
   * - Copy at the head of its queue, claim
     - 53
     - 65
   * - Pop into the staged entry
     - 54
     - 66
   * - Selection
     - 55
     - 67
   * - First beat offered, 4 cycles through the editor
     - 59
     - 71

A cut-through entry is selected in the cycle after it is popped, because
its length-aware check always counts 9,216 octets and runs in a lane of its
own that never goes stale (a stored entry waits 3 cycles for its own
length). The table counts nominal steps only, and the top-level tests have
measured up to 4 cycles more than the nominal figure. The worst case is 7
cycles over the target of 64, and the target is met only while the header
waits at most 6 cycles in the arbiter. The arbiter can't close that gap on
its own. It takes one header a cycle, so when the express headers of all
eight network ports arrive together the last of them is taken at least 7
cycles after the first in any order, and its first beat comes at cycle 66
at best. The target holds in that case only with a shorter path from the
handshake to the first beat.

Changing CT_ENABLE
~~~~~~~~~~~~~~~~~~

A change of ``CT_ENABLE`` applies to the decisions that follow. A frame whose
record has moved on by the time it is read is read from the banks.

Transmit side
~~~~~~~~~~~~~

A cut-through copy reaches a network port as a claim (``ct_claim_i``) and,
a few cycles later, as an express descriptor with ``desc.cut`` set,
``desc.len`` 0 and ``desc.cells`` 0. From the claim on, the port's cut-through
reader follows the progress record and the stream of the ingress context
named by the claim (``ct_prog_i[claim.ingress]`` and
``ct_stream_i[claim.ingress]``), and the descriptor's ``port_of(desc.stream)``
and ``desc.tag`` must name the same frame. The reader takes the frame's beats
in order, each beat ``n`` from one of two places:

* its own window, which keeps the beats of the claimed frame that the stream
  carries (see "Window" below),
* the cell that holds it (cell ``n / 4``), once that cell is written and its
  row has been read back from the banks.

Either source gives the same octets, so a frame can change source at any
beat, and the window goes first. When neither has beat ``n`` the reader
waits. A beat from the window that is flagged ``last`` is passed on once the
record shows ``done`` for the frame, because only then is its error known. If
the record moves on to the context's next frame first, that beat is taken
from its row, whose ``err`` is final.

Window
^^^^^^

Each reader has a window RAM of ``CT_WINDOW_BEATS`` (64) beats. The stream of
the claimed ingress passes through one 8-to-1 multiplexer into a register, so
a stream beat of cycle ``v`` reaches the window in cycle ``v + 1``. The window
takes the beats whose ``tag`` is the claim's, in order from beat 0, while it
holds fewer than 64 beats not yet read out of it. While the window is empty a
beat skips the RAM and passes straight on, so at equal speeds the first beats
lose no cycle to it. The first beat that the window can't take (the window is
full, or a beat is missing) stops the window for the rest of the frame. That
beat and every later one come from the banks, while the beats already in the
window are sent as usual.

At equal speeds the reader sends as fast as the ingress stores, so a frame
passes wholly through the window and its rows are read only to release the
cells. A slower egress fills the window during a long frame and then falls
back to the banks. For example, a 1,518-octet frame from 25 Gb/s to 1 Gb/s
takes roughly its first 70 beats from the window and the rest from rows. The reader
reaches the first beat from the banks only after sending the 64 beats before
it, which takes at least 262 cycles at 10 Gb/s egress, so that cell has long
been written and can be read in time.

A claim that the context doesn't replay (see "Replay") sends nothing into
the window, and the whole frame comes from the banks.

Claim and start
^^^^^^^^^^^^^^^

A claim makes the express side of the port claimed from the claim's cycle
until the claimed frame's last beat has been taken by the editor. While the
side is claimed it starts no other frame,
and it selects the claimed frame as soon as it is the front entry of its
class and eligible by the rules of section "Transmission". The claimed
frame's descriptor is staged at once, because its cells are not read ahead.
Commit must not claim a side that is not idle (see ``ct_idle_o`` below), and
it claims only copies the queue manager accepts.

The first beat of a cut-through frame is offered once the ingress context has
received the following number of beats of the frame, or the whole frame. The
figure depends on the egress speed only.

.. list-table::
   :header-rows: 1

   * - Egress speed
     - Beats received before the first beat is offered
   * - 25 Gb/s
     - 27
   * - 10 Gb/s
     - 11
   * - 2.5 Gb/s
     - 3
   * - 1 Gb/s
     - 1

This lead keeps a frame from running dry when the ingress context stops
taking beats for a while. A cell write can wait 49 cycles, and the context
keeps taking beats into its second cell buffer for four beats of that wait,
so with the 2-cycle check the ingress can stand still for at most
``51 - 4 * r_in`` cycles, where ``r_in`` is the ingress time per beat
(1.64, 4.10, 16.4 and 41.0 cycles at 25, 10, 2.5 and 1 Gb/s). A reader that
starts ``k`` beats behind and sends one beat every ``r_out`` cycles rides out
that pause when ``k * r_out - r_in`` is at least the pause. The table takes
the fastest ingress for each egress speed, which gives the longest pause
(42.4 cycles). For example at 25 Gb/s to 25 Gb/s ``k`` = 27 gives 42.6, and
at 25 to 10 Gb/s ``k`` = 11 gives 43.5. At 1 Gb/s egress one beat is enough
although the formula asks for 1.1, because a pause starts only after the
context has taken the eight beats of two cells, and by then a 1 Gb/s reader
has sent at most one of them. After a pause the MAC's receive FIFO delivers one beat
per cycle, so the ingress regains its lead faster than the reader spends it.

The first beat also waits until a few beats are at hand, in the window or in
rows already read back: 8, 4, 2 and 1 beats at 25, 10, 2.5 and 1 Gb/s
egress, or the rest of the frame. This only delays a frame whose first beats
must come from the banks, which gives its reads a head start over the wire.

With the beats at hand, the first beat is offered about 7 cycles after the
copy reaches the head of its queue: the pop, the selection in the next
cycle, and 4 cycles through the editor. A cut-through entry does not wait for
the length-aware check of its own length, because it always counts 9,216
octets, which is checked continuously for every class. Beat 0 of the replay
reaches the reader 3 cycles after the claim, before the copy is selected, so
the stream adds no latency. The latency from the first beat in to the first
beat out is therefore the decision delay plus about 8 cycles, or the lead
where that is longer. The unit testbench, which claims 12 cycles after the
second beat and shows the copy at its queue head 3 cycles after the claim,
measures these worst figures with other frames of the context before and
after:

.. list-table::
   :header-rows: 1

   * - Ingress to egress
     - First beat in to first beat out
   * - 25 to 25 Gb/s
     - 49 cycles
   * - 10 to 10 Gb/s
     - 47 cycles
   * - 2.5 to 2.5 Gb/s
     - 39 cycles
   * - 1 to 1 Gb/s
     - 62 cycles

At 1 Gb/s the second beat alone comes 41 cycles after the first, so the
figure is the decision delay and the transmit share above. At 25 and 10 Gb/s
it is the lead (27 beats take 44 cycles to arrive at 25 Gb/s) and the
transmit share after it.

Reading from the banks
^^^^^^^^^^^^^^^^^^^^^^

The reader issues a read of every cell of the frame, in order, through the
express read stream of its port, with ``rd_req.fanout``, ``stream`` and
``aclass`` from the descriptor as for a stored copy. Cell 0 is
``desc.head``. The address of each later cell ``k`` is taken from the stream
(``beat.addr`` of beat ``4k``) or from ``next1`` of row ``k - 1``. A read of
cell ``c`` is issued only when its write has completed:

* while the record shows the frame, once ``cells > c``,
* after the record has moved on to a later frame or shows none, once
  ``settled`` is set, and only for cells that belong to the frame (cell 0,
  and a cell whose predecessor's row was not flagged ``last``).

Every read both returns the row and counts the copy in the cell's read count
(see "Freeing"). A row that comes back for beats already sent from the window
is dropped. The reader keeps at most four rows that are read but not yet
sent, which is 65 cycles of a 10 Gb/s egress and covers the 35-cycle read
wait with a read in flight.

The record must keep ``active`` and ``tag`` for a frame from its first beat
until the first beat of the context's next frame, with ``beats`` counting only
the beats that go into cells (a truncated frame stops at its closing cell).
``done`` and ``err`` must appear no later than the record in which ``beats``
first includes the last beat, or the reader waits for them before it passes
the last beat on. ``settled`` is set when every cell of every frame before the
one shown is written (every frame, when none is shown).

Stomping and FCS
^^^^^^^^^^^^^^^^

The transmit side always computes the FCS of a cut-through frame as it sends
it and replaces the received one. A cut-through frame is stomped when any of
these holds:

* the record shows ``err`` with ``done`` for the frame (receive error, FCS
  mismatch, runt, truncated, oversize),
* the frame's last row has ``err`` set, for a frame whose end came from the
  banks,
* the frame's length ``L`` (octets received, FCS included) is above the
  claim's ``max_sdu`` and ``max_sdu`` is not 0.

A stomped frame leaves with ``tuser`` set on its last beat, and its last four
octets are the complement of the FCS computed over the octets sent before
them, so it fails the FCS check at the next hop whatever it carried when it
arrived. A frame that is not stomped leaves with the computed FCS, which for
an unedited good frame equals the received one. A runt that cut through
leaves as received, ending at its head cell, and is stomped.

Egress edits apply to a cut-through frame as to a stored one, with the sent
length ``L'`` following from the ``L`` found at the end of the frame, except
that a runt whose tag is popped is not padded (its body is ``L - 8`` octets).
The FCS of an edited frame is the one computed over the edited octets,
complemented when the frame is stomped.

Idle
^^^^

``ct_idle_o[p]`` is high when the express side of port ``p`` carries no frame
(none selected, none in flight, none left in its output register), no
express class has a head in its queue or a popped frame in the port, no
claim is outstanding, and the cut-through reader has no read of its last
frame left to issue or to come back. It is registered, so it goes low one cycle after the
event that makes the side busy. The management port has no cut-through and
no ``ct_idle_o`` bit.

Ordering
--------

Frames of one class from one receive context leave each egress port in the
order they arrived. This holds for cut-through frames as well. Every frame leaves each egress port at most once. The
order between frames from different receive contexts, or of different
classes, is free.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - A register read and write handshaking in the same cycle, one address
     - The read returns the old value
   * - A table write and a header lookup within 8 cycles of it
     - The lookup sees the old or the new entry, never a mix
   * - Two table commands
     - Served one at a time in order. A write to ``TBL_CMD`` while ``BUSY``
       waits (its write response is held) until the previous command is done
   * - ``PORT_PREEMPT`` written while a frame of the class is in progress
     - The change applies at the class's next frame boundary
   * - ``SET`` and ``STEP`` in one ``TIME_CTRL`` write
     - ``SET`` applies and ``STEP`` is ignored
   * - ``CAPTURE`` with ``SET`` or ``STEP``
     - The capture sees the time before the change
   * - A counter read while the counter increments
     - The read returns the value before or after
   * - Frames from different contexts to one queue
     - Queued in commit order, which is free between contexts
   * - Two copies reading one cell in the same cycle
     - Served one after the other, in a free order

Time counter
------------

The time counter holds 48-bit seconds, 32-bit nanoseconds and a 16-bit
fraction of a nanosecond. It starts at zero after reset. Every cycle it adds
``TIME_INCR`` (nanoseconds and fraction) and carries nanoseconds at
1,000,000,000 into seconds. ``TIME_INCR`` resets to 3.125 ns.

Writing ``TIME_CTRL`` with ``CAPTURE`` copies the counter into the
``TIME_CAP_*`` registers. ``SET`` loads the ``TIME_SET_*`` value. ``STEP``
adds the ``TIME_STEP_*`` offset (subtracts it when ``NEG`` is set) on top of
the increment, in one cycle. Each takes effect two cycles after the write
handshake of ``TIME_CTRL``: the value captured is the counter in that cycle,
and the value shown in the following cycle is the set value, or the stepped
time. A new ``TIME_INCR`` is first added in the same step as a command would take
effect. A nanosecond field written with 1,000,000,000 or more is refused with
SLVERR and keeps its value. Status registers (``FREE_CELLS``, ``CTX_USED`` and
the like) show live values and have no reset value of their own.

The counter is part of the gate engine. While a gate list runs or has a change
pending, a ``STEP`` is armed and applied later, and a ``SET`` stops the running
lists (see "Offset step" below).

Scheduled traffic
-----------------

The gate engine runs one gate control list for each network port (0 to 7) and
one for each of the 64 stream gates. A port list has up to 256 entries, each
with an operation, eight gate states (bit c is the gate of class c, 1 open)
and an interval in nanoseconds. A stream gate list has up to 32 entries, each
with one gate state, an internal priority value (IPV) and an interval. The
gates of the management port (port 8) are always open and it has no list.

Every list has an admin copy, which software writes, and an operational copy,
which runs. Software writes the admin list through the table registers and the
admin parameters through the registers below, then sets ``CONFIG_CHANGE``.
The engine commits the admin list, computes the config change time and swaps
the lists at that time. The admin copy reads back unchanged after the swap.

Schedule
~~~~~~~~

A running list repeats every cycle time. Cycle k starts at the config change
time plus k times the cycle time. Entry 0 starts at the cycle start and every
entry starts when the one before it ends. An entry ends after its interval,
or at the end of the cycle if that is earlier, and entries that would start at
or after the end of the cycle are skipped. When the intervals add up to less
than the cycle time, the last entry lasts until the end of the cycle.

All times are compared with the time counter's value ``time_o`` (seconds and
nanoseconds, the fraction ignored). A change scheduled at time T shows on the
outputs in the first cycle whose ``time_o`` is at or after T. For example,
with a 3.125 ns increment, time_o reading 1,000.0 ns, 1,003.125 ns and
1,006.25 ns in three cycles, a change at 1,001 ns shows in the second cycle.
This holds for lists of 1 to 256 entries and for every entry that lasts at
least 32 cycles (100 ns at the reset increment). An entry shorter than that
can delay the next change by up to 32 cycles, because the engine finds and
fetches each entry while the one before it runs. That takes up to about 24
cycles for either kind of list, because every list shares its next-change
calculator with 15 other lists (the figure follows from the arbitration and
is not measured). The read of the new list's entry 0 after a change time is
set waits behind the walkers' reads, so it does not add to this figure. A
cycle start, a swap and the restart after a step land exactly even when they
come a few nanoseconds after an entry start. Later changes stay on their own
times, and no change is lost or repeated.

Config change
~~~~~~~~~~~~~

A write of ``GATE_CTRL`` with ``CONFIG_CHANGE`` set and ``ENABLE`` set (in the
same write or before) is accepted when the admin list is not locked (see
below), and ``GATE_STATUS.CONFIG_PENDING`` sets. The engine then latches the
admin parameters (list length, cycle time, cycle time extension, base time
and, for a port, the hold advance), so later writes to them do not affect this
change. The change is refused with ``GATE_STATUS.CONFIG_ERR`` and a
``config_err`` event, and nothing is scheduled, when the list length is 0 or
above the list size or the cycle time is 0. A ``CONFIG_CHANGE`` while the
admin list is locked (a change is pending or the admin copy is being
rewritten) is refused with SLVERR and the write changes nothing. A
``CONFIG_CHANGE`` with ``ENABLE`` 0 is ignored.

The config change time (CCT) is the admin base time when that is at or after
the current time plus ``GATE_SETUP_LEAD`` plus the list's hold advance (0 for
stream gates). Otherwise the base time rolls forward by whole admin cycle
times to the first cycle start at or after that sum. For example, with base
time 0, a 1,000 ns cycle, 2,048 ns setup lead, no hold advance and the change
computed at 10,500 ns, the CCT is 13,000 ns. The engine needs at most 25,000
cycles from the ``CONFIG_CHANGE`` write to the CCT being known
(``GATE_STATUS.SCHEDULED``). The setup lead must cover the last
part of that, which is at most 200 cycles, so ``GATE_SETUP_LEAD`` must be at
least 700 ns at the reset increment. A smaller value can make the change land
late.

At the CCT the new list starts at entry 0, ``GATE_STATUS.CONFIG_PENDING``
clears, the operational parameters take the committed values and the engine
pulses ``change_done``. The old list keeps running until then. Its cycle that
starts at S ends at the CCT instead of S plus its cycle time when the CCT is
earlier than S plus its cycle time plus its own operational cycle time
extension. The cycle is then cut short, or its last gate states last until the
CCT.

When no list was running, the gates show ``ADMIN_GATE_STATES`` (for a stream
gate, ``ADMIN_STATE``) from the accepted change until the CCT.

The admin list is locked from the accepted ``CONFIG_CHANGE`` until the swap is
done and the admin copy is rewritten, which takes at most 300 cycles after the
CCT for a port list. A stream gate list shares its RAM with 15 other lists
(stream gates 0 to 15, 16 to 31, and so on), so its copy takes about 100
cycles when it swaps alone and up to 1,100 cycles when all 16 lists of its
group swap at the same CCT. These two figures follow from the RAM arbitration
and are not measured. A table write to a locked list fails with ``ERR`` and
leaves the entry as it was. ``GATE_STATUS.ADMIN_LOCKED`` shows the lock. Reads of a locked list
work.

Clearing ``ENABLE`` stops the list at once: the port gates open and ``hold``
and every ``ttc`` go to their disabled values, a stream gate shows its
``ADMIN_STATE``, and a pending change is dropped without an event. A running
list is also stopped by a ``TIME_CTRL.SET``. That sets ``CONFIG_ERR``, pulses
``config_err`` and leaves the gates at the admin states with ``ENABLE`` still
set. Use ``STEP`` to move the time while lists run.

Hold and release
~~~~~~~~~~~~~~~~

For a port, ``hold`` follows the list's Set-And-Hold-MAC and
Set-And-Release-MAC entries. Hold is raised ``HOLD_ADVANCE`` ns before a
Set-And-Hold entry starts, and it drops when a Set-And-Release entry starts.
A SetGateStates entry leaves hold as it is. A release is ignored when a later
Set-And-Hold entry has already raised hold, that is when some Set-And-Hold
entry starts after the release and at most ``HOLD_ADVANCE`` after it (a hold
entry exactly ``HOLD_ADVANCE`` later keeps hold high). Hold edges
follow the same landing rule as gate changes. For example, with a 300 ns hold
advance and a list of Set-And-Release for 500 ns, then Set-And-Hold for 500 ns,
hold rises 200 ns into each cycle and drops at each cycle start.

At a swap, hold is set again from the new list: it is high after the CCT when
the new list's entry 0 is a Set-And-Hold entry or a Set-And-Hold entry of the
new list within ``HOLD_ADVANCE`` after the CCT has already raised it, and low
otherwise. A hold raised by the old list never lasts past the CCT.

The look-ahead switches lists at the CCT less the new hold advance. Before
that point it follows the old list as it will run, cut short or stretched at
the CCT, and after it the new list, so an old Set-And-Hold entry that the CCT
removes raises no hold. A Set-And-Hold entry of the new list always raises
hold at its start less the new advance. When the two advances differ, the
look-ahead cuts short or stretches the old list at the CCT plus the old
advance less the new advance instead. A larger old advance can then raise
hold for an old entry that the CCT removes, and a larger new advance can
leave an old Set-And-Hold entry that runs before the CCT without its hold. A
release is ignored while any hold raised this way is for an entry that the
main schedule has not reached yet. Until ``GATE_STATUS.SCHEDULED`` sets, the
CCT is not known and the look-ahead follows the old list's own cycles, so a
hold it raises then for an old entry that the CCT removes stays high until the
CCT.

Time to close
~~~~~~~~~~~~~

``ttc`` of class c is the time in ns from ``time_o`` of the cycle to the next
close of the class's gate, following the running list across entries and
cycles. It is 0 while the gate is closed and ``TTC_NEVER`` (0xFFFFFFFF) when
no close is scheduled: the gate is disabled, no list runs and none is pending,
or the class is open in every entry of the running list. A figure that does
not fit in 32 bits reads 0xFFFFFFFE. While a change is pending, ``ttc`` is the
smaller of the old list's figure and the time to the CCT plus the time from
the new list's entry 0 to its first close of the class. When no list was
running, the old figure is ``TTC_NEVER`` for a class open in
``ADMIN_GATE_STATES``, so ``ttc`` counts down to that first close. The rule
holds from the third cycle after ``GATE_STATUS.SCHEDULED`` sets. Before that
the CCT is not known and ``ttc`` follows the old list alone, so a frame
selected then may run past a close that the new list brings soon after the
CCT. ``GATE_SETUP_LEAD`` can be raised to keep such a frame clear of the
CCT. The restart that
follows a step counts as a pending change for this rule. When a cycle time
extension lengthens the old list's last cycle, ``ttc`` can be smaller than
the true figure for that cycle, because the old list's figure assumes that
its cycle ends at its own cycle time. ``ttc`` is never larger than the true
figure, so length-aware gating may hold a frame back in that cycle but never
lets one run past a close.

Offset step
~~~~~~~~~~~

When no list runs or is pending, ``STEP`` and ``SET`` keep the timing of the
time counter. When any list runs or has a change pending, a ``STEP`` is armed
instead (``GATE_ENGINE_STATUS.STEP_ARMED``). The engine computes every such
list's new cycle start and then applies the step to the counter and to every
list in the same cycle, at most 10,500 cycles after the ``TIME_CTRL`` write.
The time after that cycle is the time at application plus the increment plus
the step, as for an unarmed step. From then on each list runs its current
entries shifted by the step, so no gate change or hold edge is lost or made
twice, until its new cycle start. There it restarts at entry 0 without an
event, and hold is set again as at a swap. The new cycle start is found with
the roll-forward rule above, setup lead and hold advance included, from the
list's operational base time and cycle time, with the current time taken as
the time at arming plus the step plus 65,536 ns. The time at arming is the
counter's value in the cycle after the ``TIME_CTRL`` write handshake, one
cycle before the value that a ``CAPTURE`` in the same write would see. When a
change is pending, the pending base time and cycle time are used and the
change happens at the new cycle start. A ``STEP`` while another is armed is
dropped and pulses ``config_err``, and a ``SET`` drops an armed step. A
``CONFIG_CHANGE`` during an armed step is accepted and its CCT is computed
after the step is applied. A ``STEP`` must be written at least 10,500 cycles
plus the hold advance before the CCT of a pending change. A restart still
waiting from an earlier step counts as a pending change.

Lists
~~~~~

The lists are written and read through the table registers. Index bit 15
selects the operational copy, which is read-only. Other operations than read
and write fail with ``ERR``, as do an index past the lists, a write to the
operational copy, a write to a locked admin list and a port entry with
operation 3. A write returns zero data. Every entry is zero after reset, so
an admin list reads as SetGateStates entries with all gates closed and
interval 0 until it is written.

.. list-table:: Gate list entries
   :header-rows: 1

   * - Target
     - Index
     - Entry bits
   * - GCL (3)
     - [14:0] port x 256 + entry (port x 16 + entry in the reduced build),
       [15] operational copy
     - [31:0] interval in ns, [39:32] gate states, [41:40] operation
       (0 SetGateStates, 1 Set-And-Hold-MAC, 2 Set-And-Release-MAC)
   * - SGCL (4)
     - [14:0] gate x 32 + entry, [15] operational copy
     - [31:0] interval in ns, [32] open, [33] IPV valid, [36:34] IPV

Entries at or past the list length are kept but never run.

Gate outputs
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Port gates
     - Stream gate
   * - ``ENABLE`` 0
     - All open, ``hold`` 0, ``ttc`` ``TTC_NEVER``
     - ``ADMIN_STATE``
   * - ``ENABLE`` 1, no list running
     - ``ADMIN_GATE_STATES``, ``hold`` 0
     - ``ADMIN_STATE``
   * - List running
     - The current entry
     - The current entry

A stream gate's ``tick`` pulses for one cycle in the cycle its state comes
from a new entry: every entry start, including entry 0 of each cycle and the
first entry after a swap or after the restart that follows a step. Its
``open``, ``ipv_valid`` and ``ipv`` change in that cycle. The event outputs
pulse ``change_done`` for each swap of any list and ``config_err`` for each
refused change, each ``SET`` that stops lists and each dropped step. Swaps of
several lists in the same cycle give one pulse. Both go to management as
interrupt sources.

Gate registers
~~~~~~~~~~~~~~

Port p (0 to 7) has its gate registers at 0x2000 + 0x80 x p and stream gate g
(0 to 63) at 0x3000 + 0x40 x g. Offsets 0x00 to 0x38 are the same for both.
Both blocks answer within 16 cycles. Times are in ns, and a seconds field has
its upper 16 bits in the ``_SEC_HI`` register. An unlisted offset, offset
0x3C of a stream gate and the space from 0x2400 to 0x2FFF except the two
engine registers are unmapped.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``GATE_CTRL``
     - RW
     - 0
     - [0] ``ENABLE``, [1] ``CONFIG_CHANGE`` (write 1 to request, reads 0)
   * - 0x04
     - ``ADMIN_GATE_STATES`` (port), ``ADMIN_STATE`` (stream gate)
     - RW
     - 0xFF, 0x1
     - Port: [7:0]. Stream gate: [0] open, [1] IPV valid, [4:2] IPV
   * - 0x08
     - ``ADMIN_LIST_LENGTH``
     - RW
     - 0
     - [8:0] port, [5:0] stream gate
   * - 0x0C
     - ``ADMIN_CYCLE_TIME``
     - RW
     - 0
     -
   * - 0x10
     - ``ADMIN_CYCLE_EXT``
     - RW
     - 0
     -
   * - 0x14, 0x18, 0x1C
     - ``ADMIN_BASE_NS``, ``ADMIN_BASE_SEC_LO``, ``ADMIN_BASE_SEC_HI``
     - RW
     - 0
     - A nanosecond value of 1,000,000,000 or more is refused with SLVERR
   * - 0x20
     - ``GATE_STATUS``
     - RO, bit 2 W1C
     - 0
     - [0] ``CONFIG_PENDING``, [1] ``RUNNING``, [2] ``CONFIG_ERR``,
       [3] ``ADMIN_LOCKED``, [4] ``HOLD`` (port), [5] ``SCHEDULED``
   * - 0x24
     - ``OPER_GATE_STATES``
     - RO
     - 0xFF, 0x1
     - The gates shown now, in the layout of offset 0x04
   * - 0x28
     - ``OPER_LIST_LENGTH``
     - RO
     - 0
     -
   * - 0x2C
     - ``OPER_CYCLE_TIME``
     - RO
     - 0
     -
   * - 0x30, 0x34, 0x38
     - ``CHANGE_TIME_NS``, ``CHANGE_TIME_SEC_LO``, ``CHANGE_TIME_SEC_HI``
     - RO
     - 0
     - The CCT of the pending change, or of the last one
   * - 0x3C
     - ``HOLD_ADVANCE``
     - RW (port only)
     - 0
     - [30:0]
   * - 0x40
     - ``OPER_CYCLE_EXT``
     - RO (port only)
     - 0
     -
   * - 0x44, 0x48, 0x4C
     - ``OPER_BASE_NS``, ``OPER_BASE_SEC_LO``, ``OPER_BASE_SEC_HI``
     - RO (port only)
     - 0
     - The admin base time of the running list, as written
   * - 0x50
     - ``OPER_ENTRY``
     - RO (port only)
     - 0
     - [7:0] entry running now

``SCHEDULED`` is set while a change is pending and its change time is known,
at the latest 25,000 cycles after the request, and ``CHANGE_TIME`` is valid
from then on. ``OPER_*`` registers
change at the CCT. ``RUNNING`` is set from the first CCT until ``ENABLE``
clears or a ``SET`` stops the list.

.. list-table:: Engine registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x2400
     - ``GATE_SETUP_LEAD``
     - RW
     - 2048
     - [30:0] ns
   * - 0x2404
     - ``GATE_ENGINE_STATUS``
     - RO
     - 0
     - [0] ``STEP_ARMED``


Registers
---------

All registers are 32 bits wide at 32-bit aligned byte addresses, and address
bits [1:0] are ignored.

.. list-table:: Address map
   :header-rows: 1

   * - Addresses
     - Block
   * - 0x0000 to 0x0FFF
     - Global, time, table command and timestamp registers
   * - 0x1000 to 0x18FF
     - Port registers, 0x100 per port
   * - 0x2000 to 0x3FFF
     - Scheduled traffic: port gates and stream gates
   * - 0x4000 to 0x4FFF
     - Per-stream filtering and policing
   * - 0x8000 to 0xFFFF
     - Statistics

A write applies the byte strobes, takes effect in the cycle after its
handshake, and gets OKAY. Bits outside a register's fields are ignored on
write and read as 0. A read of an unmapped address returns 0 with SLVERR,
and a write to one, or to a read-only register, is ignored with SLVERR. The
slave takes one read and one write at a time.

The scheduled traffic and stream filtering blocks are answered by the units
that own them, over an internal register bus. The response (``rvalid`` or
``bvalid``) of such an access rises 3 to 18 cycles after its handshake. When
the owning unit is absent or does not answer within 16 cycles, a read returns
0 with SLVERR and a write is ignored with SLVERR. A read of a statistics
counter (including the counter registers at their older addresses below) has
``rvalid`` within 8 cycles of its handshake,
except for the stream filter and stream gate counters, which wait for a cycle
without a filtering event (see "Statistics"). Every other register answers in
the cycle after the handshake.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x424A5453
     -
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000
     -
   * - 0x0008
     - ``STATUS``
     - RO
     - 0
     - [0] ``INIT_DONE``
   * - 0x000C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [10:0], see "Interrupts"
   * - 0x0010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [10:0], same bits
   * - 0x0020
     - ``ADM_RESERVE_EXP``
     - RW
     - 128
     - [14:0] cells reserved for each express context
   * - 0x0024
     - ``ADM_RESERVE_PRE``
     - RW
     - 128
     - [14:0] cells reserved for each preemptable context
   * - 0x0038
     - ``ADM_HEADROOM``
     - RW
     - 432
     - [14:0] cells the fill pool must hold beyond its margin to admit a
       frame from the shared pool
   * - 0x0018
     - ``DESC_RESERVE``
     - RW
     - 512
     - [14:0] descriptors that only express copies may take (see "Queues
       and admission")
   * - 0x0028
     - ``FREE_CELLS``
     - RO
     -
     - [14:0]
   * - 0x002C
     - ``FREE_DESC``
     - RO
     -
     - [14:0]
   * - 0x0030
     - ``AGE_PERIOD``
     - RW
     - 0
     - FDB aging period in units of 1,024 cycles, 0 disables aging
   * - 0x0034
     - ``STATS_CLEAR``
     - WO, reads 0
     -
     - [5:0] bit g clears statistics group g
   * - 0x003C
     - ``CT_LATE_COUNT``
     - RO
     - 0
     - frames stored because the ring had lost their first beat at the
       cut-through decision (see "Decision"), 32 bits, wraps
   * - 0x0040 + 4c
     - ``CLASS_THRESHOLD[c]``
     - RW
     - 16384
     - [14:0] cells of class c per port
   * - 0x0060 + 4c
     - ``QUEUE_CELL_THRESHOLD[c]``
     - RW
     - 16384
     - [14:0]
   * - 0x0080 + 4c
     - ``QUEUE_FRAME_THRESHOLD[c]``
     - RW
     - 16384
     - [14:0]
   * - 0x00A0 + 4s
     - ``CTX_USED[s]``
     - RO
     -
     - [14:0] cells charged to receive context s = 2 x port + side
   * - 0x0100 + 4d
     - ``COMMIT_COUNT[d]``
     - RO
     - 0
     - Low 32 bits of the switch counter d, d = 0 to 11 (see "Statistics")

The reserve and threshold reset values are ``NUM_CELLS / 128`` and
``NUM_CELLS`` of the build, 128 and 16,384 at full size. ``DESC_RESERVE``
resets to ``NUM_DESC / 32``, 512 at full size.

Time registers
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0200
     - ``TIME_CTRL``
     - WO, reads 0
     -
     - [0] ``CAPTURE``, [1] ``SET``, [2] ``STEP``
   * - 0x0204
     - ``TIME_INCR``
     - RW
     - 0x00032000
     - [23:16] nanoseconds, [15:0] fraction
   * - 0x0208
     - ``TIME_CAP_FRAC``
     - RO
     - 0
     - [15:0]
   * - 0x020C
     - ``TIME_CAP_NS``
     - RO
     - 0
     -
   * - 0x0210
     - ``TIME_CAP_SEC_LO``
     - RO
     - 0
     -
   * - 0x0214
     - ``TIME_CAP_SEC_HI``
     - RO
     - 0
     - [15:0]
   * - 0x0218
     - ``TIME_SET_FRAC``
     - RW
     - 0
     - [15:0]
   * - 0x021C
     - ``TIME_SET_NS``
     - RW
     - 0
     -
   * - 0x0220
     - ``TIME_SET_SEC_LO``
     - RW
     - 0
     -
   * - 0x0224
     - ``TIME_SET_SEC_HI``
     - RW
     - 0
     - [15:0]
   * - 0x0228
     - ``TIME_STEP_NS``
     - RW
     - 0
     -
   * - 0x022C
     - ``TIME_STEP_SEC_LO``
     - RW
     - 0
     -
   * - 0x0230
     - ``TIME_STEP_SEC_HI``
     - RW
     - 0
     - [15:0], [31] ``NEG``

Table registers
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields
   * - 0x0300
     - ``TBL_CMD``
     - RW
     - [3:0] ``TARGET`` (0 VLAN, 1 MCAST, 2 FDB, 3 GCL, 4 SGCL, 5 STREAM_ID,
       6 FILTER, 7 METER), [5:4] ``OP`` (0 read, 1 write, 2 delete,
       3 flush), [8] ``BUSY`` (RO), [9] ``ERR`` (RO). A write starts the
       command.
   * - 0x0304
     - ``TBL_INDEX``
     - RW
     - [15:0]
   * - 0x0340 + 4k
     - ``TBL_WDATA[k]``
     - RW
     - Bits [32k+31:32k] of the 256-bit entry, k = 0 to 7
   * - 0x0360 + 4k
     - ``TBL_RDATA[k]``
     - RO
     - Bits [32k+31:32k] of the result of the last command

The table registers have no stated reset value. When a command finishes,
``BUSY`` clears, ``ERR`` and ``TBL_RDATA`` take its result (for every
operation, writes and deletes included), and ``IRQ_STATUS.TBL_DONE`` (and
``TBL_ERR`` on error) is set.

A command reaches no table, finishes at once with ``ERR`` set and
``TBL_RDATA`` cleared, and still gets OKAY for its register write, when:

* ``TARGET`` is 8 or more,
* ``TARGET`` names a table that this build does not contain (the units that
  hold the GCL, SGCL, STREAM_ID, FILTER and METER tables say whether they are
  present),
* ``OP`` is 3 (flush) and ``TARGET`` is not FDB.

``OP`` 3 on the FDB is a flush (see "Learning and aging").

The entry layouts of the GCL, SGCL, STREAM_ID, FILTER and METER tables and the
meaning of an FDB flush belong to the units that hold them.

.. list-table:: Table entries
   :header-rows: 1

   * - Target
     - Index
     - Entry bits
   * - VLAN
     - VID
     - [8:0] member set (bit p is port p), [17:9] untag set, [29:18] FID
   * - MCAST
     - Group, 0 to 511
     - [8:0] port mask
   * - FDB
     - Unused
     - [47:0] MAC (first address octet in [47:40]), [59:48] FID, [60]
       group, [69:61] destination (a port number in [64:61], or a group
       index), [70] static

Every VLAN and MCAST entry is zero and every FDB entry invalid after reset.
An FDB write inserts the entry, or updates it when its key (FID, MAC) is
present, and fails with ``ERR`` when the key is absent and all four ways of
its set are taken. A delete fails when the key is absent. A read looks the key
up and returns the entry in [70:0], found in [71], the way in [73:72] and the
set in [84:74]. The set of a key is the low bits of

``mac[10:0] ^ mac[21:11] ^ mac[32:22] ^ mac[43:33] ^ mac[47:44] ^ fid[10:0] ^ fid[11]``

and an insert takes the lowest free way. There are 2,048 sets at full size.
FDB writes and deletes return zero ``TBL_RDATA``. A written entry with static
0 is dynamic. It ages like a learned entry, and learning can move it to
another port. A table write replaces a learned entry of the same key. A VLAN index of 4,096 or
more, a group index of 512 or more, and a delete on the VLAN or MCAST table
fail with ``ERR``.

Port registers
~~~~~~~~~~~~~~

Port p (0 to 8) has its registers at 0x1000 + 0x100 x p.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``PORT_CTRL``
     - RW
     - see text
     - [0] ``ENABLE``, [2:1] ``SPEED`` (0 1 Gb/s, 1 2.5 Gb/s, 2 10 Gb/s,
       3 25 Gb/s), [3] ``INGRESS_FILTER``, [5:4] ``ACCEPT`` (0 all,
       1 tagged, 2 untagged), [8] ``SW_HOLD``, [9] ``CT_ENABLE``
       (cut-through), [10] ``LEARN`` (source learning)
   * - 0x04
     - ``PORT_PREEMPT``
     - RW
     - 0
     - [7:0] bit c set: class c is preemptable
   * - 0x08
     - ``PORT_PRIO_MAP``
     - RW
     - 0x00FAC688
     - [3k+2:3k] class of PCP k
   * - 0x0C
     - ``PORT_VLAN``
     - RW
     - 0x00000001
     - [11:0] ``PVID``, [14:12] ``DEFAULT_PCP``
   * - 0x10
     - ``PORT_ADM_THRESHOLD``
     - RW
     - 16384
     - [14:0] cells
   * - 0x14
     - ``PORT_CBS_ENABLE``
     - RW
     - 0
     - [7:0] bit c set: class c is shaped by its credit-based shaper
   * - 0x20 + 4c
     - ``CLASS_USED[c]``
     - RO
     -
     - [14:0] cells of class c charged to the port
   * - 0x40 + 4c
     - ``QUEUE_FRAMES[c]``
     - RO
     -
     - [14:0] frames in queue (p, c)
   * - 0x60 + 4c
     - ``TAIL_DROP[c]``
     - RO
     - 0
     - Low 32 bits of the class counter ``TAIL_DROP[c]``
   * - 0x80, 0x84
     - ``RX_FRAMES_EXP``, ``RX_FRAMES_PRE``
     - RO
     - 0
     - Low 32 bits of the receive counters of the same name
   * - 0x88, 0x8C
     - ``TX_FRAMES_EXP``, ``TX_FRAMES_PRE``
     - RO
     - 0
     - Low 32 bits of the transmit counters of the same name
   * - 0x90 to 0x9C
     - ``RX_DROP_ADMISSION``, ``RX_DROP_COMMIT_FULL``,
       ``RX_DROP_PORT_DOWN``, ``RX_DROP_SHORT``
     - RO
     - 0
     - Low 32 bits of the receive counters of the same name
   * - 0xA0 to 0xB0
     - ``RX_ERR_TUSER``, ``RX_ERR_FCS``, ``RX_ERR_RUNT``,
       ``RX_ERR_OVERSIZE``, ``RX_ERR_TRUNC``
     - RO
     - 0
     - Low 32 bits of the receive counters of the same name
   * - 0xC0 + 4c
     - ``PORT_IDLE_SLOPE[c]``
     - RW
     - 0
     - Idle slope of class c in kb/s

When ``ENABLE`` is cleared, frames already queued for the port still leave.
``ACCEPT`` 3 is reserved and behaves as 0. ``PORT_CTRL`` resets to ``ENABLE``
0 and ``SPEED`` 3 on ports 0 to 3, 2 on the others, with every other field 0.
``SPEED`` 3 is legal on ports 0 to 3 only. A write of ``SPEED`` 3 to another
port is refused whole with SLVERR. Port 8's speed has no effect.

Statistics
----------

Every counter is 64 bits wide, counts up from zero and is not expected to wrap
(a frame counter at one frame per cycle needs 1,800 years to wrap at 320 MHz).
The counters of the statistics block sit at 0x8000 to 0xFFFF, each at an
8-byte aligned address A with its low word at A and its high word at A + 4.
Addresses of the block that hold no counter read 0 with SLVERR, and every
write to the block gets SLVERR.

A counter read is answered (``rvalid``) at most 8 cycles after its address
handshake, and a read of a stream filter or stream gate counter at most 23
cycles after it. Those two groups count one filtering outcome per cycle and
need a cycle without one for the read. When none comes for 8 cycles, the read
holds commit for one cycle (commit takes no frame in it), which frees a cycle
9 cycles later. Commit therefore loses at most one cycle per filter or gate
counter read.

Reading a 64-bit value takes two reads, low word first. The read of a low word
copies the counter's high word into a snapshot register, and a following read
of the high word of the same counter returns the snapshot, so the two halves
always belong to one value. A high word read of any other counter returns that
counter's current high word. The counter registers at their older addresses
(``COMMIT_COUNT``, ``TAIL_DROP``, ``RX_FRAMES_*``, ``TX_FRAMES_*``,
``RX_DROP_*``, ``RX_ERR_*``) read the low word and also take the snapshot.

The octet counters and the size buckets take ``len`` as the receive context or
the transmit side reports it. On both sides it includes the FCS, and for a
frame truncated at receive it is the number of octets stored (see "Stream
format").

.. list-table:: Counter groups
   :header-rows: 1

   * - Group g
     - Address of counter i
     - Rows
     - Counters i
   * - 0, receive port
     - 0x8000 + 0x100 x p + 8 x i
     - port p = 0 to 8
     - 0 to 21, see below
   * - 1, transmit port
     - 0x9000 + 0x100 x p + 8 x i
     - port p = 0 to 8
     - 0 to 13
   * - 2, transmit class
     - 0xA000 + 0x100 x p + 8 x i
     - port p = 0 to 8
     - 0 to 23
   * - 3, switch
     - 0xB000 + 8 x i
     - one
     - 0 to 16
   * - 5, stream gate
     - 0xB800 + 0x10 x n + 8 x i
     - stream gate n = 0 to 63
     - 0 to 1
   * - 4, stream filter
     - 0xC000 + 0x40 x f + 8 x i
     - stream filter f = 0 to 255
     - 0 to 4

.. list-table:: Receive port counters (group 0)
   :header-rows: 1

   * - i
     - Name
     - Counts, for the two contexts s = 2p and 2p + 1 of port p
   * - 0, 1
     - ``RX_FRAMES_EXP``, ``RX_FRAMES_PRE``
     - Frames not dropped at receive (``frame`` of context 2p, 2p + 1)
   * - 2
     - ``RX_OCTETS``
     - Sum of ``len`` of those frames
   * - 3, 4, 5
     - ``RX_UNICAST``, ``RX_MULTICAST``, ``RX_BROADCAST``
     - Those frames by ``cast``
   * - 6 to 12
     - ``RX_SIZE_64``, ``RX_SIZE_65_127``, ``RX_SIZE_128_255``,
       ``RX_SIZE_256_511``, ``RX_SIZE_512_1023``, ``RX_SIZE_1024_1518``,
       ``RX_SIZE_1519_MAX``
     - Those frames by ``len`` in octets: exactly 64, 65 to 127, 128 to 255,
       256 to 511, 512 to 1023, 1024 to 1518, 1519 and more. A frame shorter
       than 64 octets is in no bucket.
   * - 13 to 16
     - ``RX_DROP_ADMISSION``, ``RX_DROP_COMMIT_FULL``, ``RX_DROP_PORT_DOWN``,
       ``RX_DROP_SHORT``
     - The matching ``drop_*`` pulses of both contexts
   * - 17 to 21
     - ``RX_ERR_TUSER``, ``RX_ERR_FCS``, ``RX_ERR_RUNT``, ``RX_ERR_OVERSIZE``,
       ``RX_ERR_TRUNC``
     - The matching ``err_*`` pulses of both contexts

.. list-table:: Transmit port counters (group 1)
   :header-rows: 1

   * - i
     - Name
     - Counts, for the two sides of port p
   * - 0, 1
     - ``TX_FRAMES_EXP``, ``TX_FRAMES_PRE``
     - Frames sent on side 0 and side 1 (``frame`` of ``tx_stat`` 2p, 2p + 1)
   * - 2
     - ``TX_OCTETS``
     - Sum of ``len`` of the frames sent
   * - 3, 4, 5
     - ``TX_UNICAST``, ``TX_MULTICAST``, ``TX_BROADCAST``
     - Frames sent, by ``cast``
   * - 6 to 12
     - ``TX_SIZE_64`` to ``TX_SIZE_1519_MAX``
     - Frames sent, by ``len``, with the buckets of the receive side
   * - 13
     - ``TX_ERR``
     - Frames sent with ``err`` (``tuser``) set. They are counted above too.

.. list-table:: Transmit class counters (group 2)
   :header-rows: 1

   * - i
     - Name
     - Counts, for port p
   * - c = 0 to 7
     - ``CLASS_TX_FRAMES[c]``
     - Frames sent from class c (``tclass`` of ``tx_stat``), both sides
   * - 8 + c
     - ``CLASS_TX_OCTETS[c]``
     - Sum of their ``len``
   * - 16 + c
     - ``TAIL_DROP[c]``
     - Copies dropped at queue (p, c)

.. list-table:: Switch counters (group 3)
   :header-rows: 1

   * - i
     - Name
     - Counts
   * - d = 0 to 11
     - ``COMMIT_COUNT[d]``
     - Commit outcomes, d = 0 enqueued, else the drop cause ``bj_drop_e``
       (1 RX_ERROR, 2 ADMISSION, 3 COMMIT_FULL, 4 PORT_DOWN, 5 VLAN,
       6 NO_DEST, 7 STREAM_GATE, 8 MAX_SDU, 9 METER, 10 QUEUE, 11 SHORT).
       Causes that commit does not report stay zero.
   * - 12
     - ``FDB_LEARNED``
     - Entries learned
   * - 13
     - ``FDB_MOVED``
     - Learned entries moved to a new port
   * - 14
     - ``FDB_AGED``
     - Entries removed by aging
   * - 15
     - ``FDB_LEARN_DROP_FULL``
     - Learn requests dropped because all ways of the set were taken
   * - 16
     - ``FDB_LEARN_DROP_FIFO``
     - Learn requests dropped because the learn queue was full

.. list-table:: Stream filter and stream gate counters (groups 4 and 5)
   :header-rows: 1

   * - Counter
     - Counts, for a filtering outcome with ``filter`` f and ``sgate`` n
   * - Filter i = 0 ``MATCHING``
     - Every outcome
   * - Filter i = 1 ``PASSING``
     - Result PASS
   * - Filter i = 2 ``DISCARD_GATE``
     - Result DROP_GATE
   * - Filter i = 3 ``DISCARD_SDU``
     - Result DROP_SDU
   * - Filter i = 4 ``RED``
     - Result DROP_RED
   * - Gate i = 0 ``PASSED``
     - Result PASS or DROP_RED (the frame passed the gate and was then metered)
   * - Gate i = 1 ``DISCARDED``
     - Result DROP_GATE

A result of DROP_OTHER counts only in ``MATCHING``, and DROP_SDU counts in no
gate counter, because the size check comes before the gate.

The octet counters and size buckets use the frame length of the statistics
record, which counts the FCS. On receive it is the length of the frame as
received, and on transmit the length as sent, after tag edits and padding. A
truncated frame (``RX_ERR_OVERSIZE`` or ``RX_ERR_TRUNC``) adds the length that
the receive side reports for it (see "Stream format") to ``RX_OCTETS`` and is
placed in the bucket of that length, so an oversize frame counts in
``RX_SIZE_1519_MAX``.

An event pulse in cycle t is counted in a read whose handshake is in cycle
t + 32 or later. A read with an earlier handshake may or may not include it.
No event is ever lost, whatever the traffic, including every source firing in
every cycle. The counters of the receive, transmit, class and switch groups
absorb bursts in small per-row accumulators, and the filter and gate counters
take one filtering outcome per cycle, which is the most the filtering unit
produces.

Reset clears every counter, and the counters read 0 from the first cycle
after reset. A write of ``STATS_CLEAR`` clears the groups whose bits are set.
With its handshake in cycle t, an event pulsed before cycle t is cleared and
an event in cycle t or later is counted. A read whose handshake is in cycle
t + 1 or later sees the cleared counters.

Interrupts
----------

``irq_o`` is ``|(IRQ_STATUS & IRQ_ENABLE)``, a level from flops. A status bit
is set by its event and cleared by writing 1 to it. An event in the same
cycle as the clearing write leaves the bit set.

.. list-table:: ``IRQ_STATUS`` and ``IRQ_ENABLE`` bits
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - ``TBL_DONE``
     - A table command finishes
   * - 1
     - ``TBL_ERR``
     - A table command finishes with ``ERR``
   * - 2
     - ``LEARN_DROP``
     - A learn request is dropped because the learn queue was full
   * - 3
     - ``FDB_SET_FULL``
     - A learn request is dropped because its FDB set was full
   * - 4
     - ``TS_AVAIL``
     - A timestamp is placed in an egress timestamp FIFO
   * - 5
     - ``TS_OVERFLOW``
     - A timestamp is dropped because its FIFO is full
   * - 6
     - ``GATE_CHANGE_DONE``
     - The gate engine finishes a gate list change
   * - 7
     - ``GATE_CONFIG_ERR``
     - The gate engine reports a configuration error
   * - 8
     - ``RX_ERR``
     - Any receive context discards a frame for an error (any ``RX_ERR_*``)
   * - 9
     - ``RX_DROP``
     - Any receive context drops a frame at receive (any ``RX_DROP_*``)
   * - 10
     - ``TX_ERR``
     - Any transmit side sends a frame with ``tuser`` set

An event pulse in cycle t sets its bit in time for a read whose handshake is
in cycle t + 2, and ``irq_o`` rises in cycle t + 2 when the bit is enabled.

Egress timestamps
-----------------

Each network port p (0 to 7) has a FIFO of 8 egress timestamps. The transmit
port pushes one entry (the 8-bit tag and the 80-bit time) when a host frame
that asked for a timestamp leaves. Software reads the oldest entry word by
word, and reading ``TS_SEC_HI`` removes it. When the FIFO is full, a new
timestamp is dropped, ``TS_STATUS.OVERFLOW`` is set and
``IRQ_STATUS.TS_OVERFLOW`` is set.

.. list-table:: Timestamp registers of port p at 0x0400 + 0x20 x p
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``TS_STATUS``
     - RO, bit 8 W1C
     - 0
     - [3:0] ``COUNT`` (entries held, 0 to 8), [8] ``OVERFLOW``
   * - 0x04
     - ``TS_TAG``
     - RO
     - 0
     - [7:0] tag of the oldest entry, [31] ``VALID`` (the FIFO is not empty)
   * - 0x08
     - ``TS_NS``
     - RO
     - 0
     - Nanoseconds of the oldest entry
   * - 0x0C
     - ``TS_SEC_LO``
     - RO
     - 0
     - Seconds [31:0] of the oldest entry
   * - 0x10
     - ``TS_SEC_HI``
     - RO, pops
     - 0
     - Seconds [47:32] of the oldest entry in [15:0]. The read removes the
       entry.

The words of an empty FIFO read 0, and a read of ``TS_SEC_HI`` from an empty
FIFO removes nothing. A write to ``TS_STATUS`` gets OKAY and only clears
``OVERFLOW`` when bit 8 is written with 1. A write to any other timestamp
register is ignored with SLVERR. An event on ``ts_evt_i`` in cycle t
is visible to a read whose handshake is in cycle t + 2 or later, and a pop
with its handshake in cycle t frees the place for an event in cycle t + 1. The
read of the sequence ``TS_TAG``, ``TS_NS``, ``TS_SEC_LO``, ``TS_SEC_HI``
returns one entry, because only the read of ``TS_SEC_HI`` changes the head.

Limits
------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Limit
   * - Frame length, FCS included
     - 64 to 9,216 octets
   * - Cell buffer
     - 16,384 cells of 64 octets
   * - Descriptor pool
     - 16,312 queued copies (16,384 entries less one tail per queue)
   * - Frames awaiting commit per receive context
     - 8
   * - VLAN table
     - 4,096 entries
   * - FDB
     - 8,192 entries, 2,048 sets of 4 ways
   * - Multicast groups
     - 512
   * - Learn FIFO
     - 16 requests
   * - Stream identification, filters, flow meters
     - 256 each
   * - Stream gates
     - 64
   * - Forwarding latency
     - 8 cycles from header to result
   * - Initialization
     - 16,384 cycles
   * - Express delay
     - 8 cycles from eligibility to the first beat
