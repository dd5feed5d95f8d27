Commit stage and queue manager
==============================

A received frame reaches the commit stage twice: once as its forwarding
result and once as its end record from the receive adapter. Commit pairs the
two, decides whether the frame is kept, and hands good frames to the queue
manager, which places one descriptor per egress copy on the class queues.
Rejected frames go to the discard engine of the buffer manager.

Commit stage
------------

Each of the 18 receive contexts has a result queue and an end-record FIFO of
``COMMIT_DEPTH`` (8) entries each (``bj_commit_context``). Neither has a
ready signal. The adapter stops accepting frames while its count of headers
sent less retires equals ``COMMIT_DEPTH``, so a push into a full FIFO is an
assertion failure, not a stall. Results and end records of one context arrive
in order, so the two heads always belong to the same frame, and we assert
that their tags match when the frame reaches the frame register.

At most one result arrives per cycle, so the result queues of all contexts
share two-port RAMs of 144 slots (context times 8 plus the slot). Every result
is written to its slot in two RAMs, one with the whole result and one with
only the fields that taking and policing need (``bj_commit_head_t``: the
PSFP fields, ``drop`` and ``dest``). Each context keeps those fields of its
head in flops, so the arbiter sees all 18 heads in the same cycle. When a take
leaves more results in the queue, the next head is read from the head RAM in
that cycle and is the head in the next cycle, so one context can be taken in
back-to-back cycles. A result that arrives at an empty queue (or one that the
take of this cycle empties) is loaded into the head flops at once. The end
records of several contexts can end in the same cycle, so they stay in flop
FIFOs, one per context.

The police FIFO holds the end record and the slot of each taken frame. The
whole result is read from the result RAM when the frame register loads and is
read again from the same slot in every cycle the frame stays there. A slot is
written again only by the eighth result after it, which the receive credit
holds back until the frame has retired.

A context is ready when both FIFOs hold an entry. One ready context is taken
per cycle, and an express context always goes first. There is one
round-robin arbiter over the nine express contexts and one over the nine
preemptable ones, and the preemptable arbiter is used only when no express
context is ready. The taken frame goes to PSFP for policing, which answers
with a drop cause exactly ``POLICE_LAT`` (8) cycles later. Meanwhile
the frame waits in the police FIFO of ``POLICE_LAT`` + 2 entries, and the
answers queue in a verdict FIFO of the same depth. A frame is taken only while
the police FIFO has room, and never while PSFP asserts ``pol_hold_i``. The
frame register loads the head frame once its answer is there, and the frame
leaves in one of two ways.

.. list-table::
   :header-rows: 1

   * - Condition, checked in this order
     - Outcome
   * - ``end.err`` is not ``RXERR_NONE``
     - discard, ``DROP_RX_ERROR``
   * - the PSFP answer is not ``DROP_NONE``
     - discard with that cause
   * - ``res.drop`` is not ``DROP_NONE``
     - discard with that cause
   * - ``res.dest`` is zero
     - discard, ``DROP_NO_DEST``
   * - otherwise
     - enqueue request to the queue manager

The enqueue request carries the descriptor (head cell, length, cell count,
stream, tag, classes, VID, PCP, reason, cut-through flag and timestamp
request) with ``dest`` and the per-port edits. Fanout and edit of each copy
are filled in by the queue manager. Exactly one cycle after the handshake the
queue manager answers with the accept mask. A non-zero mask retires the frame
as enqueued. An all-zero mask turns it into a discard with ``DROP_QUEUE``.

Discards (``bj_disc_req_t``) pass through a two-entry FIFO. When it is full
the frame register holds its frame, and the arbiter takes nothing new. Because
a refused enqueue must be written into that FIFO in the cycle its answer
arrives, an enqueue is only offered while the FIFO has a free slot beyond the
one a pending answer may need. Once offered, the request stays valid and
stable until it is taken.

Every outcome retires the frame. At most one outcome happens per cycle,
because a discard from the frame register waits in the cycle an answer is
due. The outcome is registered, so ``retire_o`` and ``stat_o`` pulse one
cycle after the discard push or the answer.

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning
   * - ``retire_o[s]``
     - one pulse per frame of stream s enqueued or discarded
   * - ``pending_o[s]``
     - results received for stream s less frames discarded, refused by every
       queue or linked (see below)
   * - ``stat_o``
     - ``valid``, ``enqueued`` and the drop cause of that outcome

The pending count of a context does not fall at the retire pulse of a
stored frame that had a copy accepted. It falls when the queue manager
reports that the frame's last accepted copy is linked (``link_done_i``, with
the frame's stream in ``link_stream_i``, one cycle after the link), so a
frame that waits in the linker still holds back a cut-through frame of its
own context. For example, a class 6 broadcast of port 0 that waits behind
the 16 copies of two other broadcasts keeps port 0's count at 1, and a class
6 unicast right behind it is stored even though its egress is idle. A
discard, a refusal by every queue and the end record of a cut-through frame
lower the count with the retire pulse. A discard and a link of the same
context can come in one cycle, and the count then falls by two. The receive
credit still returns with the retire pulse, so the count can run up to two
above ``COMMIT_DEPTH``: one frame in the linker and the next one answered.

A unicast stream of good frames leaves at one per cycle. A discard that
follows an enqueue loses one cycle.

Express first
~~~~~~~~~~~~~

The queue manager links one copy per cycle, so four 10 Gb/s ports sending
preemptable broadcast of 64 octets offer about 1.3 copies per cycle and keep
commit behind for as long as they send. Round-robin over all 18 contexts
would then fill the express FIFOs too, and express frames would be dropped
at receive. With express first, an express frame waits only for the frames
already taken ahead of it, and those are limited as well: a preemptable
frame is taken only while the preemptable frames between the arbiter and the
end of the frame register have fewer than 16 copies in all (counted from
their ``dest``). Without that budget the police FIFO could hold ten
broadcast frames, and an express frame behind them would wait about 70
cycles. With it, an express frame waits for at most 24 preemptable copies
(15 plus one broadcast) and the copies of the express frames ahead of it.
Unicast preemptable traffic never reaches the budget, because the police
FIFO holds ten frames.

We chose strict priority and give the preemptable group no bound of its
own. Any share reserved for it would be taken from express frames, and
express multicast alone can use the whole linker. Preemptable frames wait
only while an express frame is ready in every cycle, which express unicast
at line rate can't do (the nine express contexts deliver at most about 0.8
frames per cycle), so in practice preemptable frames lose throughput to
express frames but are not stopped. A preemptable context that is held too
long fills its own FIFO and drops at receive (``RX_DROP_COMMIT_FULL``), which
is the isolation we want.

Cut-through decision
~~~~~~~~~~~~~~~~~~~~

``bj_commit_ct`` sits in front of the context FIFOs. It registers every
forwarding result together with the conditions that follow from the result,
the port configuration and the gate times (express ingress, ``CT_ENABLE`` on
both sides, express class at every egress, no meter, no filter or gate that
could still discard the frame, egress no faster than ingress, ``ttc`` long
enough for 9,216 octets plus 128 ns). In the next cycle
it adds the conditions that change every cycle: the context's pending count
is 0, every egress has ``ct_idle_i`` set and no enqueue in the last 16
cycles, no offer is waiting on the enqueue port, and the ingress ring still
holds the frame's first beat (see below). When all hold, the
frame cuts through. Its enqueue (``desc.cut`` 1, ``len`` and ``cells`` 0)
takes the enqueue port from that cycle, ahead of the frame register, and the
result goes into its context FIFO with ``cut`` set. The queue manager always
takes a cut-through request at once, so the decision cycle is the handshake
cycle. The decision does not look at ``enq_ready_i``, which keeps the queue
manager's ready out of the request's select path. A request that is not
taken (only possible before the queue manager's ``init_done_o``) waits in a
register and is offered until it is, and meanwhile the frame register
neither enqueues nor lets a frame leave.
Results therefore reach the FIFOs, and the pending counts, one cycle later
than they leave forwarding.

The filter and gate check uses two flag vectors from ``bj_psfp``,
``psfp_filter_hold_i`` (256 bits, ``BLOCK_OVERSIZE`` or ``BLOCKED``) and
``psfp_gate_hold_i`` (64 bits, an octet limit, ``CLOSE_ON_INVALID_RX`` or a
held closure). Both are registered in ``bj_psfp``, and commit picks one bit of
each by the result's ``filter`` and ``sgate`` when ``psfp`` is set. Without it
a frame that PSFP discards at its end record, for example over a gate's octet
limit, would be counted as discarded but still be on the wire.

The result carries no head cell, so we keep the head cell of every express
header of a network port in a FIFO per port (``hdr_take_i`` and
``hdr_head_i``, eight entries each, which the receive credit bounds) and pop
it with the result.

The ring of the ingress keeps the last 64 beats, and a claimed frame is
replayed from its first beat. We therefore refuse the claim when the
ingress record (``ct_count_i``, the ``count`` part of the progress record)
shows this frame, by its tag, with more than ``CT_CLAIM_MAX_BEATS`` (48)
beats in the decision cycle. The margin of 16 beats covers the beats that
arrive between the decision and the start of the replay. A frame refused for
this reason alone (every other condition holds) is stored and forwarded, and
``ct_late_o`` pulses one cycle after the decision, which the management
block counts in ``CT_LATE_COUNT``. A record that already shows the next
frame of the context means this frame has ended, and it cuts through as
before.

With the answer one cycle after the handshake, ``ct_claim_o[e]`` pulses for every port
whose copy was accepted, and ``stat_o`` counts the frame, as enqueued when a
copy was accepted and as ``DROP_QUEUE`` otherwise. The answer neither
retires the frame nor discards anything. A flag per context remembers
whether a copy was accepted. When the frame's end record reaches the frame
register, the frame leaves like a discard, without a count. It is discarded
only when no copy was accepted, since otherwise the copies read and free
every cell, and it requests learning when a copy was accepted and the frame
is good. A context has at most one cut-through frame in commit, because a
frame cuts through only with nothing pending before it.

Queue manager
-------------

There are 72 queues, one per port and class (queue index ``8 * port +
class``), all linked lists over one pool of ``NUM_DESC`` entries. An entry row
holds a descriptor and the index of the next entry. Each
queue (``bj_qm_queue``) keeps its head and tail index, its frame and cell
counts and its head descriptor in flops.

Entries and lists
~~~~~~~~~~~~~~~~~

The tail entry of every queue is an empty placeholder. To link a copy, we
write the copy's descriptor together with a newly allocated entry as ``next``
into the tail row, and the new entry becomes the tail. A link is therefore one
full-row write and never has to read or patch the previous row. After reset
queue q owns entry q as its tail, so 72 entries are never free and the idle
free count is ``NUM_DESC - 72`` (16,312).

Free entries come from ``bj_qm_free``. Entries never used since reset are
handed out by a bump pointer starting at 72, and returned entries go through
a FIFO in a second RAM. A six-entry flop FIFO in front keeps one entry ready
every cycle across the three-cycle RAM read. Nothing has to be initialized,
and ``init_done_o`` rises in the first cycle after reset.

Entry and free RAMs
~~~~~~~~~~~~~~~~~~~

Both RAMs are 16,384 deep and need one read and one write per cycle. Built
from the 128 x 64 register-file tiles, the entry RAM took 256 tiles on one
address net, and the free RAM 128. We build both from eight single-port
banks instead (``bj_ram_banked``), with the bank picked by the low three index
bits. At full size a bank of the entry RAM is three ``fakeram7_2048x39``
macros and a bank of the free RAM is one, so an address net drives at most
three macros, 32 in all instead of 384.

Requests are registered before the banks, and the read always gets its bank.
A write that meets the read in its bank goes into a small park (four entries
for the entry RAM, six for the free RAM) and is written in a later cycle when
its bank is free. A read of a parked entry is answered from the park, so the
banked RAM behaves like a two-port RAM whose read data comes three cycles
after the read. The park is drained oldest first, one entry per cycle next to
the new write.

For the entry RAM, ``wready_o`` drops while the park holds so many writes
that two more might not fit, and the link waits in that cycle. With random
entry indices a write meets the read in one cycle in eight at most, and the
park is usually empty again in the next cycle, so the link rarely waits.
Without refills (no pops) nothing meets a write, and unicast links every
cycle. The
free RAM's pointers step through the banks in order, so a write that loses its
bank is written in the next cycle and its park never fills (asserted).

Enqueue
~~~~~~~

The whole admission decision is made in the handshake cycle. A copy to port p
is a candidate when p is in ``dest`` and queue (p, ``qclass``) passes both
thresholds:

* cells in the queue + ``desc.cells`` <= ``queue_cell_threshold[qclass]``,
* frames in the queue + 1 <= ``queue_frame_threshold[qclass]``.

The candidates are then checked against the available entries, which are
the free entries less those already promised to copies still waiting to be
linked, and against the express reserve (``cfg_i.desc_reserve``). A copy is
express or preemptable by ``PORT_PREEMPT`` of its port for ``qclass``, read
in the handshake cycle. The express candidates are accepted when their
number fits in the available entries. The preemptable candidates are
accepted only when all candidates of the frame fit and leave at least the
reserve available, so a frame with a preemptable copy never takes a reserved
entry and a frame whose copies are all express may take the last one.
When only the express test passes, the express copies are accepted and the
preemptable ones refused. With a reserve of 0 this is the old rule except
for that split. Both tests live in ``bj_qm_free`` next to the available
count, and each compares the late candidate count with a value made from
flops only (``avail - reserve`` is formed from the count and the register),
so the check keeps its depth. The accept set, and with it the fanout, is
final at this point, and the available count is lowered by the fanout right
away. Queue counts also
include accepted copies that are not yet linked, so the next check sees them.
A queue adds an accepted copy to its counters in the cycle after the
handshake and meanwhile adds it back at ``frames_o`` and ``cells_o``. That
keeps the adders off the accept path, which then only loads flops.
Every refused copy pulses ``tail_drop_o[p][qclass]`` together with the
answer.

Accepted copies are linked one per cycle, lowest port first, from a link
register that holds the frame. ``enq_ready_o`` is low while that
register holds more than one copy still to link, so a frame with n copies
holds off the next one for n - 1 cycles, and in the rare cycle in which the
entry RAM's write park is too full to take a link. Unicast frames are
otherwise taken every cycle.

Cut-through copies
~~~~~~~~~~~~~~~~~~

A cut-through request (``desc.cut`` set) is always taken, whatever the
linker is doing, and its copies never pass through the link register. Every
copy is written into its queue's head cache in the handshake cycle, with the
fanout and the port's edit, so it shows at ``head_valid_o`` one cycle later,
together with the answer and the claims. The linker waits in that cycle.
The queues are empty because commit only cuts through to idle sides, and we
make sure of it in the check: a copy is a candidate only when its queue has
no frame (``queue_frames_o`` 0, which also counts copies still to be
linked). A copy whose queue is not empty is refused like a tail drop, which
can only happen when ``PORT_PREEMPT`` changes just before the decision.
The thresholds apply as usual, with 0 cells.

A cut-through copy takes no entry from the pool, because it is popped
straight from the cache and the queue's tail placeholder stays where it is.
The pool check does not apply to it, ``free_desc_o`` does not change, and
its pop returns nothing. A stored copy that arrives behind it is linked into
the list as usual and is refilled into the cache after the pop. Before this
path existed, a 3-copy cut-through frame behind an 8-copy broadcast waited up
to 9 cycles for the linker.

Head caches and refills
~~~~~~~~~~~~~~~~~~~~~~~

A copy linked into a queue with nothing cached and nothing in RAM goes
straight into the head cache. Otherwise the cache is refilled from the head
row. One arbiter over all 72 queues grants one service per cycle, and a
grant does two things: it reads the head row if the queue's cache is empty,
and it writes the queue's last popped entry into the free FIFO. The row
arrives three cycles after the read, is placed in the cache, and its ``next``
becomes the new head.

A pop (``pop_i`` while ``head_valid_o``) clears the cache and parks the
popped entry in the queue until its next grant. While an entry is parked the
queue takes no copy straight into its cache, so it never parks more than one.
A popped head is replaced five cycles later at the earliest. Because of the
single read port the whole block refills at most one head per cycle, so a
full pool drains in about ``NUM_DESC`` cycles.

.. list-table::
   :header-rows: 1

   * - Status output
     - Meaning
   * - ``queue_frames_o[p][c]``
     - accepted copies of queue (p, c) not yet popped
   * - ``free_desc_o``
     - entries available to the enqueue check (free, not promised). Popped
       entries are counted again once their grant returns them.
   * - ``tail_drop_o[p][c]``
     - one pulse per refused copy, one cycle after the handshake

Checks
------

The RTL asserts the FIFO bounds and tag pairing of every context, the
stability of the enqueue and discard requests, exactly one answer per
enqueue, one outcome per cycle, and in the queue manager that every entry is
accounted for::

    available + queued + parked + 72 == NUM_DESC

together with the free list holding exactly the available plus the promised
entries, and counts that never go below zero. Cut-through copies in the
head caches are left out of the sum because they own no entry. Simulation builds
(``BJ_ASSERT_ON``) also keep a shadow state for every entry (free, tail,
queued, returning) and a sequence number for every linked copy. A link must
take a free entry and write a tail, a return must free a popped entry, and
each queue must pop its copies in sequence.

``tb_commit`` drives results and end records in random order and timing on
all contexts within the adapter's credit, with receive errors, drop causes,
random accept masks (all-zero included) and back-pressure on both outputs.
It checks every enqueue request, discard, retire pulse, statistic and pending
count against its own model. A stand-in linker takes the accepted stored
frames in order and links their copies at random speed (slowly in one
phase), and the model expects no cut-through while a frame of the same
context is in it. The run fails unless more than 20 candidates were held
back that way. It also models which context may be taken in
each cycle (express first, round-robin in each group), and drives progress
records around 48 beats so that cut-through frames are refused as late, or
cut at exactly 48 beats, and checks ``ct_late_o``. Every policing request is
compared field by field with the model in the cycle its frame is taken, the
preemptable copy count in every cycle, and the testbench's policing answers
(drops, yellow, holds) must come back as discard causes, yellow descriptors
and frames held at the head. ``tb_queue_manager`` runs unicast and multicast
traffic with random pops against tight thresholds, fills the pool with
unicast frames at one per cycle, sends multicast into the nearly empty pool,
and drains. It checks accept masks, tail drops, FIFO order and the contents
of every head (fanout and edit included), the frame counts, and that every
entry is free again at idle. Cut-through requests arrive in the random
phases and in a phase of back-to-back broadcast. The test checks that each
is taken in the cycle it is offered, even while the linker is busy, that
its copies are at their heads one cycle later, that a copy to a busy queue
is refused, and that the copies take no entry from the pool. The accept mask
is checked against the reserve rule of ``doc/interface.rst`` for every free
count the returns in flight allow. A last phase runs 40 rounds at the
reserve: pops release a few entries more than a new random reserve (1 to 200)
under new random express classes, and with the free count exact the test
sends frames whose copies leave exactly the reserve or one entry less,
express copies that take the last free entry or one more, and multicast with
express and preemptable copies, until the pool is empty.
