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

The unit has four parts.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``bj_psfp``
     - Table commands, header path, policing stages 1, 2 and 8, statistics
   * - ``bj_psfp_sid``
     - Stream identification, 256 entries in flops
   * - ``bj_psfp_gate``
     - Gate closures, octet counts and limits, the register region
   * - ``bj_psfp_meter``
     - Flow meter parameters and state in RAM, the read-modify-write pipeline

The stream filters are a ``bj_fwd_index_table`` (256 x 32 bits), the same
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
t+5     Read the filter at the handle
t+6     Sample ``sgate_i`` of the filter's gate
t+7     ``look_o`` joins the result, which leaves at t+8
======= ================================================================

So the forwarding latency stays 8 cycles. Directed and trapped frames are not
looked up. A filter with ``ENABLE`` 0, or no hit, leaves ``look_o.psfp`` low
and the result untouched.

The match of one entry is ``valid && ((key ^ entry.key) & care) == 0``, where
``care`` is built from the entry's masks, or fixed to DA and VID (plus TAGGED
when ``TAGGED_CARE`` is set) in ``MODE`` 1. The compare and the handle read
happen in different cycles, so a write that changed both at once could show
a lookup the old key with the new handle. To avoid that, we write the key,
masks, mode and valid bit in one cycle and the handle one cycle later. A lookup
compared before the write reads the old handle, and one compared after it
reads the new one.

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
P+8     ``pol_valid_o``, ``pol_drop_o`` and ``stat_o``
======= ================================================================

Frames without a filter pass through with ``DROP_NONE``, so commit gets an
answer for every frame, in order. Commit holds the frame in a FIFO of
``POLICE_LAT`` + 2 entries until its answer comes (``doc/commit_queue.rst``).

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
     - 2
   * - Filter read
     - 3 with no lookup in the filter slot, more under traffic
   * - Meter read or write
     - 2 or 3 when commit is idle, up to 10 more while frames are policed
   * - Illegal operation or index
     - 2, with ``err``

After reset the unit clears the filter table and both meter RAMs in 256
cycles and then raises ``init_done_o``. The identification entries and all
gate registers are flops with reset.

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

Results of the runs made with the unit in place:

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``tb_psfp``, seeds 1 to 6
     - Pass, about 391,000 checks each
   * - ``tb_fwd_pipeline``, ``tb_commit`` (PSFP tied off)
     - Pass
   * - Top-level tests of ``dv/tests/tests.txt`` (tables empty, so no frame
       is filtered)
     - 19 of 19 pass, throughput tests at 100 %

No top-level test programs a PSFP table yet, because the management block
writes only 96 bits of table data and has no bus to the register region.

Two design questions come from this testbench. The window test showed that
skipping the refill for every frame close behind another one of its meter
starves a meter under a continuous flood, which is why the stall above
exists. The overlap test accepts the old or the new result for a lookup
within 10 cycles of an identification write, and a version of the unit that
writes the handle together with the key fails it.

Limits
------

* Yellow frames are forwarded with their DEI unchanged.
* Frames that match no entry are not filtered. There is no wildcard filter,
  and the filter does not look at the frame's priority.
* The octet count is the count of the interval in progress at commit, which
  can differ from the interval in which the header sampled the gate.
* The per-filter counters live in management, and the register bus of the
  region is not connected at the top level until management routes it.
