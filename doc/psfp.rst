Per-stream filtering and policing
=================================

PSFP (``bj_psfp``) works in two places. While a header passes the forwarding
pipeline, we identify its stream, read the stream filter and sample the
filter's stream gate, and the result joins the forwarding result in its last
stage. At commit, every frame taken from a receive context goes through a
fixed policing pipeline that checks the maximum SDU, the gate closures and
octet limit, and the flow meter, and returns a drop cause. The rules and entry
layouts are in the interface specification, section "Per-stream filtering and
policing". This note explains how the unit meets them.

The unit has five parts.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``bj_psfp``
     - Table commands, header path, policing stages 1, 2 and 8, statistics
   * - ``bj_psfp_sid``
     - Stream identification, 256 entries in flops in their compared form
       and a RAM copy of the entries for table reads
   * - ``bj_psfp_wildcard``
     - ``WILDCARD``, ``ENABLE`` and ``PRIORITY`` of the 256 filters in flops,
       and the wildcard match by PCP
   * - ``bj_psfp_gate``
     - Gate closures, octet counts and limits, the register region
   * - ``bj_psfp_meter``
     - Flow meter parameters and state in RAM, the read-modify-write pipeline

The stream filters are a ``bj_fwd_index_table`` (256 x 36 bits), the same
wrapper the VLAN table uses.

Header path
-----------

Cycle t is the header handshake in the forwarding pipeline. The pipeline
builds the identification tuple from its parse stage and passes it with the
frame's DEI.

======= ================================================================
Cycle   Work
======= ================================================================
t+1     Tuple from the parse stage (``look_valid_i``, ``look_key_i``)
t+2     Compare the tuple with all 256 entries, register the match vector
t+3     First hit in each group of 16 entries, and its handle
t+4     First group with a hit gives the handle
t+5     Read the filter at the handle, or at the wildcard filter
t+6     Sample ``sgate_i`` of the filter's gate
t+7     ``look_o`` joins the result, which leaves at t+8
======= ================================================================

So the forwarding latency stays 8 cycles. Directed and trapped frames are not
looked up. A filter with ``ENABLE`` 0, or no filter at all, leaves
``look_o.psfp`` low and the result untouched.

``bj_psfp_wildcard`` runs beside the identification in the same four stages.
At t+2 it compares the header's PCP with the priority of every filter that has
``ENABLE`` and ``WILDCARD`` set, and the same two-level priority encoder finds
the lowest such filter by t+4. At t+4 the filter index is the stream handle
when identification hit, and the wildcard filter otherwise. An identified
header whose own filter has ``WILDCARD`` set is not filtered, which is checked
on the entry read at t+5. The wildcard flags are 256 x 4 flops, and the
compare is a 3-bit equality per filter.

An entry matches when it is valid and every care bit of the tuple equals its
key bit. We keep each entry in flops in its compared form, built once when
the entry is written. The tuple bits other than the EtherType (TAGGED, PCP,
VID, SA and DA, 112 bits) go in 56 pairs, and for every pair the entry holds
the set of the four values that match, so a pair whose bits are both masked
holds all four, and a pair with both bits cared for holds exactly one. The
EtherType keeps its 16 key bits and its one care bit. ``MODE`` 1 fixes the
care bits to DA and VID (plus TAGGED when ``TAGGED_CARE`` is set) before the
sets are built. At t+1 each pair of the header's tuple is decoded to one of
four lines, so the compare of a pair is an AND-OR of four bits, and an entry
matches when all 56 pairs, the EtherType and the valid bit agree. For
example, a DA mask of 0xFFFFFFFFFFF0 leaves the two lowest pairs of the DA
with all four values, and every pair above holds only the value of its two
key bits.

The flops keep 241 bits per entry for the compare, the valid bit and the
8-bit handle. The masks and mode as written go to a ``bj_ram_sp`` copy of 256
whole entries (one ``fakeram7_256x256``), and a table read is answered from
there, so the flops have no read mux.

A write loads the entry one cycle after the command. The command registers
the built entry once, and a one-hot load word and its inverse for the 256
entries, so every entry bit takes the new value through one AND-OR of its
own value and the registered entry. The compare and the handle read happen
in different cycles, so a write that changed both at once could show a
lookup the old key with the new handle. To avoid that, we load the compared
form and the valid bit in one cycle and the handle one cycle later. A lookup
compared before the load reads the old handle, and one compared after it
reads the new one. A lookup therefore sees a written entry from the second
cycle after the command.

The wildcard flags are compared at t+2 and the table is read at t+5, so a
filter write that landed in both at once could give a header old flags and a
new entry. A filter write therefore loads the flags in its first cycle and the
table three cycles later. A header that compared the old flags reads the old
entry, and one that compared the new flags reads the new entry, which the
assertion ``PsfpWildcardEntryFits`` checks.

The filter table is a ``bj_fwd_index_table``, so a table read of a filter
goes to the command copy and never waits for a lookup slot.

Policing path
-------------

Commit takes at most one frame per cycle (cycle P) and offers PSFP a
``bj_police_req_t`` built from the frame's result and end record. The
``early_drop`` bit marks a frame already lost to a receive error, the VLAN
rules or an empty destination set. A frame whose header saw a closed gate
comes with ``res.drop`` set to ``DROP_STREAM_GATE``, which commit passes on
as ``gate_closed``.

======= ================================================================
Cycle   Work
======= ================================================================
P+1     Maximum SDU check, gate limit and length registered, meter RAM
        reads
P+2     Gate check (closures, octet count, closure set), meter stage 1
P+3     Meter stage 2, partial products
P+4     Meter stage 3, credits
P+5     Meter stage 4, committed sum and overflow
P+6     Meter stage 5, clamped buckets
P+7     Meter stage 6, color and token take
P+8     ``pol_valid_o``, ``pol_drop_o``, ``pol_yellow_o`` and ``stat_o``
======= ================================================================

Frames without a filter pass through with ``DROP_NONE``, so commit gets an
answer for every frame, in order. ``pol_yellow_o`` is set for a frame that
its meter colored yellow and that is not discarded. Commit keeps it with the
drop cause in its verdict FIFO and writes it into the ``yellow`` bit of every
descriptor of the frame. The transmit editor then sets DEI in the C-tag of a
yellow copy that leaves tagged: in the pushed TCI, in a rewritten priority
tag, and in a kept frame whose octets 12 and 13 are 0x8100. Such a copy is
treated as edited, so its FCS is computed again. Cut-through frames are never
metered, and the editor ignores the bit for them.

Commit holds the frame in a FIFO of ``POLICE_LAT`` + 2 entries until its
answer comes (``doc/commit_queue.rst``).

Oversize block
~~~~~~~~~~~~~~

``BLOCK_OVERSIZE`` and ``BLOCKED`` of the 256 filters are kept in flops
beside the filter table, because commit knows a frame's filter but not its
entry. At P+1 the frame's ``BLOCKED`` bit is read with a 256-way mux and ORed
into the maximum SDU check, and a frame that fails the length check itself
with ``BLOCK_OVERSIZE`` set sets ``BLOCKED`` at the next edge. The next frame
is at P+1 one cycle later at the earliest, so it already sees the block. A
filter write loads ``BLOCK_OVERSIZE`` and clears ``BLOCKED`` in its own cycle,
and a block set in that cycle wins. A filter read returns ``BLOCKED`` from the
flops, and the table itself always holds 0 in that bit.

Gate check
~~~~~~~~~~

The gate check is a one-cycle loop on flops. The octet count of the frame's
gate is read with a 64-way mux, added to the length and compared with the
room (limit less length) that was computed a cycle earlier, so frames of one
gate can follow each other every cycle with no forwarding. A tick of the gate
clears its count in the same edge as a frame counted in that cycle, and the
tick wins. A closure set in the cycle of a reopening register write also
wins.

Flow meters
~~~~~~~~~~~

Parameters (100 bits) and state (129 bits: both token counts, the tick of the
last update and ``MARK_RED``) are two ``bj_ram_tp`` of 256 words. The tick is
a 48-bit count of 16-cycle periods from reset. The arithmetic follows the
specification without rounding:

* stage 1: ticks since the last update, saturated at 2^32 - 1,
* stage 2: four 16 x 24 partial products of ticks and rates,
* stage 3: credits, saturated at 2^41 - 1 so that a saturated credit still
  fills both buckets,
* stage 4: committed sum, its overflow over CBS (as a signed difference),
  excess sum,
* stage 5: both buckets clamped, the overflow added to the excess bucket only
  with ``CF``,
* stage 6: color from the incoming color, ``MARK_RED`` and two 41-bit
  subtractions, and the tokens taken.

The state is written back from the first history entry, one cycle after stage
6. A frame reads the RAM at P+1 and the write of a frame of the same meter up
to 7 cycles ahead has not landed yet, so we forward from the frames in flight.
Stage 1 finds the nearest earlier frame of the meter at distance d (1 to 7)
and takes its tick as the last update. Because nothing in the pipeline
stalls, that frame stays d stages ahead, and its new state is in history
entry d - 3 when our frame is in stage 4 (d of 3 or more) or in history entry
d - 1 when our frame is in stage 6 (d of 1 or 2). Only stage 6 depends on the
frame one cycle ahead, so the loop is one subtraction and a mux.

With d of 1 or 2 the state skips the refill stages, which is exact only when
no tick boundary falls between the two frames. We make sure of it at the
request: when the frame offered at P has the same meter as a frame at P+1 or
P+2 (distance 1 or 2) and the prescaler is in its last two counts, PSFP
raises ``pol_hold_o`` and commit waits. A flood on one meter therefore loses
two cycles in 16. This is a combinational path from commit's grant through the
meter compare back to its arbiter, about 2.5 ns by estimate.

A meter table command raises ``pol_hold_o`` as well, waits until the meter
pipeline is empty and then reads or writes both RAMs. A write resets the
state (full buckets, ``MARK_RED`` clear, last update now).

Table commands
--------------

``tbl_ready_o`` is high only for targets 5, 6 and 7, after initialization and
when no command is open. The forwarding pipeline leaves those targets alone.
Every command ends with one response pulse, and ``tbl_rsp_o`` is zero outside
it, so the top level ORs the responses of the units.

.. list-table::
   :header-rows: 1

   * - Command
     - Cycles from handshake to response
   * - Stream identification write
     - 2
   * - Stream identification read
     - 3
   * - Filter write
     - 5, because the table is written three cycles after the wildcard flags
   * - Filter read
     - 3 with no lookup in the filter slot, more under traffic
   * - Meter read or write
     - 2 or 3 when commit is idle, up to 10 more while frames are policed
   * - Illegal operation or index
     - 2, with ``err``

After reset the unit clears the filter table, the identification copy and
both meter RAMs in 256 cycles and then raises ``init_done_o``. The valid bits
of the identification entries and all gate registers are flops with reset.
The key, care and handle flops have none, because a clear valid bit hides
them.

Registers
---------

The gate registers answer on the register bus one cycle after the request.
Addresses from 0x4400 to 0x4FFF and writes to ``GATE_OCTETS`` answer with
``err``.

Verification
------------

The unit testbench ``tb_psfp`` drives ``bj_psfp`` alone and checks every
lookup and every policing answer against a reference model written from the
specification (the model reads the unit's tick counter for the time base).

.. list-table::
   :header-rows: 1

   * - Part
     - Stimulus
   * - Tables
     - Zero after reset, read back of written entries, illegal indices and
       operations, ready only for the PSFP targets, one response pulse
   * - Identification
     - DA plus VID with TAGGED, a masked DA entry and an all-match entry of
       lower priority, then 256 random entries over a small key pool, and
       20,000 cycles of lookups while 600 entries are rewritten
   * - Filters and gates
     - Random gate state and IPV changes under lookups
   * - Wildcard filters
     - Three wildcards of one priority (the lowest enabled wins) and a
       disabled one, an identified stream with its own filter and one whose
       filter is a wildcard, then random filters and sparse identification
       entries with 800 rewrites under 20,000 cycles of lookups. A lookup
       within 10 cycles of a write may see the old or the new filter
   * - Yellow verdict
     - ``pol_yellow_o`` against the model on every policed frame, every
       passed frame of an excess-only meter marked, no dropped yellow frame
       marked
   * - Reset
     - A lookup and a frame offered just before reset: no lookup result and
       no gate octets right after it, every gate count zero after
       initialization
   * - Policing
     - 45,000 random frames on 2 to 8 meters and gates, back-to-back frames
       of one meter, meter writes under traffic
   * - Meter rates
     - 20,000-cycle windows, passed octets against the configured rates
       within 1 % and two frames: committed only, excess only, both, drop on
       yellow, coupling off and on, mark all frames red. Under the flood at
       least 14 frames in 16 cycles must be taken
   * - Gates
     - Invalid receive closure and reopening, octet limit with and without
       the closure, ticks, back-to-back frames against the limit, maximum SDU
       ahead of a closed gate, register errors
   * - Oversize block
     - An early-dropped oversize frame and a frame at the limit do not block,
       one frame above the limit blocks its filter and 20 back-to-back
       frames behind it are discarded, a filter without the enable is not
       blocked, ``BLOCKED`` reads back, and a filter write clears it

Results of the runs made with wildcard filters and yellow marking in place:

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``tb_psfp``, seeds 1 to 6
     - Pass, about 613,500 checks each
   * - ``tb_tx_port``, seeds 1 to 8, with a phase of yellow frames of every
       kind and edit
     - Pass
   * - ``tb_commit``, seed 1 (PSFP tied off)
     - Pass
   * - Top-level ``smoke``, ``tables``, ``table_reads``, ``vlan_edits``,
       ``ct_edit``, ``ct_cond_psfp`` and every ``psfp_*`` test of
       ``dv/tests/tests.txt``
     - Pass

No top-level test checks the DEI of a yellow frame or a wildcard filter yet.

Two design questions come from this testbench. The window test showed that
skipping the refill for every frame close behind another one of its meter
starves a meter under a continuous flood, which is why the stall above
exists. The overlap test accepts the old or the new result for a lookup
within 10 cycles of an identification write, and a version of the unit that
writes the handle together with the key fails it.

Limits
------

* A wildcard filter takes only frames that match no identification entry. An
  identified frame whose own filter is disabled is not handed to a wildcard.
* The octet count is the count of the interval in progress at commit, which
  can differ from the interval in which the header sampled the gate.
* The per-filter counters live in management, and the register bus of the
  region is not connected at the top level until management routes it.
