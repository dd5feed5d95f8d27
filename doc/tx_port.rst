Transmit port
=============

Each port has one ``bj_tx_port``. It holds the transmission selection
(``bj_tx_select``) and the transmit adapter (``bj_tx_adapter``). The adapter
contains a staging block shared by the port (``bj_tx_stage``) and, for each
side, a cell reader (``bj_tx_reader``), a row fetcher and beat slicer
(``bj_tx_fetch``) and an editor (``bj_tx_editor``). Each side carries one
frame at a time. It is busy from the cycle its frame is selected until the
last beat has been taken and every raw beat of the frame has been used.
Port 8 drives ``bj_tx_gearbox`` instead of a MAC.

Selection
---------

A class belongs to the express side when ``cfg_i.preempt[c]`` is 0 and to the
preemptable side otherwise. In every cycle each side looks for the highest
class that has a head, has its first cells staged, belongs to the side, passes
the eligibility mask and is not still in progress on the other side. The side
must be idle, and the preemptable side must also see ``hold_req_o`` low. The
winner is popped in the same cycle. Since the side of a class is read only at
selection, a status change takes effect at the class's next frame, and the
frame in progress finishes where it started. The check against the other side
keeps a class in order when its status changes while one of its frames is
still being sent.

The eligibility mask (``allow`` in ``bj_tx_port``) is all ones for now. Gate
states, the shaper and length-aware gating will each clear bits of it.
``preempt_active_i`` is not used yet.

Selection and adapter talk over these signals:

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - Meaning
   * - ``start[side]``, ``start_class[side]``
     - select
     - Frame of that class selected this cycle; the head is popped
   * - ``staged[c]``
     - adapter
     - Head of class ``c`` present with its first cells in the staging RAM
   * - ``busy[side]``, ``busy_class[side]``
     - adapter
     - Side carries a frame, and its class
   * - ``exp_pending``
     - adapter
     - Express frame selected whose first beat is not yet offered

``exp_eligible_o`` is the OR of the express side's eligible classes and
``exp_pending``, so it stays high from eligibility until the first beat is
offered.

Staging
-------

As soon as a class has a head, its first two cells (one for a one-cell frame)
are read into the staging RAM, a ``bj_ram_tp`` of 16 rows with two rows per
class. Cell 0 is read from ``desc.head``, and cell 1 from cell 0's ``next1``
once cell 0 has been written. The reads go through the read stream of the
class's side at that moment, so express heads are staged with express bank
priority. Each side reader takes staging reads only when it has no read of its
own frame to issue.

Both sides' staging rows share the single write port. Each side has a
two-entry write FIFO in front of it, the express FIFO goes first, and a side
issues a staging read only while its FIFO has room for the row, counting rows
still in flight. For each class we keep the number of rows issued and written,
and the ``next1`` and ``next2`` pointers of the last row written. After row 1
these are the addresses of cells 2 and 3, which the reader needs at the start.

A class slot is locked from the start of its frame until the fetcher has read
the staged rows back, and only then is the next head of that class staged.
Staged rows were counted as reads, so the reader never reads them again.

With immediate bank grants a head is staged in about 12 cycles: two rounds of
request register, ``RD_LAT`` and write FIFO. Bank waits and the side's own
frame reads add to that.

Reader
------

The reader of a side holds one request register towards the buffer manager,
which stays stable until ``rd_ready_i``. At the start it is given the
addresses of cells 2 and 3 and reads them with two reads in flight. Each row
of cell ``n`` that comes back gives ``next2``, the address of cell ``n + 2``,
which is queued when that cell is still part of the frame by
``desc.cells``. The reader never follows a pointer of the last cell. Rows go
into a four-row cell FIFO, and a read is only issued when the FIFO can take
its row, because responses have no ready. A shift register of ``RD_LAT``
stages tells whether a response is a staging row or a frame row.

At a full grant rate two reads take about five cycles from response to
response, which gives far more than the one cell per 6.55 cycles that a
25 Gb/s side needs. The testbench checks that a side with its sink always
ready sends at least one beat per 1.64 cycles while the banks grant 60 % of
the requests.

Fetcher and editor
------------------

The fetcher takes rows 0 and 1 from the staging RAM (the express side has
priority on its read port) and the rest from the cell FIFO, into a current
and a next row register. It cuts the current row into beats by its ``count``
field. When a row arrives while both registers are empty, its first beat is
offered in the same cycle, which saves a cycle at the start of every frame.

The editor has two stages, each with a register. The shaping stage turns one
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
A body beat never needs more than one raw beat, so both stages move one beat
per cycle. Octets past the body are cleared, and a pop pads with zeros from
``L - 8`` to 60. Raw beats past the body, which hold only the old FCS, are
used up without a body beat. For example, a 64-octet tagged frame popped
gives a 60-octet body (four beats, the last with 12 octets) and leaves as 64
octets.

The FCS stage runs ``bj_crc32`` over every body beat and, in the last one,
puts the inverted CRC after the body. When the body ends past octet 12 of the
beat the FCS spills into one more beat. The first beat of a preemptable frame
is held in this stage while ``hold_i`` is high, so that ``tvalid`` never rises
while ``hold_req_o`` is high.

``tuser`` is set on the last beat when the head row has ``err`` set. The FCS
is not inverted yet.

Frame start and express delay
-----------------------------

A frame starts in the cycle its first beat is offered, and ``tx_frame_o``
pulses in that cycle. For an express frame that becomes eligible in cycle 0:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - Selected and popped; staging RAM read of row 0
   * - 1
     - Row 0 on the RAM output; beat 0 shaped into the shaping register
   * - 2
     - CRC of beat 0; beat 0 into the output register
   * - 3
     - ``tvalid`` with the first beat, ``tx_frame_o``

The delay is 3 cycles whatever the preemptable side is doing, because the
express side has its own read stream, fetcher and editor and wins the staging
RAM read port. After a
frame's last beat the side is busy for one more cycle, so back-to-back frames
of a side are 3 cycles apart. A 64-octet frame then takes 7 cycles, against
8.6 cycles on the wire at 25 Gb/s.

Management port
---------------

On port 8 ``tx_host_o`` of a side carries the head row's timestamp,
``desc.stream >> 1``, ``desc.qclass`` and ``desc.reason`` for the whole frame.
``bj_tx_gearbox`` merges the two sides at frame boundaries. With no frame in
progress it takes the express side when that side offers a beat, and then
stays with the chosen side from its first presented beat to the last, so the
output never changes under a waiting ``tvalid``. Each 128-bit beat leaves as
its lower and, when ``keep[8]`` is set, its upper half. The sideband is taken
from the chosen side and is stable over the frame.

Checks
------

Every module asserts its handshakes stay stable until taken. There are
assertions for no preemptable start while ``hold_req_o`` is high, one pop per
start and only of a staged head, bounds on staged rows, reads in flight and
FIFO fill, responses arriving exactly when expected and the last-flagged row
being the frame's last cell.
