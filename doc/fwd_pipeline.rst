Forwarding pipeline
===================

The forwarding pipeline (``bj_fwd_pipeline``) takes one header per cycle from
the 18 receive contexts and returns its forwarding result exactly ``FWD_LAT``
(8) cycles after the header handshake. It never stalls. Each table is read in
one fixed stage, so every stage holds a different header and the results leave
in the order the headers came in. The forwarding rules themselves are those of
the interface specification.

Arbitration
-----------

The arbiter (``bj_fwd_arbiter``) has two round-robin arbiters of nine
contexts each, one for the express contexts (even streams) and one for the
preemptable ones. When any express context waits, the express group wins,
except that while a preemptable header waits we count the express grants
made past it, and after ``EXPRESS_RUN`` (2) of them the next grant goes to
the preemptable group and the count starts again. An express header then
waits at most 13 cycles and a preemptable one at most 27, which the
``fwd_arbiter`` proof shows. A run of one, which alternated the groups, let
an express header wait 17 cycles, and the cut-through path is short of
cycles (see "Latency" under "Cut-through" in the interface specification).

The grant is registered, so ``hdr_ready_o`` never depends on ``hdr_valid_i``
in the same cycle. In cycle t we pick the winner among the contexts that have
valid set and are not being served in cycle t, and that winner sees ready in
cycle t+1. A source must hold valid until it is served, so a granted context
always transfers. The round-robin pointer of a group moves past the winner at
the grant. For example, when preemptable context 3 is the only one waiting in
cycle t and express context 6 raises valid in cycle t+1, context 3 is served in
cycle t+1 and context 6 in cycle t+2. A header therefore waits at least one
cycle, and one context can't be served in two cycles in a row.

Nothing holds the arbiter. Table commands never take a header slot, because
every table that a lookup reads has a copy of its own for them (see "Table
copies" below).

Pipeline stages
---------------

Cycle t is the header handshake. Each stage's registers are loaded at the end
of its cycle.

======= ================================================================
Cycle   Work
======= ================================================================
t       Select the granted header (AND-OR over the 18 contexts)
t+1     Parse DA, SA, C-tag, PCP and VID, apply the port's VID and accept
        rules, detect link-local and directed frames, read the VLAN table
t+2     Compute both FDB set indices from the FID and the DA or SA
t+3     Read the set of the DA in copy A and the set of the SA in copy B
t+4     Compare the key with all four ways of each set
t+5     Read the multicast group of a DA hit on a group entry, take back
        hits on entries that an aging scan has just removed
t+6     Destination mask, drop cause, reason and per-port edits
t+7     Stream filter, gate drop and IPV from PSFP join the result
t+8     ``res_valid_o`` and ``res_o``
======= ================================================================

Every header reads every table in its stage, even a directed or trapped one, so
a table slot depends only on whether the stage holds a header.

PSFP (``doc/psfp.rst``) identifies every header that is neither directed nor
trapped in parallel. We hand it the tuple at t+1 and get the filter, gate
state and IPV back at t+7. A closed gate turns a frame that would be
forwarded into a ``DROP_STREAM_GATE`` drop, and an open gate with an IPV
replaces ``qclass``. The table bus commands for targets 5 to 7 are left to
PSFP, so the pipeline neither takes nor answers them.

At t+4 we also report the DA and SA hits (set and way) to the aging hit
bits and decide the ``learn`` flag of the result, which then travels with
``sa`` and the VLAN's ``fid`` to t+8.

Table copies
------------

A lookup reads the VLAN table at t+1 and the multicast groups at t+5 in every
cycle that holds a header, so at full load those read ports have no free
cycle. ``bj_fwd_index_table`` therefore keeps two copies of its table. Both
take every write (initialization and table writes) in the same cycle
through one shared write port. The lookup copy is read only by the pipeline
and the command copy only by table reads, which start in the command's first
cycle and answer in the next. The PSFP filter table is built the same way.
The cost is a second VLAN table of 4,096 x 30 bits (two
``fakeram7_2048x39`` macros), a second multicast table (4 tiles of
``fakeregfile_128x64``) and a second filter table (2 tiles).

A write reaches both copies in one cycle, so a header whose lookup reads the
entry after the write sees the new entry, as before.

The VLAN table is deep enough for the single-port 2048x39 macros, so both of
its copies are single-port RAMs. The command copy is never read and written
in one cycle. The lookup copy takes a write only in a cycle without a
lookup, so when a VLAN write command starts we skip one header grant. That
frees the VLAN read slot two cycles later, and the write is done within
three cycles of its start instead of one. A header waits one cycle for
every VLAN write, and the rate of table commands makes this negligible.
The multicast and filter tables are too shallow for those macros and keep
their two-port tiles, so their writes never wait.

FDB layout and hash
-------------------

A row of the FDB holds a whole set, four ways of 72 bits each (valid, static,
dest, group, FID, MAC), so one read returns the set and one write replaces it.
There are three copies with the same entries. Copy A serves the DA lookup,
copy B the SA lookup and copy C the update engine. Each copy is read and
written in the same cycle, so it is built as ``bj_ram_lvt``: two single-port
copies of eight ``fakeram7_2048x39`` macros and a live-value table of one
flop per set that names the copy holding the newest row. A read goes to that
copy and a write in the same cycle to the other one, so the timing is that
of a two-port RAM (data one cycle after the read, and a read in the cycle of
a write to its set gets the old row). Copy C also holds three
aging bits per way (``bj_fdb_age_t``), so its row is 300 bits wide instead of
288. The set index is

::

  h   = mac[10:0] ^ mac[21:11] ^ mac[32:22] ^ mac[43:33] ^ {7'b0, mac[47:44]}
        ^ fid[10:0] ^ {10'b0, fid[11]}
  set = h[FDB_SET_W-1:0]

where ``mac[47:40]`` is octet 0 of the address. It is computed once per
header, in its own stage, so the FDB addresses come straight from flops. In
the reduced build (``FDB_SETS`` = 256) the top bits of ``h`` are dropped.

Update engine
-------------

``bj_fwd_fdb_engine`` is the only writer of the FDB. Every change is a
read-modify-write of one set, and there are three kinds of work:

- table commands (read, write, delete, and each set of a flush),
- learn requests from the learn FIFO,
- aging scan steps, one per set.

An operation goes through three stages. In E0 it is picked and reads its set
from copy C (a scan step also reads the hit bits). In E1 the engine compares
the key with the four ways, finds the lowest free way and builds the new row.
In E2 it writes the row into all three copies and sends the events and the
table response. Copy C has its own read port, so the engine never waits for
a free lookup slot and a new operation can start every cycle.

Two operations on one set must not overlap, because the second would decide
on a row the first has not written yet. E0 therefore skips any candidate
whose set is in E1 or E2. Scan and flush steps walk the sets in order, so
they never collide with themselves. Learns into one set go at one per three
cycles, which is the case the FIFO overflow test uses.

E0 picks in this order:

1. a pending table read, write or delete,
2. otherwise a learn or a walk step (flush if one runs, else scan), taking
   turns when both are ready.

The turn-taking is what gives the learn latency bound of the specification.
With 16 requests ahead, each needing at most three cycles of set hazard and
one cycle given to the walker, a request is written within 67 cycles of
entering the FIFO. The specification states 80 to leave room for table
commands.

An insert of a present key updates that way. An insert of a new key takes the
lowest invalid way, or fails with err (for learning, ``learn_drop_full``)
when all four are valid. Learning leaves static and group entries alone. An
assertion checks every set the engine writes for a duplicate key.

Learning
--------

The ``learn`` flag is set at t+4 from the SA lookup, the ingress port's
``learn_enable`` and the parse results. Commit sends a ``bj_learn_req_t``
for every flagged frame that was accepted by the queue manager, from a
register one cycle after the accept. The engine computes the set of the key
as the request enters its 16-entry FIFO, so the hazard check at E0 only
compares registered set numbers. A request that finds the FIFO full is
dropped and raises ``learn_drop_fifo`` the next cycle.

The stream gate of the last stage can still drop a flagged frame. It leaves
the flag set, and commit sends no request for that frame because the frame is
never accepted. A testbench of the pipeline alone must drive ``psfp_look_i``
(``tb_fwd_learn`` and ``tb_fwd_pipeline`` tie it to zero), because a random
value there can close the gate for every header.

A learned entry gets the port as its destination, static and group clear.
A learn for a key present at another port is a station move and raises
``moved``. A learn for a key present at the same port only refreshes its
aging bits, which can happen when two frames with one new SA are both
forwarded before the first learn is written.

Aging
-----

Aging needs a "used" bit per entry that lookups set at up to two entries per
cycle while a scan reads and clears them. Each lookup side (DA, SA) has two
banks of hit bits in ``bj_fwd_age_hits``. Lookups set bits in the bank of
the current period and the scan reads and clears the bank of the period
before, so every bank has exactly one writer at a time.

A bank is one ``bj_fwd_hit_ram``, a register file with a write mask. Its
64-bit word holds the four way bits of 16 consecutive sets, so the word
address is the set number without its low four bits. A hit writes a single
bit under the mask, a scan step clears the four bits of its set, and the
scan read picks the set's four bits out of the word a cycle later. At full
size a bank is 128 words and fills exactly one ``fakeregfile_128x64`` tile.
We wrote this wrapper because ``bj_ram_tp`` has no write mask, and without
one a hit would have to read the word before writing it, which the scan's
read port can't spare. The earlier layout, one 2,048-bit RAM per way, kept
the 32,768 bits in flops.

``bj_fwd_age`` counts the period (``AGE_PERIOD`` times 1,024 cycles). At
each tick it flips the bank parity and starts a scan. A tick that falls due
while a scan runs waits for it, so the scan that clears a bank always
finishes before that bank takes hits again.

A scan step for a set looks at each valid dynamic way. We call the way used
when its bit is set in the old bank, in the current bank, in a hit recorded
during the step's own E0 or E1 cycle, or when the period has just changed.
Then:

========================================= ================================
Aging bits of the way                     Action
========================================= ================================
``fresh`` and ``born`` = current parity   None (written in this period)
``fresh``, or used                        Clear ``fresh`` and ``idle``
``idle``, not used                        Remove the entry
Otherwise                                 Set ``idle``
========================================= ================================

Writes and learns set ``fresh`` and record the bank parity in ``born``. We
need ``born`` because an entry written after the tick but before the scan
reaches its set must not count as used in the period before. An entry is
removed by the third scan after its last use, which gives the window of the
specification (more than 2P, at most 3P plus the scan length). Hit bits left
behind by a removed entry can only make a new entry in that way look used in
the period of its own write, which ``fresh`` already does.

A change of ``AGE_PERIOD`` restarts the timer and forces every way to count
as used until the end of the first scan that starts after the change. That
covers the rest of a scan already running and keeps the 2P lower bound
after aging is turned on with entries that were idle before.

A lookup that reads a set in the cycle of the scan step's E0 read, or in the
two cycles after it, still finds an entry that the step removes, because the
write comes at E2. Its hit is recorded two cycles after the read, too late
for the step, which decides at E1 on the hits recorded up to then. We let
the age-out win. The engine reports the ways that each scan write removes
(``removal_o``) and the pipeline keeps the reports of the last three cycles.
At t+5 a DA or SA hit on a reported way is taken back, so the DA counts as
unknown and the SA asks to be learned again. The window is exact. A lookup
after the cycle of the write reads the new row, and one before E0 is counted
by the step.

Several entries of a set can age out in one step, but ``aged`` is one bit.
The engine counts removals and sends one pulse per cycle while the count is
not zero.

Flush
-----

A flush command starts the flush walker, which visits every set once and
removes the ways that match the selection. Flush steps replace scan steps
while the flush runs, so a scan is delayed by the flush length. The removed
entries are counted and returned in the response, which goes out with the
last step, at most ``2 x FDB_SETS`` + 64 cycles after the command. Learns
keep taking turns with the flush.

The table bus takes one request at a time. The response comes at most this
many cycles after the request handshake:

================================= ======
Command                           Cycles
================================= ======
VLAN or multicast write           2
VLAN read                         3
Multicast read                    3
FDB write, delete or read         8
FDB flush                         4,160 (576 reduced)
Rejected request (err)            2
================================= ======

Table responses
---------------

=================== ==============================================================
Request             Response
=================== ==============================================================
VLAN, MCAST read    ``rdata`` holds the entry in the write layout, err clear
VLAN, MCAST write   ``rdata`` zero, err clear
FDB write           ``rdata`` zero, err when the key is new and its set is full
FDB delete          ``rdata`` zero, err when the key is absent
FDB flush           ``rdata[15:0]`` entries removed, err clear
FDB read            entry, found, way and set as the specification gives them.
                    A miss returns found clear, the set, and zero elsewhere
Other               err set, nothing changes. This covers a VLAN index of 4,096
                    or more, a group index of 512 or more and an operation a
                    table does not have. Other targets never see ready
=================== ==============================================================

Tables and lookups in flight
----------------------------

A VLAN or group entry is one RAM word, and an FDB set is one RAM word that the
engine writes into all three copies in one cycle. A lookup reads each word once, so it sees an entry
either before or after a write, never a mix. A header whose lookups straddle a
write can see the old VLAN entry together with the new FDB set, because these
are different entries. The testbench accepts either outcome for a header
within a few cycles of a write, and only then.

Open points of the rules
------------------------

The rules leave a few cases open. We resolved them as follows:

- Any FDB hit gives the entry's destination, whether the DA is unicast or
  multicast. A group entry gives its group's port mask and a unicast entry
  gives its port. A broadcast DA always floods.
- A unicast entry with a port number of 9 or more gives no port, so the frame
  is dropped with DROP_NO_DEST.
- A directed host frame goes to the enabled ports of ``host.dest``, and is
  dropped with DROP_NO_DEST when none is left. A trapped frame goes to port 8
  even when port 8 is disabled.
- ``reason`` follows the lookup even for a dropped frame (FLOOD or FORWARD),
  and is FORWARD for directed frames.
- Edits are KEEP on every port that is not in ``dest``.
- ``res.vid`` and ``res.pcp`` follow the parse rules for every frame, trapped
  and directed ones included.
- The port configuration is sampled in stage 1 (PVID, accept rules, ingress
  filter, default PCP) and stage 6 (port enables).

Initialization
--------------

After reset a counter walks all 4,096 addresses and writes zero to the VLAN
table, the multicast groups, every FDB set and every hit bit (smaller tables see their
addresses more than once). ``init_done_o`` rises after 4,096 cycles. Until
then ``hdr_ready_o`` and ``tbl_ready_o`` stay low.

Verification
------------

The unit testbench (``dv/unit/fwd/tb_fwd_pipeline.sv``) drives random headers
from all contexts at light and full load, and checks each result against a
model of the forwarding rules. In one phase every context has a header
waiting in every cycle while VLAN and multicast reads and writes run back to
back, and a cycle in which no header is taken fails the test, except the
one grant that each VLAN write skips. It checks the latency and order of
results, the grant of every cycle against a model of the arbiter (skipped
grants included), the learn fields of
every result and every table response against a table model. The FDB tests
include keys built to collide in one set. It runs with random initial state,
in both the full and the reduced build.

The live-value RAM behind the FDB copies has its own testbench
(``dv/unit/common/tb_ram_lvt.sv``). It drives random reads and writes,
mostly to four hot addresses, and checks every read against a reference
array with two-port timing. About a quarter of its reads meet a write to the
same address in the same cycle.

A second testbench (``dv/unit/fwd/tb_fwd_learn.sv``) plays commit for the
learn requests and keeps six contexts sending headers every cycle, so it can
check that a header is taken in every cycle throughout. It covers:

- learning off, group SA, new SA, the DA lookup of a learned key and FIDs
  kept apart,
- station move, a known SA on its own port, static entries,
- two frames with one new SA and back-to-back requests for one key,
- a full set, and forty requests in forty cycles into one set (FIFO
  overflow, with the sum of the three outcomes checked),
- the learn latency bound with the FIFO loaded and a scan running,
- flushes by port, by FID, by both and all, with and without static
  entries, against a model, and a flush while learns stream in,
- aging at ``AGE_PERIOD`` 5 with keys kept by DA hits, by SA hits and by
  being static, idle keys learned and written, and four idle keys in one set
  (the removal window of each is checked by polling, and the ``aged`` count),
- hits around a removal: 128 idle keys, each probed once near the removing
  scan's step on its set. The test measures the lookup cycle against the
  step's read, and requires a probe before it to be forwarded with a kept
  entry and one at or after it to flood with the entry gone. Offsets from -2
  to 3 must all occur,
- turning aging off.

``make test`` runs it at full size. It also passes in the reduced build,
which has to be built by hand with ``-DBJ_REDUCED``. The aging window check
takes its scan bound from ``FDB_SETS``, so it holds at both sizes.
