Transmit port
=============

Each port has one ``bj_tx_port``. It holds the transmission selection
(``bj_tx_select``), the length-aware gating pipeline (``bj_tx_lag``), the
credit-based shaper (``bj_tx_cbs``), the transmit adapter (``bj_tx_adapter``)
and, for each side, a monitor on the MAC interface (``bj_tx_monitor``) that
reports the frames sent and takes egress timestamps. The adapter
contains a prefetch and staging block shared by the port (``bj_tx_stage``)
and, for each side, a cell reader (``bj_tx_reader``), a row fetcher and beat
slicer (``bj_tx_fetch``) and an editor (``bj_tx_editor``). Each side carries
one frame at a time. It is busy from the cycle its frame is selected until
the last beat has been taken and every raw beat of the frame has been used.
The next frame of a side can be selected a little earlier, in the cycle the
last beat of the current frame is taken, and on port 8 as soon as only that
last beat is left (see below). Port 8 drives ``bj_tx_gearbox`` instead of a
MAC.

We pop queue heads into the adapter ahead of time. Each class has two
entries in the staging block, and a head goes into a free entry as soon as
the queue shows one. So while a frame of a class is on the wire, the next one
or two frames of that class are already popped and have their first cells
staged, and back-to-back frames are only limited by the side's own gap
between frames.

Selection
---------

A class belongs to the express side when ``cfg_i.preempt[c]`` is 0 and to the
preemptable side otherwise. In every cycle each side looks for the highest
class whose front entry (its oldest popped head) has its first cells staged,
that belongs to the side, has its gate open, passes the shaper and
length-aware gating and is not still in progress on the other side. The side
must be open, and the preemptable side must also see ``hold_req_o`` low.

A side is open when it is idle, or when its frame has used up every raw beat,
only the last beat is left in the editor's output register and the MAC takes
it in this cycle (``tail``, ``mac_open_q`` and ``tx_ready_i``). A frame of one
beat, whose beat is also a first beat that selection may block, opens the
side only once it is idle. The first beat of the next frame then follows its
selection by 4 cycles, unless a closed gate or a hold keeps it back, however
long the MAC held the last beat before. That is the
time length-aware gating allows for. A MAC at the line rate can hold a last
beat for up to 41 cycles (128 ns) at 1 Gb/s and 16.4 cycles at 2.5 Gb/s, far
more than the check keeps to spare, so a selection made while the last beat
waits could not rely on its check. With the MAC ready, the cycle the last
beat is taken is also the cycle it reaches the output register, so the time
from frame to frame at 25 Gb/s is the same as if the side opened on the last
beat alone.

Port 8 opens a side as soon as only the last beat is left, whether or not
the host takes it. Its host takes a 128-bit beat in two cycles through the
gearbox, so waiting for the handshake would cost a cycle per frame, and its
gates are always open with no close ahead, so there is no time to close to
go stale.

Since the side of a class is read only at selection, a status change takes
effect at the class's next frame, and the frame in progress finishes where it
started. The check against the other side keeps a class in order when its
status changes while one of its frames is still being sent. On port 8 it
also covers the last beat of a frame left behind by an early start (``prev``
below).

Strict priority holds at every frame start. A lower class that was staged
long ago still loses to a higher class whose front entry is staged in the
cycle the side becomes idle. A higher class whose head is popped but not yet
staged does not block a lower one, as before.

Selection is the critical start path, so every new condition that needs
arithmetic is worked out ahead of time. The gate's ``open`` bit, the hold and
the registered shaper sign go into the eligibility term directly, and the
length check arrives as a registered bit per class (see below).

Gates and hold
--------------

``port_gate_i`` carries the gate state of the port from the gate engine. The
top level drives it with every gate open, ``ttc`` at ``TTC_NEVER`` and no hold
until the engine is connected, and port 8 keeps that for good.

``hold_req_o`` is ``sw_hold_q | port_gate_i.hold``. The software hold keeps
its one-cycle register, and the schedule's hold is ORed in after it because
the engine already places its own edges.

A frame's first beat reaches the MAC 4 cycles after its selection, and in
that time the schedule's hold can rise, the gate can close or preemption can
go inactive. So the first beat is checked a second time where the MAC sees
it. Selection drives ``first_block_o`` for each side from the class of the
side's frame (``busy_class_i``), and the first beat waits while it is high.

.. list-table::
   :header-rows: 1

   * - Side
     - The first beat waits while
   * - Express
     - The gate of its class is closed, or the frame does not fit. With the
       registered ``preempt_active_i`` low, also while a preemptable frame is
       on the wire
   * - Preemptable
     - ``hold_req_o`` is high, the gate of its class is closed, or the
       registered ``preempt_active_i`` is low and the frame does not fit.
       With the status low, also while an express frame is on the wire or
       express goes first (below)

Which fit counts depends on how long ago the frame was selected
(``age_q`` in ``bj_tx_select``, 1 in the cycle after the selection). Up to
age 4 it is the fit seen at selection (``fit_q``). We can't use the class's
current fit, because by the time the first beat is ready it describes the
class's next front entry. The selection's check keeps 32 ns in hand, 21.9 ns
for the 3 cycles of the check and the 4 from selection to the first beat
with 10.1 ns to spare, so it covers a first beat up to age 4 and no later.
From age 5 on the side's own lane in ``bj_tx_lag`` decides
(``side_fit_o``). It runs the side's frame (``desc_o`` and ``busy_class_o``
of the adapter) through the same three stages as the class lanes, every
cycle, with 10 ns for those stages in place of 32, so a beat it lets go ends
on the wire by the close. The lane's result is valid from age 4, because the
adapter's records of the frame are loaded at the selection.

On a network port the first beat comes at age 4 unless something blocks it,
and the ``tx_express`` proof shows it for the express side, so only a
blocked beat meets the lane. That happens when a hold or a status change
keeps a preemptable frame back, when a gate closes under a frame because a
list swap or a time step moved its close forward, and when such a gate opens
again. The beat then waits until the gate is open, the hold is low and the
frame fits what is left of the window, which may be a later window. A
preemptable frame selected while preemption was active skipped the length
check, so if preemption goes inactive before its first beat, the lane decides
whether it goes.

The adapter applies the block at its stream outputs. It follows each side's
frames from the output handshakes, as the MAC does. While no frame is open on
the side (the last beat taken was a last beat) and no beat is on show,
``first_block_o`` forces ``tvalid`` low and keeps ``tready`` from the editor,
so the beat waits in the editor's output register. Once offered, a beat is
never taken back. Tracking the frame from the handshakes makes the block
cover whatever beat the MAC would take as the start of a frame, and the
editor's own ``block_first_i`` is tied low.

A blocked frame stays selected until its first beat goes, and the side
selects nothing else meanwhile.

While the registered ``preempt_active_i`` is low the two sides are one
transmitter, and what counts is the wire. The adapter's ``wire_o``
(``mac_open_q | mac_shown_q``) is high for a side from the cycle after its
first beat is offered up to the handshake of its last beat. A side selects
only while the other side's ``wire_o`` is low, and its first beat waits while
it is high. In the cycle of the offer itself the rule below keeps the other
side's first beat back. ``flight_o``, from the selection to the last beat,
serves only the shaper.

Express goes first. The preemptable side neither selects nor offers a first
beat while the express side has a frame it could select (some express class
ready and clear of the preemptable side's classes, ``exp_clear`` in
``bj_tx_select``, with the express side open for selection or, at the first
beat, idle), or while it has a selected frame that is not yet offered and that
its own first beat check lets go (``exp_going``, from the adapter's
``exp_unsent_o``). The test of a frame to select ignores the preemptable
frame on the wire on purpose. A side selects its next frame in the cycle its
own last beat is taken, so without it the preemptable side would select again
on each last beat and an express frame would wait for the whole preemptable
backlog. An express frame kept back by its gate or its length check leaves
``exp_going`` low, so a preemptable frame uses the wire meanwhile, and a
preemptable frame kept back by a hold does not hold the express side. When
both first beats could go in one cycle, ``exp_going`` already blocks the
preemptable one, so the two never start together. A busy express side opens
for selection only on its last beat, while that frame is on the wire or, for
a one-beat frame on port 8, still unsent, so the first beat block needs only
the idle case. The express side does not yield. Port 8 always runs this way,
because its ``preempt_active_i`` is tied low.

When preemption falls while a preemptable frame is on the wire, an express
frame selected before it waits for that frame's last beat. The express delay
checker (``bj_tx_assert_express``) leaves such a wait out, as it does a wait
in which the gate closed.

Length-aware gating
-------------------

``bj_tx_lag`` checks the front entry of every class in three registered
stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - ``ttc - 32``, saturated to 0 and to 17 bits, and the sent length plus
       20 octets from the front descriptor and its edit
   * - 2
     - Both sides of ``(L' + 20) * 8 <= margin * R`` scaled to integers by the
       port speed (shifts and one or two adds), and the frame cost
       ``(L' + 20) * 625``
   * - 3
     - The comparison, registered as ``fit``

The comparison is exact, because ``ceil(x) <= m`` holds exactly when
``x <= m`` for an integer ``m``. For example at 2.5 Gb/s a frame fits when
``(L' + 20) * 16 <= 5 * margin``. 17 bits of margin are enough for a 9,236
octet frame at 1 Gb/s (73,888 ns), so larger margins are clipped without
changing any result.

The stages see a front entry that may have just changed. A selection or a pop
into an empty front entry of the class sets a three-bit stale shift register,
and ``fresh`` stays low until the new entry has passed all three stages. A
class can't start twice within three cycles anyway, because each side needs
at least seven cycles per frame and the other side refuses the class while it
is busy there.

A cut-through entry (``len`` 0) does not wait for the stale stages. Its sent
length is always 9,236 octets on the wire, so a second comparison per class
checks that length against the same scaled margin in stage 3 in every cycle,
and ``fresh``, ``fit`` and the cost of a class whose front entry has length 0
come from that lane. The entry can then be selected in the cycle after its
pop, which takes 3 cycles out of the cut-through latency.

Credit-based shaper
-------------------

``bj_tx_cbs`` keeps a 40-bit credit per class in units of 1/320,000 bit, so
the idle slope in kb/s is exactly the gain per cycle and no divide or rate
conversion is needed. We charge a frame's whole cost (``(L' + 20) * 8 *
320,000``, the stage 2 product shifted by 12) when it is selected and keep the
idle slope running while it is in flight. At the end of the frame on the wire
this is the same credit the send slope gives, and it makes a speed change
harmless. The credit update runs two stages behind the conditions:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Register ``gain`` (gate open and waiting or in flight), ``open``,
       ``clear`` (nothing waiting or in flight), and the two deltas
       ``idle - charge`` and ``-charge``
   * - 2
     - ``credit + delta``, the delta with idle slope when ``gain`` holds or
       the credit is negative with the gate open, then saturation at
       +/-(2^39 - 1), or 0 when ``clear`` holds and the credit is positive

So a selection reaches the credit two cycles later, still inside the three
stale cycles of the class. A class is waiting when its queue shows a head or
its front staging entry holds a popped frame, and it is in flight while either
side carries a frame of it, including a last beat left behind by an early
start.

Monitors
--------

``bj_tx_monitor`` watches one side's MAC interface. It adds up ``tkeep`` per
frame, takes the cast from the first beat's destination address and the class
and timestamp request from the side's descriptor when the first beat is
offered, and registers ``tx_stat_o`` one cycle after the last beat's
handshake. The editor marks the first cycle a first beat is offered
(``tx_first``), which is also what ends ``exp_pending``. When the
descriptor asks for a timestamp, the monitor registers ``time_i`` (seconds
and nanoseconds) of that cycle with the tag. The port merges the two sides'
timestamp events into ``ts_evt_o``, express first, with one register for a
preemptable event that lost. A side starts at most one frame in four cycles,
so that register is always free again in time.

Selection and adapter talk over these signals:

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - Meaning
   * - ``start[side]``, ``start_class[side]``
     - select
     - Frame of the front entry of that class selected this cycle
   * - ``staged[c]``
     - adapter
     - Front entry of class ``c`` holds a head with its first cells in the
       staging RAM
   * - ``busy[side]``, ``busy_class[side]``
     - adapter
     - Side carries a frame, and its class
   * - ``open[side]``
     - adapter
     - Side idle, or its last beat taken in this cycle (port 8: down to the
       last beat of its frame)
   * - ``prev[side]``, ``prev_class[side]``
     - adapter
     - Output register still holds the last beat of the frame before, and
       that frame's class (port 8 only, since a network port's side opens
       with that beat's handshake)
   * - ``exp_pending``
     - adapter
     - Express frame selected whose first beat is not yet offered, and no
       beat of the frame before is waiting

``exp_eligible_o`` is the OR of ``exp_pending`` and the express side's
eligible classes while the side is idle, so it stays high from eligibility
until the first beat is offered. A frame selected early, on the last beat of
the frame before, becomes eligible in the cycle after that beat's handshake.

Prefetch and staging
--------------------

Each class has two entries, and each entry holds one popped descriptor and
up to ``TX_STAGE_MAX`` (5) rows of the staging RAM, a ``bj_ram_tp`` of 128
rows addressed by class, entry and cell (eight row slots per entry, so the
address is a plain concatenation). The RAM is kept as two copies written
together, one read by each side's fetcher, so the two sides can start frames
in the same cycle and both offer their first beat 4 cycles after selection.
An entry is in one of three states:

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Left when
   * - free
     - Nothing held
     - A head is popped into it
   * - held
     - Descriptor popped, cells staged or being staged
     - Its frame is selected
   * - locked
     - Frame started, staged rows not yet read by the fetcher
     - The fetcher has read its last staged row

A class keeps a front pointer to the entry that starts next. A head is popped
into the front entry when that is free, and otherwise into the other entry
when that one is free. ``pop_o[c]`` depends only on ``head_valid_i[c]`` and
the entry state, so a head is taken in the cycle it shows up. When a frame is
selected its entry becomes locked and the front pointer moves to the other
entry. For example, with frames A, B and C queued in one class, A and B are
popped into entries 0 and 1. A starts, entry 0 is locked while its staged
rows are fetched, and then C is popped into it while B waits in entry 1 as
the next frame.

An entry stages as many cells as cover the longest wait of the frame's first
bank read at the port's speed, or the whole frame if it is shorter. The
counts come from ``tx_stage_depth`` in ``bj_pkg``:

.. list-table::
   :header-rows: 1

   * - Speed
     - Cells staged
   * - 1 Gb/s, 2.5 Gb/s
     - 1
   * - 10 Gb/s
     - 2
   * - 25 Gb/s, and the management port
     - 5

The depth is the wait, one turn of the wheel (22 cycles) plus ``RD_LAT`` and
2 cycles from the request flop to the MAC, divided by the cycles a cell lasts
on the wire and rounded up. For 25 Gb/s that is 27 / 6.55, so 5 cells. A
class is staged (``staged_o``) once that many rows are written and no
staging read of the entry is still in flight, and only a staged class can be
selected, so the rule also holds the express delay: an express head is
eligible only once it is staged.

Cell 0 is read from ``desc.head`` and cell 1 from ``desc.second``. Every
later cell ``k`` is named by the ``next2`` pointer of row ``k - 2``, which we
keep per entry in two registers by the parity of the cell index. A read of
cell ``k`` is only issued once row ``k - 2`` is written. When the entry is
complete these registers hold the addresses of the first two cells the reader
will need, and they are handed to the reader at the start with the count of
staged rows. The reads go through the read stream of the class's side at that
moment, so express heads are staged with express bank priority. When the
status of a class changes, the new side takes over an entry only once every
read the old side issued for it has written its row. The count of written
rows and the two address registers assume rows in cell order, and a row from
the new side landing first would let a read of cell ``k + 2`` go out with the
address of cell ``k``, reading that cell twice. Each side
picks the highest class and, within a class, the front entry first. Each side
reader takes staging reads only when it has no read of its own frame to
issue.

Both sides' staging rows share the single write port. Each side has a
two-entry write FIFO in front of it, the express FIFO goes first, and a side
issues a staging read only while its FIFO has room for the row, counting rows
still in flight. Staged rows were counted as reads, so the reader never reads
them again.

A pointer reaches the entry about 5 cycles after its row's grant (request
flop, ``RD_LAT``, write FIFO and RAM write), which is usually after the lane
has passed the bank it names. Staging therefore takes about one turn per two
cells after the first wait, some 75 cycles for five cells at 25 Gb/s, and
the second entry hides it from back-to-back frames.

Note that a pop no longer marks a frame start. The queue manager sees up to
two frames per class leave the queue before they are sent, and a frame
reported by ``tx_stat_o`` may have been popped well before.

Reader
------

The reader of a side reads the cells that staging did not hold, from one
request flop on the side's read stream that stays valid until its grant. At
the start it is given the count of staged rows and the addresses of the next
two cells. After every grant it loads the next known cell into the flop in
the same cycle, so the request is ready for the lane's visit to the next
bank. Each row that comes back gives ``next2``, the address of the cell two
ahead, which is queued as long as that cell is still part of the frame by
``desc.cells``. With ``RD_LAT`` of 3 and visits at least 2 cycles apart, the
row of cell ``n`` is back before the visit to the bank of cell ``n + 2``, so
the reader takes every visit of its lane while it has room. For example, a
25 Gb/s frame of 24 cells at a port whose lane visits bank 3 at cycle 100
and bank 4 at cycle 103 has cell 5 granted at 100, cell 6 loaded at 101 and
granted at 103, and cell 7 loaded from the row of cell 5 at 103.

Rows go into a cell FIFO of ``TX_READ_CELLS`` (6) rows in cell order, and a
read is only loaded when the FIFO has room for its row, counting reads loaded
or in flight, because responses have no ready. When the FIFO is full the
lane passes by, and the next read waits for the next turn. The FIFO then
still holds 5 rows, which last 33 cycles at 25 Gb/s, more than the 27 of the
wait. The FIFO keeps its rows in a two-port RAM behind one output register
(``bj_tx_row_fifo``), so it shows the same handshake and fill as a FIFO in
flops. A shift register of ``RD_LAT`` stages tells whether a response is a
staging row or a frame row. All reads of a side go through one stream with a
fixed latency, so rows come back in order.

Staging reads share the request flop. A staging read that still waits in the
flop when a frame read is ready moves to a parked register and goes out
after the frame reads, so a frame read never waits behind a staging read.
This is the only case in which a request changes before its grant.

Sharing the read lane
~~~~~~~~~~~~~~~~~~~~~

Both sides of a port share its read lane, and at a visit the express side's
request goes first. A frame read of the express side rightly wins, but an
express staging read at the bank that the preemptable side's frame read needs
would cost that frame a turn, and a few of those in a row would empty it. So
the express reader withdraws a staging read while the preemptable reader
holds a frame read for the same bank, and presents it again once that read
is granted. ``rd_valid_o`` of the express side is the request flop's valid
less this compare of two 3-bit bank fields of flops. On a network port the
express stream is shared with the cut-through reader through
``bj_tx_ct_rdmux``, which gives the stream to the request that is already
waiting, and releases it when a waiting staging read is withdrawn.

``tb_tx_port_net`` checks the burst reads in its read-bound case. Its bank
model grants reads only at the visits of the port's read lane on the
22-cycle wheel, express first, with no spare visits, and a MAC takes beats at
exactly 25 Gb/s. The bench fails on any cycle in which a side runs dry inside
a frame, and also fails when no read is ever granted at the visit right after
the side's previous one. Elsewhere the model adds spare visits at random, as
the buffer manager gives out visits that their owners leave unused.

Fetcher and editor
------------------

The fetcher takes the staged rows from its own copy of the staging RAM and the rest from the cell FIFO, into a current
and a next row register. It cuts the current row into beats by its ``count``
field. When a row arrives while both registers are empty, its first beat is
offered in the same cycle, which saves a cycle at the start of every frame.

The editor has three stages, each with a register. The shaping stage turns one
raw beat into one beat of the edited body:

.. list-table::
   :header-rows: 1

   * - Edit
     - Body beat ``k``
     - Body octets
   * - ``EDIT_KEEP``
     - raw beat ``k``, passed on with its own FCS
     - ``L``
   * - ``EDIT_PUSH``
     - octets 12-15 of beat ``k - 1``, then octets 0-11 of beat ``k``; beat 0
       is octets 0-11 and the tag 0x81 0x00 TCI
     - ``L``
   * - ``EDIT_POP``
     - octets 4-15 of beat ``k`` (0-11 for beat 0), then octets 0-3 of beat
       ``k + 1``
     - ``max(L - 8, 60)``
   * - ``EDIT_REWRITE``
     - raw beat ``k`` with TCI[11:0] replaced in beat 0
     - ``L - 4``

``L`` is ``desc.len``. For a push we keep the top four octets of the previous
beat. For a pop the fetcher passes the first four octets of the following
beat, and it holds back the last beat of a cell until the next row is there.
A body beat never needs more than one raw beat, so every stage moves one beat
per cycle. Octets past the body are cleared, and a pop pads with zeros from
``L - 8`` to 60. Raw beats past the body, which hold only the old FCS, are
used up without a body beat. For example, a 64-octet tagged frame popped
gives a 60-octet body (four beats, the last with 12 octets) and leaves as 64
octets.

The CRC stage keeps the running CRC of the body and registers the FCS of the
last beat. The CRC register is updated by one flat XOR tree over the state and
the 128 data bits, the same as in the receive adapter, so the loop is short. A
last beat with fewer than 16 octets stays out of that loop. We XOR the CRC
state into its first four octets, move the octets to the top of the beat and
run a second tree from a zero state, since leading zero octets leave a zero
state alone. When the beat has fewer than four octets the state octets that
were not used are shifted down and XORed into the result. For example, a
12-octet last beat goes into the tree as 4 zero octets and then the 12 octets,
the first 4 of them XORed with the state.

The FCS stage puts the registered FCS after the body in the last beat. When
the body ends past octet 12 of the beat the FCS spills into one more beat.
A first beat that selection blocks (see "Gates and hold") waits in this
stage with ``tvalid`` low.

``tuser`` is set on the last beat when the head row has ``err`` set. The FCS
of a stored frame is not inverted, but that of a stomped cut-through frame is
(see below).

Frame start and express delay
-----------------------------

A frame starts in the cycle its first beat is offered, and ``tx_first``
pulses in that cycle. For an express frame that becomes eligible in cycle 0:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - Selected; staging RAM read of row 0
   * - 1
     - Row 0 on the RAM output; beat 0 shaped into the shaping register
   * - 2
     - CRC of beat 0; beat 0 into the CRC register
   * - 3
     - Beat 0 into the output register
   * - 4
     - ``tvalid`` with the first beat, ``tx_first``

The delay is 4 cycles whatever the preemptable side is doing, because the
express side has its own read stream, fetcher, editor and staging RAM copy.
A frame selected early is offered 3 cycles after it becomes eligible, and on
port 8 1 or 2 cycles after.

Back-to-back frames of a side are 3 idle cycles apart with the MAC ready.
The next frame is selected in the cycle the last beat of the current one
reaches the output register and is taken, when the fetcher, the reader and
the shaping stage are already idle, and its first beat follows 4 cycles
later. On port 8 the editor notes when the last beat of the frame before is
still waiting in the output register at the start (``prev``), so that beat
does not end the new frame. With the next frame already staged this gap is
all that separates them. The 25 Gb/s wire time of a frame of
``L`` octets is ``(L + 20) * 8 / 78.125`` cycles, counting preamble and
inter-frame gap:

.. list-table::
   :header-rows: 1

   * - Frames
     - Cycles per frame
     - Wire time
   * - 64 octets
     - 7 (4 beats and the gap)
     - 8.60
   * - 65 octets
     - 8
     - 8.70
   * - 128 octets
     - 11
     - 15.16
   * - IMIX (64, 594, 1518 in 7:4:1)
     - 25.9
     - 39.10

These figures hold with queue heads refilled 3 cycles after a pop and bank
grants 0 to 2 cycles late, on either side, and a MAC that is ready for the
last beat when it reaches the output register. A MAC that holds the last beat
moves the next selection by as many cycles.

Cut-through
-----------

On a network port the express side also has a cut-through reader
(``bj_tx_ct_reader``). It takes the claim from commit, and from then on
registers once per cycle the counters of the claimed ingress context's
progress record and that context's stream (one 8:1 choice each, of
``ct_prog_i`` and ``ct_stream_i``, by the claim's ingress port). The claimed
frame's descriptor has ``cut`` set and stages nothing, so its entry is staged
as soon as it is popped. While the claim is outstanding, ``bj_tx_port`` hides
every express class whose front entry is not a cut-through descriptor from the
selection, so no stored express frame can start on the claimed side.

Stream beats of the claimed tag go into the reader's window, a 64 x 146-bit
``bj_ram_tp`` used as a FIFO in beat order, with a three-beat output buffer
behind it. While the RAM holds nothing and no read of it is in flight, a beat
goes straight into the output buffer. The window takes beat ``n`` only when
it has taken beats 0 to ``n - 1``, and the first beat it has to refuse (RAM
full) stops it for the rest of the frame, so the window never has holes. As
the window only ever holds a run of consecutive beats, the reader needs no
per-beat valid flags, and a beat at the output head that is older than the
next beat to send (sent from a row meanwhile) is simply dropped.

When the claimed frame is selected, the fetcher stays idle and the editor takes
its raw beats from the reader instead. The reader fills a four-beat queue in
beat order, one beat per cycle, from the head of the window when it holds the
next beat and from the head of its four-row FIFO otherwise. The window goes
first, so a frame at equal speeds never needs a bank row. A beat flagged last
in the window is only taken once the record shows ``done``, because the FCS
outcome comes later than the beat. A beat leaves the queue only with the next
one behind it or as the last. The editor therefore learns the frame's
length, and whether it is stomped, no later than with the raw beat before the
last.

The reader issues one read per cell, in order, as soon as the cell's write has
completed and the row FIFO has room for the row (counting reads in flight).
Cell 0 comes from ``desc.head``. The reads share the express read stream with
the side reader through ``bj_tx_ct_rdmux``, which gives the cut-through reader
the stream unless the side reader's request is already waiting, and routes
the responses back by a shift register of owners. A row whose beats have
already gone out from the window is dropped, and its read has only counted
the copy in the cell's read count, which releases the cell. The claim ends
once the editor has taken the last beat, so a stored express frame can start
behind the cut-through frame as it would behind a stored one. The reader stays
busy until every cell has been read and every response has come back. Those
last reads only free cells, mostly the last one or two, whose writes were
still waiting when the last beat went. They keep their priority in
``bj_tx_ct_rdmux`` over the stored frame's reads.

The editor treats a cut-through frame as edited, whatever its edit, so it
always computes the FCS. It starts with the largest length (0x3FFF octets)
and, on the raw beat that first shows the length, subtracts the difference
from its remaining body and real octet counts. For a popped tag the body
length of a frame below 68 octets is the 60-octet pad. A stomped frame has
``err`` on its last body beat, which sets ``tuser`` on the last beat and
leaves the FCS register uncomplemented, so the complement of the good FCS
goes out.

Cell addresses go into an eight-entry FIFO in order. The reader learns them
from the stream, ``addr`` of each beat ``4k``, as the beats go by. Once it has
missed one (the FIFO was full, or the stream skipped or never came), it takes
them from the rows: ``next1`` of the row just returned when that is the next
address wanted, and ``next2`` one cycle later, so that two reads are in
flight as in the stored reader. A ``next2`` is only a hint. A read of a cell
waits until the cell is known to be part of the frame, from ``cells`` while
the record shows the frame, from the length once ``done`` was seen, or from
every earlier row having come back without ``last``.

The first beat waits for the lead in the record and for a few beats at hand
(the beat queue, rows, and window beats past the reader), 8, 4, 2 or 1 by
egress speed.
Without the second rule a frame that was not replayed went out as soon as its
first row came back, and the chain of reads behind it ran dry under 50 % bank
grants.

``ct_idle_o`` is registered from: the reader not busy and no claim arriving,
the express side not busy, and no express class with a queue head or a popped
frame. A new claim therefore never meets a reader that is still reading.

Management port
---------------

On port 8 ``tx_host_o`` of a side carries the head row's timestamp,
``desc.stream >> 1``, ``desc.qclass`` and ``desc.reason`` for the whole frame.
It is registered when the first beat moves into the output register, because
the next frame can already be selected while the last beat still waits.
``bj_tx_gearbox`` merges the two sides at frame boundaries. With no frame in
progress it takes the express side when that side offers a beat, and then
stays with the chosen side from its first presented beat to the last, so the
output never changes under a waiting ``tvalid``. Each 128-bit beat leaves as
its lower and, when ``keep[8]`` is set, its upper half. The sideband is taken
from the chosen side and is stable over the frame.

Checks
------

Every module asserts its handshakes stay stable until taken. There are
assertions for no preemptable start while ``hold_req_o`` is high, starts only
of a staged front entry of the side's own class with its gate open, its
credit not negative and, where it applies, its length check passed, never two
selections, and no selection or first beat beside the other side's frame on
the wire, while preemption is inactive, no preemptable selection or first
beat while express goes first with preemption inactive, no selection on a network port's busy side before
its last beat's handshake, pops only into a free entry, held entries filling
the front first, staged writes and fetches only to held or locked entries, bounds on staged
rows, reads in flight and FIFO fill, responses arriving exactly when expected,
the last-flagged row being the frame's last cell, no fit of a held entry
while the gate was closed, credit that never grows while the gate is closed,
and no timestamp event lost in the merge.

Testbench
---------

``tb_tx_ct`` runs port 2 with a model of port 5's express receive context
(beats at the ingress rate, cells written in order after a random wait of 2 to
10 or 2 to 20 cycles, and the progress counters), the real ``bj_rx_ct_ring``
fed with those beats for the ring and stream, the claim and the queue, the
banks and a sink that takes beats at the egress line rate. It checks every
stream beat against the frame (index, octets, ``last`` and cell), every octet
and ``tuser`` out against the frame model, that every cell of a cut-through
frame is read exactly once and never before its write, and that no other
cell is read, that ``tvalid`` never drops inside a frame, that the first beat
never comes before the lead, and the 64-cycle latency at 25, 10 and 2.5 Gb/s
egress. The cases are every allowed speed pair with quiet banks and with
50 % read grants, frames of 64 to 9,216 octets at 1 to 1 and 25 to 25 Gb/s
that must pass wholly through the window with no window stop, 25 to 1 Gb/s
frames that must stop the window once each and finish from rows, claims up
to about 48 beats after the first, twelve long frames at 25 Gb/s, runts, FCS
and receive errors and an oversize SDU at 25 and 1 Gb/s, pushed, popped and
rewritten tags at three speeds (good, bad and runt), tagged runts of 17 to
20 octets whose popped tag leaves them one beat long, claims made after the
frame left the record (no replay), ``done`` three cycles late, and twenty
random frames with ingress pauses of 30 cycles.

``tb_tx_port`` runs on port 8 with the gearbox, and ``tb_tx_port_net`` runs
the same bench on port 0. Both start with every staging entry holding an
unreset descriptor whose sent length wraps ``L' + 20`` to zero and every time
to close at 0 for 10 cycles, where no check may fire. Both check every octet,
``tuser`` and the host sideband against a frame model, every transmit record
against the frame that ended one cycle before, the first-beat mark against the
interface, and ``hold_req_o`` against the software hold and the schedule's
hold of every cycle. While the registered ``preempt_active_i`` is low, both
also check from the handshakes that no first beat is offered while the other
side has a frame open or a beat on show, or in the same cycle as the other
side's first beat. An express wait with its gate closed, or with preemption
inactive and a preemptable frame on the wire, is left out of the 8-cycle
express delay bound.

On port 8 the bench runs 241 back-to-back frames of one class on each side
for 64, 65 and 128 octets and IMIX, with the sink always ready, and fails when
the average time between frame starts exceeds the wire time above. With
preemption inactive it then queues one frame of each preemptable class, lets
the first go on offer to a stalled host, queues one frame of each express
class and releases the host after 3,000 cycles. The frames must leave in the
order of the frame on offer, classes 3, 2, 1 and 0, and the other
preemptable classes from the highest.

On port 0 it runs these cases:

.. list-table::
   :header-rows: 1

   * - Case
     - Pass condition
   * - Random traffic with the schedule's hold toggling
     - Frames correct, no preemptable start under hold, every timestamp equal
       to the time of the first beat's cycle
   * - Gate closed on an express and a preemptable class
     - No start of the class in 500 cycles while a neighbour class sends, all
       three frames after the gate opens
   * - Hold from the schedule and from software
     - No preemptable start in 400 cycles, express frames unaffected
   * - Length-aware gating at every speed, express side and preemptable side
       with preemption inactive
     - A frame with ``W + 32 = ttc`` starts, one octet more or 1 ns less does
       not, with pushed and popped tags, the 64-octet pad and unknown length
   * - Preemptable side with preemption active and ``ttc`` 40
     - A 1,500-octet frame starts
   * - Random traffic with preemption inactive
     - A side's first beat never while the other side has a frame out, and at
       least 5 cycles after the other side's last beat unless the frame was
       selected before that last beat
   * - 80 back-to-back frames of 64 to 120 octets at 1, 2.5 and 10 Gb/s into
       gate windows open for 480 to 800 cycles and closed for 160 to 320,
       behind a MAC that takes a beat only once the wire has sent every octet
       before it, on the express side with preemption active and on the
       preemptable side with it inactive
     - Every first beat offered with its gate open, and its time plus the
       frame's wire time no later than the close
   * - Twelve preemptable frames of 1,300 to 1,500 octets at 10 Gb/s with
       preemption inactive, and an express frame of 64 to 300 octets queued
       once the second has started
     - No further preemptable frame starts before the express frame
   * - Preemption inactive, a 600-octet preemptable frame selected and then
       kept back for 400 cycles by the schedule's hold, the software hold,
       its closed gate, or a close 20 ns ahead that it never fits, and an
       express frame queued 20 cycles after the selection
     - The express first beat within 8 cycles of its staging, its last beat
       before the preemptable first beat, and that first beat within 8 cycles
       of the later of the express last beat and the block clearing
   * - Preemption inactive, an express frame selected and then kept back by
       its closed gate or a close 20 ns ahead, and a 1,500-octet preemptable
       frame queued 20 cycles later, the express block cleared while that
       frame is on the wire
     - The preemptable first beat within 8 cycles of its staging, and the
       express first beat 1 to 8 cycles after the preemptable last beat
   * - A 1,500-octet preemptable frame on the wire with preemption active,
       an express frame selected, and preemption inactive from the next cycle
     - The express first beat 1 to 8 cycles after the preemptable last beat
   * - Shaper order with classes 3, 2 (shaped at 1 %) and 1
     - Order 3, 2, 1, 1, 2 after a stalled class 0 frame
   * - Two 300-octet frames at 1,250,000 kb/s after an empty queue, after a
       backlog behind a closed gate, and with the gate closed for 2,000
       cycles in between
     - Starts 630 to 670 cycles apart, plus the 2,000 closed cycles
   * - A 64-octet shaped frame sent with credit built up over 3,000 stalled
       cycles, then two 300-octet frames
     - Starts 630 to 670 cycles apart, so the credit left was cleared
   * - Shaped class beside a backlogged lower class, 25 Gb/s at
       6,250,000 kb/s, then 10 Gb/s at 2,500,000 kb/s, and a preemptable
       class at 3,000,000 kb/s
     - Wire bits over 64,000 cycles within one frame plus one cycle of idle
       slope of the idle slope, and the lower class gets at least a third of
       the beats
