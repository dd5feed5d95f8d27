Management unit and time counter
================================

``bj_mgmt`` is the register block of the switch. An AXI4-Lite slave turns bus
accesses into one register write port and one register read port, and the
blocks behind it own disjoint parts of the address map. Each block answers the
addresses it owns, and an address that nobody owns gets SLVERR. Most blocks
answer in the cycle of the access. The statistics counters and the two regions
owned by other units answer a few cycles later. The time counter lives in
``bj_time_gate``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``bj_mgmt_axil``
     - AXI4-Lite slave with one open write and one open read
   * - ``bj_mgmt_regs``
     - Global and port configuration, interrupt status and enable, time
       registers and the time control pulses. Drives ``cfg_o``,
       ``time_ctl_o`` and ``irq_o``.
   * - ``bj_mgmt_table``
     - ``TBL_*`` registers and the table bus master
   * - ``bj_mgmt_status``
     - Read-only live status (``FREE_CELLS``, ``CTX_USED`` and the like)
   * - ``bj_mgmt_stats``
     - Statistics: event decode, six counter groups, counter reads, snapshot
       and ``STATS_CLEAR``
   * - ``bj_mgmt_stat_merge``
     - Per-row event accumulators and their round-robin arbiter
   * - ``bj_mgmt_stat_ram``
     - Counter RAM of one group with its read-modify-write pipeline
   * - ``bj_mgmt_ts``
     - Egress timestamp FIFOs and their registers
   * - ``bj_mgmt_fwd``
     - Register bus master for one region of another unit (two instances)
   * - ``bj_time_gate``
     - Time of day counter

AXI4-Lite slave
---------------

Address and data of a write are taken independently. When one arrives alone
it is kept in a holding register, and the write is done in the cycle in which
the second one is accepted. That cycle is what we call the write handshake. The
register changes at the end of it, so ``cfg_o`` shows the new value in the next
cycle. The write response is valid from the cycle after the write, and no new
address or data is accepted until the response has been taken. A read is
decoded straight from ``araddr`` in the cycle of its handshake and the data is
registered, so ``rvalid`` rises one cycle later. Because the read samples the
registers before the write in that cycle lands, a read and a write to one
address in the same cycle return the old value.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Write (address and data together)
     - Read
   * - t
     - ``awvalid``, ``wvalid``, both ready, register written at the end
     - ``arvalid``, ready, register sampled
   * - t + 1
     - ``bvalid``, new value visible on ``cfg_o``
     - ``rvalid`` with the data
   * - t + 2
     - next write can be accepted, if the response was taken in t + 1
     - next read can be accepted, if the data was taken in t + 1

``awready``, ``wready`` and ``arready`` depend on state only, never on the
valid inputs, and they are high from the first cycle after reset. The byte
offset of the address (bits 1 and 0) is not decoded, and the byte strobes are
merged into the old register value before any check.

A write gets SLVERR, and changes nothing, in these cases:

* the address is unmapped, or the register is read-only (counters, status,
  ``TIME_CAP_*``, ``TBL_RDATA*``, ``ID``, ``VERSION``, ``STATUS``),
* ``PORT_CTRL`` of port 4 to 8 would get ``SPEED`` 3 after the strobes are
  applied (a write that leaves the speed byte alone is fine),
* ``TIME_SET_NS`` or ``TIME_STEP_NS`` would hold 1,000,000,000 or more.

A read of an unmapped address returns 0 with SLVERR.

A read that the owner cannot answer at once (a counter, or an address in the
gate or filtering region) raises ``rd_wait`` in its handshake cycle. The slave
then drops ``arready`` and waits for the owner's one-cycle answer
(``rd_ack`` with data and error), which it registers into ``rvalid``. A write
to a region of another unit is held with ``wr_hold`` until that unit has
acknowledged it, in the same way as a ``TBL_CMD`` write while ``BUSY``.

Table commands
--------------

A write to ``TBL_CMD`` copies the target, operation, ``TBL_INDEX`` and the
eight ``TBL_WDATA`` words into the request register and sets ``BUSY``. Later
writes to the data registers do not change a command in flight. The request is
raised on the table bus once ``init_done_i`` is high and is held until
``tbl_ready_i``. The bus is shared: every unit that holds a table answers its
own targets and drives zeros otherwise, and the top level ORs the readies and
the responses. The response may come in the handshake cycle or any cycle after
it. It clears ``BUSY``, loads ``ERR`` and all eight ``TBL_RDATA`` words, and
sets ``IRQ_STATUS.TBL_DONE`` (and ``TBL_ERR`` when ``err`` is set). Note that
``TBL_RDATA`` is loaded on every command, so after a write or delete it holds
whatever the table returned.

A ``TBL_CMD`` write that arrives while ``BUSY`` is set is accepted on the bus
but is not done until the previous command has finished, so its write response
is held back for that time. Reads go on as usual meanwhile, which lets software
poll ``BUSY``.

A command that no unit would answer is not sent, because nothing would ever
raise ``tbl_ready_i`` for it. That is a target of 8 or more, a target whose bit
in ``tbl_present_i`` is clear, or a flush (operation 3) of anything but the
FDB. Such a command finishes in the cycle after it is started (or after
``init_done_i`` rises) with ``ERR`` set and ``TBL_RDATA`` cleared, and raises
``TBL_DONE`` and ``TBL_ERR`` like any failed command. The top level drives
``tbl_present_i`` as a constant with one bit per table that the build holds.

Register bus
------------

Each of the regions 0x2000 to 0x3FFF (gate engine) and 0x4000 to 0x4FFF
(stream filtering) has a ``bj_mgmt_fwd`` that sends an access as a one-cycle
``wr`` or ``rd`` pulse on ``bj_reg_req_t`` and waits for the ``ack`` pulse of
``bj_reg_rsp_t``. The pulse leaves in the cycle after the AXI handshake, and
the unit must ack 1 to ``REG_ACK_MAX`` (16) cycles after it. When a read and a
write are both waiting, the read goes first. If no ack has come 16 cycles after
the pulse, we answer the access ourselves with SLVERR (and read data 0). This
keeps the AXI slave alive when a unit is absent, so the top level simply ties
the response of a missing unit to zero. A late ack after that point would be
taken for the next access, so a unit must never ack later than 16 cycles.

Interrupts
----------

``irq_o`` is ``|(IRQ_STATUS & IRQ_ENABLE)`` from flops. Every source other
than the table command is registered once on its way in, so a pulse in cycle t
sets its status bit at the end of cycle t + 1. A set in the same cycle as a
write-one-to-clear of its bit leaves the bit set. The receive and transmit
error sources are the OR of the matching flags of all 18 contexts.

Statistics
----------

The counters live in six RAMs, one per group, each row holding all counters
of one port, filter, gate or switch event as 64-bit fields.

.. list-table::
   :header-rows: 1

   * - Group
     - Rows x counters
     - Row bits
     - Front end
   * - Receive port
     - 9 x 22
     - 1,408
     - Accumulators, 9 rows
   * - Transmit port
     - 9 x 14
     - 896
     - Accumulators, 9 rows
   * - Transmit class
     - 9 x 24
     - 1,536
     - Accumulators, 9 rows
   * - Switch
     - 17 x 1
     - 64
     - Accumulators, 17 rows
   * - Stream filter
     - 256 x 5
     - 320
     - Direct, one outcome per cycle
   * - Stream gate
     - 64 x 2
     - 128
     - Direct, one outcome per cycle

Every event input is registered once. One frame outcome then becomes one
increment vector for its row, for example a received 70-octet multicast frame
on context 5 adds 1 to ``RX_FRAMES_PRE``, 70 to ``RX_OCTETS``, 1 to
``RX_MULTICAST`` and 1 to ``RX_SIZE_65_127`` of port 2 in one operation. So a
row is one RAM operation whatever the number of counters it touches.

Each group RAM is a ``bj_ram_tp`` with a read and a write in most cycles. In
synthesis a row of 64-bit fields becomes one ``fakeregfile_128x64`` tile per
field, so the receive, transmit and class groups take 22, 14 and 24 tiles
side by side, and their address nets drive that many macro pins. The port
groups use only 9 of the 128 words of a tile. A single-port macro would need
a second copy to keep the read and the write in one cycle, which costs more
area than the unused words, so we keep the tiles.

Read-modify-write pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~

``bj_mgmt_stat_ram`` takes one operation (row and increments) per cycle. The
RAM read is issued in cycle 0, the RAM data is registered in cycle 1, the sum
is formed in cycle 2 and written in cycle 3. The write is readable from
cycle 4, so an operation can miss the writes of the three operations before
it. We keep those three sums in stages 3 to 5 and take the newest one with a
matching row instead of the RAM data. The row compares are made one cycle
early, so cycle 2 is a 4-to-1 select and a 64-bit add.

Clearing (reset or ``STATS_CLEAR``) sets a stale bit for every row of the
group in one cycle. An operation on a stale row starts from zero and clears the
bit, and operations in flight at the clear are marked dead, so they neither
write nor forward. Because of this no RAM is walked at initialization, and the
counters read zero from the first cycle after reset. The group's accumulators
are cleared at the same time.

Accumulators
~~~~~~~~~~~~

The receive, transmit, class and switch groups have many sources that can fire
in one cycle (18 receive contexts, 72 tail-drop flags, five FDB pulses). Each
row has an accumulator that adds up its increments until the round-robin
arbiter sends it to the pipeline and restarts it from the events of that
cycle. A register read takes the pipeline first. Reads come at most once every
six cycles, so a waiting row is served within ROWS + 3 cycles (12 for a port
group, 21 for the switch group). A port adds at most two events per cycle per
counter, so a count field needs 6 bits (up to 63, we need 24) and the octet
fields 20 bits (up to 24 frames of 16,383 octets). The fields are asserted never
to overflow, so no event is lost under any traffic, not only at line rate.

A count field takes only the low 6 bits of its event and of the increment it
hands to the pipeline, and the event vector sets each field at a fixed index
with a narrow term per context (a frame flag, or the length masked by it).
This keeps every count adder 6 bits wide, both in the accumulators and in
stages 1 and 2 of the pipeline. An assertion checks that no event of a count
field has a bit above those 6. A field chosen by the cast or class of a
frame, or a 20-bit sum under a condition, would cost a 20-bit mux per
context and field.

The pipeline adds an increment to its 64-bit counter with a ripple-carry
adder over the 20 increment bits and an incrementer above them, in four
blocks of 11 bits whose carries skip a block that is all ones. A prefix
adder over all 64 bits of every field was most of the cells of a counter
group. We expect the ripple to take about a third of the cycle, but
management has not been synthesized with it yet. The octet sums of the two
sides of a port are ripple-carry adders for the same reason.

The filter and gate groups get at most one filtering outcome per cycle, which
goes straight into the pipeline. A read of these groups waits for a cycle
without an outcome. At line rate with 64-octet frames at most 0.77 frames per
cycle pass the whole switch, so such a cycle usually comes soon, but commit
can send an outcome in every cycle for as long as it has frames queued. A
read that has waited ``PSFP_GAP_WAIT`` (8) cycles therefore raises
``psfp_gap_o`` for one cycle. PSFP turns it into ``pol_hold_o``, so commit
takes no frame in that cycle, and the missing outcome reaches the counters
``PSFP_GAP_DELAY`` (``POLICE_LAT`` + 1, 9) cycles later, where the read takes
the free slot. The wait is asserted never to pass 17 cycles. Commit loses at
most one cycle per filter or gate counter read, and only when the outcomes
leave no free cycle by themselves.

Reads and snapshot
~~~~~~~~~~~~~~~~~~

A counter read is decoded in its handshake cycle into group, row and counter,
issued to its group as an operation with zero increments in the next cycle,
and answered from the sum in stage 3. With the answer registered, ``rvalid``
rises 6 cycles after the handshake. The read of a low word stores the high
word and the identity of the counter. A high word read of the same counter
returns the stored word, any other high word read returns its live value. The
older counter addresses decode to the same counters as low words.

An event in cycle t reaches its accumulator at the end of cycle t + 1 and is
issued by cycle t + 14 (t + 23 for the switch group). Any read issued after
that sees it through the RAM or the forwarding stages, so the 32-cycle bound
in the specification has some margin.

Egress timestamps
-----------------

``bj_mgmt_ts`` registers ``ts_evt_i`` and pushes each timestamp into its
port's ``bj_fifo`` of 8 entries (88 bits each, in flops). A timestamp that
finds the FIFO full is never offered to it, sets the port's ``OVERFLOW`` flag
and raises ``TS_OVERFLOW``. The register read of ``TS_SEC_HI`` pops the head
in its handshake cycle, and the read data is taken in the same cycle, so the
four words of one entry always match.

Status
------

``FREE_CELLS``, ``FREE_DESC``, ``CTX_USED``, ``CLASS_USED`` and
``QUEUE_FRAMES`` are the inputs of the same name, read as they are.

Time counter
------------

The counter holds 48-bit seconds, 32-bit nanoseconds and a 16-bit fraction and
adds ``{incr_ns, incr_frac}`` every cycle. ``bj_time_gate`` registers its
control input once and then runs the counter stage. To keep the nanoseconds
below 10^9 without a divide, the control stage adds the step offset to four
constants (+1e9, 0, -1e9 and -2e9) and the seconds step to -1, 0, +1 and +2.
The counter stage forms the four nanosecond sums side by side and keeps the
largest one that is not negative, together with the seconds of the same fold.
Two folds upward are needed because a forward step of almost a second on top
of almost a second, plus the increment, passes 2e9. The longest path is a
16-bit add for the fraction carry followed by a 34-bit three-operand add and a
4-way select.

The register file turns a ``TIME_CTRL`` write into one-cycle pulses on
``time_ctl_o``. ``SET`` clears ``STEP`` in the same write. With the write
handshake in cycle t, the timing is:

.. list-table::
   :header-rows: 1

   * - Cycle
     - What happens
   * - t
     - ``TIME_CTRL`` written
   * - t + 1
     - ``time_ctl_o.set`` or ``step`` high, capture pulse in the register file
   * - t + 2
     - Control registered in ``bj_time_gate``. ``TIME_CAP_*`` samples
       ``time_i`` of this cycle. The counter computes its next value with the
       set or step.
   * - t + 3
     - ``time_i`` shows the set value, or the old value plus increment plus
       step. ``TIME_CAP_*`` can be read.

A ``TIME_INCR`` write follows the same path, so the step from ``time_i`` in
cycle t + 2 to cycle t + 3 is the first one with the new increment. The
``TIME_SET_*`` and ``TIME_STEP_*`` registers are sampled by ``bj_time_gate`` in
cycle t + 1, so they must be written before ``TIME_CTRL``. Seconds wrap at
2^48 in both directions.

Register header
---------------

``sw/bj_regs.h`` gives every address, field mask, shift and reset value with a
``BJ_`` prefix. With ``BJ_REDUCED`` defined it gives the reset values and
count field widths of the reduced build. ``sw/regs_dump.c`` prints one line per
register (name, address, reset, access and mask, in hex). Access is ``RO``,
``RW``, ``W1C`` or ``WO``, and ``LIVE`` marks a read-only status value without
a reset value. The mask holds the writable bits of a ``RW`` register and the
bits that can be set in any other one. ``TBL_CMD`` is listed as ``RW`` with its
``TARGET`` and ``OP`` bits, and it also reads ``BUSY`` and ``ERR``.
``TS_STATUS`` is listed as ``W1C`` with its ``OVERFLOW`` bit. The dump stops
below the statistics block, whose counters are given by the ``BJ_STAT_*``
address macros and the counter index names.

Verification
------------

``tb_mgmt`` builds and runs ``sw/regs_dump.c`` with ``cc`` through
``$system`` (its output goes to ``+dump_dir``, by default
``build/unit/tb_mgmt``) and checks every register's reset value, access type
and mask against the RTL. The dump lists every register below 0x8000, and the
statistics block is checked by its own tests. It then covers byte strobes,
unmapped addresses, each SLVERR case, the ``cfg_o`` timing (new fields
included), a read and a write meeting in one cycle, table commands against a
responder with random ready and latency (a command before ``init_done``, a
second command while busy, absent targets, targets 8 and up, flushes, and
commands to targets that are present), and the time control timing with
``bj_time_gate`` attached.

For the statistics it drives every event input in every cycle (all 18 receive
and transmit contexts, random tail drops, one commit outcome, random FDB
pulses and a filtering outcome in up to every cycle, on one or eight rows)
for 6,000 cycles and compares all 64-bit counters of the port, class and
switch groups and the touched filter and gate rows with a model, so nothing is
lost at a load above line rate and back-to-back updates of one row are
forwarded. It places a value just below a carry into bit 32 through the RAM
and reads low and high words while the counter crosses it, clears single
groups and all groups, checks that an event in the handshake cycle of
``STATS_CLEAR`` counts and one in the cycle before does not, clears in the
middle of traffic, and measures the read latency (6 cycles in the test, 8
allowed). The testbench plays commit for ``psfp_gap_o``, leaving the outcome
``POLICE_LAT`` cycles after each request empty, and reads filter and gate
counters 120 times while an outcome comes in every cycle that commit is not
held. Every read
must answer within 23 cycles (it measures 23) and every count must still
match. It also checks each interrupt source, enable and clear, fills every
timestamp FIFO past overflow and reads it empty, and runs the register bus
against a responder with random latency of 1 to 16 cycles, with concurrent
accesses and with a silent unit. ``tb_time_gate`` compares the counter with a
model every cycle for 400,000 cycles with sets, forward and backward steps
across second boundaries and a reset in the middle of the run.

.. list-table:: Results of this version
   :header-rows: 1

   * - Run
     - Result
   * - ``tb_mgmt``, seed 1
     - Pass, 38,252 checks, filter and gate reads within 23 cycles under a
       full outcome stream
   * - ``make lint``
     - Clean
   * - ``make elab``
     - Not run for this version
   * - Top-level ``regs``, ``tables``, ``learn``, ``learn_aging``,
       ``psfp_ident``, ``psfp_filter``, ``psfp_meter``, ``irq``,
       ``egress_ts``
     - Pass
   * - Top-level ``stats_lines``
     - Fails at the snapshot step, on a counter the testbench model cannot
       know (a truncated frame on port 0). Listed in
       ``dv/tests/known_failures.txt``

Synthesis and timing of the new statistics pipelines have not been run. The
top level in this version feeds the transmit statistics with the frame pulse
only and ties the filtering, FDB, gate and timestamp events to zero, so the
top-level tests exercise the receive, commit and tail-drop counters only.
