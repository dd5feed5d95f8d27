Verification
============

The top-level testbench drives the switch through its ports only and predicts
every outcome from the interface specification. It is built once with
Verilator, and each test is a run of the same binary with ``+TEST=<name>``,
``+SEED=<n>`` and a cycle budget (``+CYCLES=<n>``) taken from
``dv/tests/tests.txt``. A test prints ``PASS <name>: <n> checks`` or stops at
the first mismatch with ``$fatal``. Measured figures are printed one per line
as ``FIGURE <name> <value> <unit>``.

Testbench
---------

The harness (``dv/tb/tb_top.sv``) has the clock, a two-stage reset
synchronizer model, the DUT and the bus-functional models.

.. list-table::
   :header-rows: 1

   * - Model
     - Behaviour
   * - Receive MAC (``bj_tb_rx_mac``)
     - One wire per network port at the configured line rate, with 20 octets
       of preamble and gap per frame. Express and preemptable frames share the
       wire, and a preemptable frame is cut for a waiting express frame once
       its fragment has 60 octets and at least 64 octets remain, so frames
       under 124 octets are never cut. Each side has a 256-octet receive FIFO
       that fails the test when it overflows.
   * - Transmit MAC (``bj_tb_tx_mac``)
     - A 128-octet FIFO per side, drained onto one wire at line rate.
       ``tready`` falls when the FIFO is full, when a test stalls the port,
       or at random. The merge cuts a preemptable frame by the same rules
       for a waiting express frame or under ``hold_req_o``, but only while
       ``preempt_active_i`` is high. It measures express blocking, idle wire
       time and underruns.
   * - Management BFM
     - 64-bit host source with the sideband held for the whole frame, and a
       sink that checks the sideband is constant within a frame.
   * - AXI4-Lite master
     - One read and one write in flight. It records the handshake cycle of
       each access, which the time model needs.

The reference model (``bj_ref_model`` in ``dv/tb/bj_tb_pkg.sv``) keeps its own
copy of the registers and tables. It is called when a frame's first beat is
accepted and predicts the drop cause or, for every egress port, the frame
octets after the edit, the class, the side and the host sideband. It counts
what the receive, error and commit counters must read. The scoreboard matches
frames by an id the testbench writes into the first four payload octets. A
frame must be expected at that egress, equal the prediction octet for octet,
carry a good FCS and no ``tuser``, and be the oldest outstanding frame of its
class and receive context. At the end nothing may be outstanding, the
counters must match, and every charge, queue and descriptor must be back to
its idle value.

Test frames are built by ``dv/scripts/gen_frames.py`` with scapy from fixed
seed names into ``dv/tests/cases/``. Each line holds the length, the
``tuser`` flag, the FCS flag and the octets. The testbench sets the addresses,
the VID and the id, and recomputes the FCS (keeping it bad where the file says
so).

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
     - Status
   * - ``regs``
     - Reset value, access and response of every address in the map, write
       and read back with byte strobes, SLVERR on unmapped and read-only
       addresses, refused ``SPEED`` 3 and nanosecond values, read and write
       meeting on one address, an access in the first cycle after reset,
       ``INIT_DONE`` within 16,384 cycles with no stream active before it,
       ``hold_req_o`` timing after ``PORT_CTRL`` writes
     - Registers, Clock and reset
     - Passes
   * - ``time``
     - Counter rate, ``SET`` with a carry, ``STEP`` forward and back,
       ``SET`` with ``STEP``, ``CAPTURE`` with either, a new increment
     - Time counter
     - Passes
   * - ``tables``
     - VLAN and MCAST write and read, FDB insert, update, lookup fields and
       hash set, full set, delete, ``IRQ_STATUS`` and ``irq_o``, a command
       written while ``BUSY``
     - Table registers
     - Passes
   * - ``smoke``
     - Unicast through static entries on every port at every legal speed,
       64 to 1,518 octets and jumbo frames to 9,216
     - Forwarding, Transmission
     - Fails at the idle check (``FREE_DESC``), all else passes
   * - ``unicast_all``
     - Every port, the host included, to every other port
     - Forwarding, Ordering
     - Fails at the idle check (``FREE_DESC``), all else passes
   * - ``flood_mcast``
     - Broadcast, unknown unicast, multicast groups, traps to the host with
       sideband and timestamp, directed host frames, a disabled port
     - Forwarding, Management port
     - Fails at the idle check (``FREE_DESC``), all else passes
   * - ``vlan_edits``
     - Membership, ingress filter, acceptable frame types, PVID and default
       PCP, push, pop and rewrite with FCS, tagged 64 to 67-octet frames
       padded to 64 at an untag port
     - Forwarding, DR10
     - Fails at the idle check (``FREE_DESC``), all else passes
   * - ``errors``
     - ``tuser``, bad FCS, runts, oversize frames, frames ending on the
       first beat, a disabled port, and their counters
     - Stream format
     - Fails at the idle check (``FREE_DESC``), all else passes
   * - ``preempt_suspend``
     - Express frames arriving while the same port's preemptable frame is
       suspended on its receive wire, both bound for one egress
     - Requirements corner case
     - Fails at the idle check (``FREE_DESC``), all else passes
   * - ``hold``
     - No preemptable frame starts under ``SW_HOLD``, release resumes,
       preemption going inactive under hold, ``PORT_PREEMPT`` changed under
       traffic
     - Transmission
     - Fails at the idle check (``FREE_DESC``), all else passes
   * - ``express_delay``
     - Cycles from ``exp_eligible_o`` to the express first beat with
       preemptable frames in progress, all eight ports together, at most 8
     - Express delay, DR5
     - Worst delay 3 cycles over 240 frames. Fails at the idle check (``FREE_DESC``)
   * - ``tput_64``, ``tput_65``, ``tput_imix``
     - Every egress at 100% of line rate over 200,000 cycles with
       store-and-forward unicast permuted between ports of equal speed, no
       drop
     - Throughput target, DR8
     - Every egress at 100% (IMIX 99.999% or better). Fails at the idle check (``FREE_DESC``)
   * - ``reset_traffic``
     - A broadcast storm fills the buffer, counters add up, reset under
       traffic, an access in the first cycle after it, then traffic again
       with every frame accounted for
     - Requirements corner case, Clock and reset
     - Fails at the idle check (``FREE_DESC``), all else passes
   * - ``dr1_pool``
     - Multicast into a nearly empty descriptor pool, lost copies match the
       drop counters, every cell and descriptor free at idle
     - DR1
     - Fails at the idle check (``FREE_DESC``), all else passes

Failures
--------

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
     - Seen
   * - Descriptor count at idle
     - Any traffic test, ``FREE_DESC`` read at idle (also right after
       initialization)
     - 16,384, the size of the pool
     - 16,312. With 2,040 frames of eight copies queued it reads 1 to 3

Every other check of the traffic tests passes before the idle check is
reached, including the counters and the free cells at idle.

Assumptions
-----------

Where the specification leaves a choice open, the model takes the following
view.

* Bits outside a register's fields read as zero. ``TBL_INDEX`` and
  ``TBL_WDATA`` have no stated reset value and are not checked before they are
  written.
* A frame of 16 octets or fewer counts as ``RX_DROP_SHORT`` even on a
  disabled port or with ``tuser`` set. A receive error decides the commit
  outcome ahead of a VLAN or no-destination drop.
* The ``FREE_CELLS`` value at idle is whatever the switch shows after
  initialization, because the receive contexts hold cells in advance. The
  tests compare against that value rather than 16,384.
* The write handshake of an AXI4-Lite write is the later of its address and
  data handshakes.
* Host frames that are not directed take their class from the PCP, and the
  sideband class only picks the receive context of port 8.
* The model does not predict admission, commit-full or tail drops, which
  depend on timing. Tests that expect none keep multicast below one queued
  copy per cycle, so host frames are sent at most one per 32 cycles. The
  storm and pool tests check instead that every missing copy is matched by a
  counted drop (``TAIL_DROP``, or a whole-frame drop times the copy count).

The MAC transmit FIFO holds 128 octets unless ``+TX_FIFO=<octets>`` says
otherwise. A larger FIFO is useful to tell a slow egress from a starved one.
