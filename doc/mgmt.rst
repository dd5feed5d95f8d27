Management unit and time counter
================================

``bj_mgmt`` is the register block of the switch. An AXI4-Lite slave turns bus
accesses into one register write port and one register read port, and three
blocks behind it own disjoint parts of the address map. Each block answers the
addresses it owns, and an address that nobody owns gets SLVERR. The time
counter lives in ``bj_time_gate``, which will later also hold the gate lists.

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
   * - ``bj_mgmt_counters``
     - Statistics counters and the read-only status registers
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

Table commands
--------------

A write to ``TBL_CMD`` copies the target, operation, ``TBL_INDEX`` and
``TBL_WDATA0`` to ``TBL_WDATA2`` into the request register and sets ``BUSY``.
Later writes to the data registers do not change a command in flight. The
request is raised on the table bus once ``init_done_i`` is high and is held
until ``tbl_ready_i``. The response may come in the handshake cycle or any
cycle after it. It clears ``BUSY``, loads ``ERR`` and ``TBL_RDATA0`` to
``TBL_RDATA2`` from the response, and sets ``IRQ_STATUS.TBL_DONE`` (and
``TBL_ERR`` when ``err`` is set). Note that ``TBL_RDATA`` is loaded on every
command, so after a write or delete it holds whatever the table returned.

A ``TBL_CMD`` write that arrives while ``BUSY`` is set is accepted on the bus
but is not done until the previous command has finished, so its write response
is held back for that time. Reads go on as usual meanwhile, which lets software
poll ``BUSY``.

A command with a target above 2 or operation 3 is not sent. It finishes in the
cycle after it is started (or after ``init_done_i`` rises) with ``ERR`` set and
``TBL_RDATA`` cleared, and raises ``TBL_DONE`` and ``TBL_ERR`` like any failed
command.

``irq_o`` is ``|(IRQ_STATUS & IRQ_ENABLE)`` from flops. A table completion in
the same cycle as a write-one-to-clear of its bit leaves the bit set.

Counters and status
-------------------

Every counter is a 32-bit flop register that wraps and clears only at reset.
An event pulse in cycle t is visible to a read whose handshake is in cycle
t + 1 or later.

.. list-table::
   :header-rows: 1

   * - Registers
     - Source
   * - ``RX_FRAMES_EXP``, ``RX_FRAMES_PRE``
     - ``rx_stat_i[2p].frame``, ``rx_stat_i[2p+1].frame``
   * - ``RX_DROP_*``, ``RX_ERR_*``
     - The matching bit of both contexts of the port, added (up to 2 a cycle)
   * - ``TX_FRAMES_EXP``, ``TX_FRAMES_PRE``
     - ``tx_frame_i[2p]``, ``tx_frame_i[2p+1]``
   * - ``TAIL_DROP[c]``
     - ``tail_drop_i[p][c]``
   * - ``COMMIT_COUNT[d]``
     - ``commit_stat_i`` when valid, d = 0 when enqueued, else ``drop``
   * - ``FREE_CELLS``, ``FREE_DESC``, ``CTX_USED``, ``CLASS_USED``,
       ``QUEUE_FRAMES``
     - The inputs of the same name, read as they are

All twelve ``COMMIT_COUNT`` registers exist. The causes that commit never
reports read zero.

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

Verification
------------

``tb_mgmt`` builds and runs ``sw/regs_dump.c`` with ``cc`` through
``$system`` (its output goes to ``+dump_dir``, by default
``build/unit/tb_mgmt``) and checks every register's reset value, access type
and mask against the RTL. It then covers byte strobes, unmapped addresses,
each SLVERR case, the ``cfg_o`` timing, a read and a write meeting in one
cycle, table commands against a responder with random ready and latency
(including a command before ``init_done``, a second command while busy and an
illegal target), the counters and status inputs, and the time control timing
with ``bj_time_gate`` attached. ``tb_time_gate`` compares the counter with a
model every cycle for 400,000 cycles with sets, forward and backward steps
across second boundaries and a reset in the middle of the run.
