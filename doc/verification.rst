Verification
============

The top-level testbench drives the switch through its ports only and predicts
every outcome from the interface specification. It is built once with
Verilator, and each test is a run of the same binary with ``+TEST=<name>``,
``+SEED=<n>`` and a cycle budget (``+CYCLES=<n>``) taken from
``dv/tests/tests.txt``. A test prints ``PASS <name>: <n> checks`` or stops at
the first mismatch with ``$fatal``. Measured figures are printed one per line
as ``FIGURE <name> <value> <unit>``.

A test can run a second time at another seed. Its extra line in
``dv/tests/tests.txt`` carries a run name of the form ``<name>_seed<n>`` as a
fourth field (``learn 2 300000 learn_seed2``), so the run keeps a log of its
own, and the runner passes it on the test's own ``PASS <name>`` line. Unit
testbenches run at extra seeds the same way from the test list in the
``Makefile`` (``tb_fwd_learn_seed2``).

The same testbench is also built with ``BJ_REDUCED`` into
``build/top_reduced/Vtb_top``, and ``make test`` runs the lines of
``dv/tests/tests_reduced.txt`` on it. The testbench takes its sizes from
``bj_pkg``, so a run there is named ``<name>_reduced`` and passes on the
test's own ``PASS <name>`` line, unless its line gives a run name of its own.
Built side by side with one job each, ``make JOBS=1 build/top_reduced/Vtb_top``
took 16 minutes of CPU time, the same as the full binary, and its four runs
take under 15 s each.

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
       under 124 octets are never cut. Each side has a receive FIFO of 512
       octets at 25 Gb/s and 256 octets at lower speeds, and an overflow fails
       the test. A 25 Gb/s wire at line rate fails it already when the level,
       counted with the beat the switch may take in that cycle, reaches 512
       octets, and every test prints that peak (``rx_fifo_peak_25g``) beside
       the peak over all ports. So does ``tready`` low for more than 50 cycles in a row after
       initialization, the longest wait the interface specification allows.
       The beats taken by the switch are counted per side, so a test can
       assert reset at an exact beat.
   * - Transmit MAC (``bj_tb_tx_mac``)
     - A 128-octet FIFO per side, drained onto one wire at line rate.
       ``tready`` falls when the FIFO is full, when a test stalls the port,
       or at random. The merge cuts a preemptable frame by the same rules
       for a waiting express frame or under ``hold_req_o``, but only while
       ``preempt_active_i`` is high. It measures express blocking and idle
       wire time. When the wire needs the next octet of a frame that has
       started and no beat is there, the test fails, unless the testbench
       itself held ``tready`` low during that frame. While the switch's
       sampled ``preempt_active_i`` is low, a first beat offered on one side
       while the other side has a frame on the wire, or on both sides at
       once, fails the test. A test can take a port's frames aside instead
       of the scoreboard, for runts too short to carry an id.
   * - Management BFM
     - 64-bit host source with the sideband held for the whole frame, and a
       sink that checks the sideband is constant within a frame. A frame can
       ask the source to hold ``tvalid`` low for some cycles after its first
       beat.
   * - AXI4-Lite master
     - One read and one write in flight. It records the handshake cycle of
       each access, which the time model needs.
   * - Gate model (``dv/tb/bj_tb_gate_model.svh``)
     - Follows every port's gate lists from the register writes and
       predicts, for each cycle, the gate states, the time to close of the
       classes a test uses and ``hold_req_o``. A harness monitor compares
       ``hold_req_o`` with it in every cycle on the ports a test watches.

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
     - Passes
   * - ``unicast_all``
     - Every port, the host included, to every other port
     - Forwarding, Ordering
     - Passes
   * - ``flood_mcast``
     - Broadcast, unknown unicast, multicast groups, traps to the host with
       sideband and timestamp, directed host frames, a disabled port
     - Forwarding, Management port
     - Passes
   * - ``vlan_edits``
     - Membership, ingress filter, acceptable frame types, PVID and default
       PCP, push, pop and rewrite with FCS, tagged 64 to 67-octet frames
       padded to 64 at an untag port
     - Forwarding, DR10
     - Passes
   * - ``errors``
     - ``tuser``, bad FCS, runts, oversize frames, frames ending on the
       first beat, a disabled port, and their counters
     - Stream format
     - Passes
   * - ``preempt_suspend``
     - Express frames arriving while the same port's preemptable frame is
       suspended on its receive wire, both bound for one egress
     - Requirements corner case
     - Passes
   * - ``hold``
     - No preemptable frame starts under ``SW_HOLD``, release resumes,
       preemption going inactive under hold, ``PORT_PREEMPT`` changed under
       traffic
     - Transmission
     - Passes
   * - ``express_delay``
     - Cycles from ``exp_eligible_o`` to the express first beat with
       preemptable frames in progress, all eight ports together, at most 8.
       Beside it the staging wait of every express frame is reported
       (``express_staging_wait``). The specification does not bound it yet,
       so it is measured from what it does give: the frame's queue is empty,
       its gate open and its express side idle, so it is at the head of its
       queue from its enqueue, which we take as the earliest enqueue of a
       stored frame (16 cycles after its last beat in). The wait runs from
       there to the first cycle of ``exp_eligible_o``, so it also holds any
       wait of the last cell's write beyond the nominal 3 cycles. Every
       express frame must be measured
     - Express delay, DR5
     - Passes at seed 11 on the design before the bank wheel. Worst delay 4
       cycles over 240 frames, staging wait 8 to 15 cycles
   * - ``tput_64``, ``tput_65``, ``tput_imix``
     - Every egress at 100% of line rate over 200,000 cycles with
       store-and-forward unicast permuted between ports of equal speed, no
       drop. Each egress starts behind a standing queue of about three of
       the largest frames, and no idle octet is allowed in the window. The
       peak receive FIFO fill of each speed class is reported
       (``<test>_rx_fifo_peak_25g``, ``_10g``) and must stay under 512
       octets at 25 Gb/s and within 256 octets below
     - Throughput target, DR8, RV5
     - Passes. Every egress at 100% with no idle octet
   * - ``storm``
     - Broadcast and multicast storms of 64 to 9,216 octets from every port
       at 25 and 10 Gb/s, express classes on the express context and the
       others on the preemptable one. Every delivered frame is checked, every
       missing copy must be a counted drop, ``COMMIT_COUNT[0]`` and
       ``TX_FRAMES`` must match what left, and all cells come back
     - Stream format, Queues and admission
     - Passes on the bank rework. No underrun, receive FIFO peak 57 octets,
       1,491 missing copies all counted as drops
   * - ``start_align``
     - The gates of all eight network ports open together 24 times, with a
       frame of 1,000 to 3,000 octets waiting on both sides of every port.
       In the first 12 rounds every receive context stores the same frames,
       so the sixteen frames take their cells in the same banks if the
       contexts take cells in step from reset. In the other 12 each context
       first drops a random run of 0 to 7 cells. The sixteen starts of a
       round must lie within 8 cycles, and the transmit MAC model fails the
       test on any mid-frame gap. The management port has no gates and is
       left out. A side's first read waits for its own read lane wherever
       its head lies, so the case is reached on the bank wheel too
     - Stream format, Transmission
     - Passes at seed 66 and at seeds 1 to 19 (``start_align_seed1`` to
       ``start_align_seed19``)
   * - ``reset_traffic``
     - A broadcast storm fills the buffer, counters add up, reset under
       traffic, an access in the first cycle after it, then traffic again
       with every frame accounted for
     - Requirements corner case, Clock and reset
     - Passes
   * - ``dr1_pool``
     - Multicast into a nearly empty descriptor pool, lost copies match the
       drop counters, every cell and descriptor free at idle
     - DR1
     - Passes
   * - ``reset_tail``
     - Reset after exactly 8 beats of a 256-octet frame whose rest reads as a
       frame to 01-80-C2-00-00-0E, a register read in the first cycle after
       reset, the rest of the frame delivered after initialization with
       ``tuser`` low, then a frame and a trap through the same port. Run on
       port 0 express and port 5 preemptable
     - Clock and reset, Stream format
     - Passes
   * - ``queue_thresholds``
     - With two egresses stalled behind frames from another port, a burst of class 5
       into one of them against ``QUEUE_FRAME_THRESHOLD[5]`` of 4 and then
       ``QUEUE_CELL_THRESHOLD[5]`` of 10. The copies that would make the queue
       hold more are dropped, the queue reaching the threshold exactly is
       not, and a smaller frame after a drop can still fit. ``QUEUE_FRAMES``,
       ``TAIL_DROP`` of every port and class and ``COMMIT_COUNT[QUEUE]`` are
       read while held, the second egress fills its own class 5 queue to the
       threshold, class 1 passes the threshold with no drop, and a broadcast
       loses only its copies to the two full queues
     - Queues and admission, Ordering
     - Passes
   * - ``adm_thresholds``
     - With one egress stalled, frames of one size from each context
       against ``PORT_ADM_THRESHOLD`` (18 cells), ``CLASS_THRESHOLD[3]``
       (10 cells), a port threshold of 0, and reserves of 8 (express) and 0
       (preemptable). With frames of n cells and a limit L, at least
       ceil(L / n) frames must go in, because the count is below L before
       each of them, and at most floor(L / n) + 1, because one frame in flight
       may pass L. Nothing passes a limit of 0. ``RX_DROP_ADMISSION``, ``CTX_USED``
       and ``CLASS_USED`` are read while held, and every count, ``FREE_CELLS``
       (16,330) and the scoreboard are checked after release
     - Queues and admission
     - Passes. Both express contexts under the reserve of 8 took one frame
       beyond it (3 frames of 4 cells, 5 of 2 cells)
   * - ``gate_accuracy``
     - Lists of 1, 2 and 256 entries and of random lengths on the eight
       ports at once, entries of 100 to 400 ns (32 to 128 cycles) with
       random operations and gate states, and cycle times shorter, equal and
       longer than the intervals. ``hold_req_o`` is compared with the model in
       every cycle. Every frame start must follow a selection in an open
       cycle of its class, and after each opening of a class with frames
       waiting and an idle side, the first start comes exactly 4 cycles
       (preemptable) or 7 cycles (express, length-aware gating) later. A
       preemptable frame kept back by a hold must start in the cycle the
       hold falls, and some cycle of the 4 before the hold rose must have
       been able to select it
     - Scheduled traffic, Transmission
     - Passes at seed 21 in the suite run of ``make test``: 1,524 hold edges,
       945 first starts exact and 18,059 starts within their gates
   * - ``gate_swap_past``
     - Admin lists swapped mid-cycle with base times in the past. The CCT
       must be the base rolled forward to the first cycle start after the
       request plus the lead, a list without hold entries landing in the hold
       window of the old one drops hold at the CCT, and a list with hold
       entries raises it ahead of its CCT
     - Scheduled traffic, DR2
     - Passes. 101 hold edges and 43 first starts exact, 1,230 starts
       within their gates
   * - ``time_step_lists``
     - Offset steps of 7, -3 and 40 cycle times while lists of 100 to 300 ns
       entries run on every port. The step must be applied within 10,500
       cycles, the captured time must match, and gate changes and hold edges
       keep their cycles until each list restarts at its new cycle start
     - Offset step, DR4
     - Passes at seed 23 in the suite run of ``make test``: 1,860 hold
       edges, 1,836 first starts exact and 21,474 starts within their gates
   * - ``release_cancels_hold``
     - A release 100 ns ahead of a hold entry with a 200 ns advance leaves
       hold high, the same list with a 100 ns advance drops it, and a swap
       onto a list whose entry 0 is a short release keeps hold high
     - Hold and release, R5
     - Passes. 85 hold edges, 94 first starts exact, 667 starts within
       their gates
   * - ``lag``
     - With the time line on a 25 ns grid, a 100 ns express window at
       25 Gb/s must take one 192-octet frame (68 ns plus 32) in each cycle at
       the opening, and never a 193-octet frame. With preemption inactive on
       a 10 Gb/s port, neither side offers a first beat while the other
       side's frame is on the wire, and express frames beside 1,518-octet
       preemptable frames start only when they fit before the close. The test frames go in once the lists run, because until the
       CCT the admin gates are open and the time to close counts to the CCT,
       so frames queued earlier may leave at once. Frames of unknown length
       are not tested because cut-through is not in the design yet
     - Length-aware gating, R4
     - Passes. 40 exact-fit starts, none of the 3 over-long frames, 114
       express starts beside preemptable frames with preemption inactive
   * - ``preempt_inactive_hold``
     - Preemption goes inactive after each scheduled hold rises with a
       preemptable frame in flight. Up to the rise only 1,518-octet
       preemptable frames go to the port, so the hold cuts one in every
       cycle, and express frames come only while preemption is inactive. No
       express frame is selected beside the preemptable one, and none starts
       without room before its close
     - Preemption inactive, Hold and release
     - Passes. 12 of 12 switches with a preemptable frame in flight, 80
       express starts checked
   * - ``lag_hold_release``
     - Port 4 at 10 Gb/s, with classes 0 to 3 preemptable and preemption
       inactive, runs a list of 6,314 ns with a hold advance of 1,000 ns. Class
       0 is closed for 2,000 ns, all classes are open for 1,014 ns, a hold
       entry closes classes 0 to 3 for 1,500 ns, a release entry opens all
       for 300 ns, and classes 0 to 3 are closed for the last 1,500 ns. Early
       in each of 32 cycles port 5 sends one preemptable frame of 700 to 900
       octets, and every four cycles carry classes 0 to 3 once each. A class
       0 frame fits when its gate opens and is selected just before the hold
       rises, so its first beat waits past the release, where 300 ns are too
       short for it. Every first beat must come with its gate open, the hold
       low and a wire time that ends by the close, every frame must leave
       while the list runs, and at least 6 frames must have waited across a
       hold
     - Hold and release, Length-aware gating
     - Passes at seed 85 and at seeds 86, 87 and 88. At seed 85, 16 frames
       waited across a hold, all 8 class 0 frames among them, and each class
       0 frame left 3 cycles after its gate opened in the next cycle. Before
       the side checked a late first beat again, every class 0 frame was
       offered in the cycle the hold fell, the first (772 octets, 634 ns on
       the wire) at 114,515 ns with its gate closing at 114,814 ns
   * - ``lag_late_offer``
     - A frame whose first beat is kept back past the fourth cycle after its
       selection must be offered in the first cycle in which its gate is
       open, the hold is low and ``W + 10 <= ttc`` 3 cycles earlier holds.
       Each round queues a low class frame beside a higher class frame whose
       gate is closed while the low one can be selected. A frame that was
       selected before the hold or the close leaves ahead of the higher
       class, so the test can tell a kept-back frame from one selected
       afresh. Three phases run on ports of their own, and each sweeps the
       hold or time set over 8 or 10 cycles around the selection. On port 1,
       with preemption inactive, ``SW_HOLD`` rises just after class 2 opens
       and is cleared with less time to close than the wire time, and in
       every fourth round with up to 31 ns more. On port 2 the frame is
       selected while preemption is active, ``SW_HOLD`` keeps it back,
       preemption goes inactive and the hold is cleared in a 250 ns window.
       On port 3 a ``TIME_CTRL.SET`` lands just after express class 6 opens.
       It stops the list and leaves the admin states, which close classes 6
       and 7, and the next list opens class 6 for 300 ns first. Every first
       beat must come with its gate open and, under length-aware gating,
       with its wire time within the close. Every frame must arrive, the
       buffer must be idle after each phase, and each phase needs 3 rounds
       that reach the late release. Starts within 8 cycles of a time set are
       not checked, because the cycle in which a set stops a list is not
       specified. A ``STEP`` can't close a gate between selection and first
       beat, because the running entries move with the counter and the
       restart that follows is in ``ttc`` thousands of cycles ahead. Neither
       can a list swap, because ``ttc`` includes the new list from the third
       cycle after ``SCHEDULED``, which comes at least 24 cycles before the
       CCT with the smallest setup lead of 700 ns. ``+LATE_PHASES=<mask>``
       runs a subset of the phases (bits 0 to 2)
     - Gates and hold, Length-aware gating, Preemption inactive
     - Passes at seed 87 and at seeds 85, 86 and 88. Each seed has 8 of 16 software-hold rounds
       at the late release (6 waiting for a later window, 2 fitting what
       was left), 8 of 16 rounds with preemption going inactive and 6 of 20
       time-set rounds, all of which wait for a later window. It checks 104
       first beats, and none falls within 8 cycles of a set. Before the late
       first-beat check was in the design, the software hold and time set
       phases offered the kept frame at its release with 97 ns and 300 ns
       to close (wire times 303 ns and 383 ns), and with preemption going
       inactive the frame was still kept back 820 cycles after its release,
       past the window it fits
   * - ``inactive_blocked_express``
     - Port 5 at 10 Gb/s, with classes 0 to 3 preemptable, preemption
       inactive and a MAC that takes beats at line rate, runs a list with a
       hold advance of 1,000 ns. Class 0 is closed for 2,000 ns, all classes
       are open for 1,000 + d ns, a hold entry closes classes 0 to 3 for
       1,500 ns, a release entry opens all for 300 ns, classes 0 to 3 are
       closed for 200 ns, and a last entry lasts 1,500 ns. Class 7 is open
       throughout. A class 0 frame is selected as its gate opens and the
       hold rises before its first beat. A class 7 frame sent in 100 ns into
       the hold entry must have its first beat offered and its last beat
       taken inside that entry, with no other frame on the port's streams
       meanwhile, because a selected frame whose first beat has not gone
       must not keep the other side from selecting. In case A (d = 14 ns,
       the last entry all open, 6 rounds) the 681-octet class 0 frame (561 ns)
       passes its length check 3 cycles after the opening. It fits no window
       before the last entry and must start there 3 to 7 cycles after it
       opens, with ``W + 10 <= ttc`` 3 cycles before. In case B (d = 4 ns,
       classes 0 to 3 closed in the last entry) preemption is active at the
       opening, so a 2,906-octet frame (2,341 ns) is selected without a
       length check, and preemption goes inactive 500 ns later. The frame
       fits no window and must not start in the 6 rounds that follow, each
       with a class 7 frame, and it drains once preemption is active again.
       The class 7 frames are 147 octets in the first round of case A and 64
       to 200 octets in the others. Every round checks that the class 0
       frame was staged before its gate opened and that the hold rose
       between its selection and its first beat. ``+BLOCKED_CASES=<mask>``
       runs one case (bits 0 and 1)
     - Preemption inactive, Gates and hold, Length-aware gating
     - Passes at seeds 89, 90, 303 and 404. Every class 7 frame had its
       first beat 251 to 381 ns and its last beat at most 530 ns into the
       1,500 ns hold entry. Every class 0 frame of case A started 3 cycles
       after the last entry opened, and the case B frame stayed back for
       36,456 ns with preemption inactive and left 660 cycles after it went
       active. The test fails on a selection that counts a kept-back frame
       as holding the transmitter
   * - ``cbs``
     - A class shaped at 2 Gb/s on a 10 Gb/s port, backlogged beside a lower
       class. The wire bits of its frames selected in 64,000 cycles must be
       within one frame and one cycle of idle slope of 400,000, the lower
       class must send, and a higher class waits no more than 200 cycles from
       its last ingress beat to its first egress beat
     - Credit-based shaper
     - Passes. 400,088 bits against 400,000 (100.022 %)
   * - ``cbs_blocked``
     - A class shaped at 4 Gb/s on a 10 Gb/s port where every class is
       express, beside a lower class of mostly 1,518-octet frames that cannot
       be preempted, both backlogged behind a stalled egress when the shaper
       starts. The credit is replayed from the frame starts (idle slope in
       every cycle, the frame's cost at its selection). Every selection must
       be the shaped class when its credit is zero or more and the lower
       class when it is negative, within 8 cycles of idle slope for when the
       enable takes effect, and the shaped class must send two or more frames
       after a long lower frame at least 5 times
     - Credit-based shaper
     - Passes. 431 shaped and 201 lower frames replayed, 79 bursts of 212
       shaped frames after a lower frame

   * - ``learn``
     - Unknown destinations flood until their stations send, a learned
       station is forwarded to, station move, a port without ``LEARN``, a
       group source, a static entry that learning leaves alone, one address
       in two FIDs, a table write over a learned entry, a set with three
       static ways filled by learning and then full (``FDB_LEARN_DROP_FULL``
       and its interrupt), a burst of 40 new addresses from seven ports
       while a flush runs (each address either learned or counted in
       ``FDB_LEARN_DROP_FIFO``, read back from the table), flushes by
       port, by FID, by both and of everything with and without static
       entries, with their returned counts
     - Learning and aging
     - See "Failures"
   * - ``learn_aging``
     - ``AGE_PERIOD`` of 8 (8,192 cycles): stations that keep sending, and
       one that is kept as a DA, stay past three periods, idle learned and
       written dynamic entries are gone after 3P + S, static entries stay,
       ``FDB_AGED`` counts the removals
     - Learning and aging
     - See "Failures"
   * - ``psfp_ident``
     - 240 frames of every tag kind between all ports against DA plus VID
       entries, masked tuples on SA and EtherType, VID and PCP, TAGGED with
       and without care, an invalid entry, overlapping entries where the
       lowest index wins, a disabled filter, and entries rewritten while
       other streams run. Every filter counter is compared with the model
     - Per-stream filtering and policing
     - See "Failures"
   * - ``psfp_filter``
     - Maximum SDU at 199, 200 and 201 octets and far above, a receive error
       and a VLAN or empty-set drop on a filtered stream (result other), an
       IPV moving frames to a preemptable class with every admission count
       back to zero at idle, a closed stream gate, the invalid-receive
       closure held after the gate opens and released by its status bit, the
       octet limit with and without its closure, ``GATE_OCTETS`` and
       ``GATE_STATUS``
     - Per-stream filtering and policing
     - See "Failures"
   * - ``psfp_meter``
     - Buckets without refill (green, yellow, red), drop on yellow, red
       marking and its clearing by a meter write, color-aware input, coupling
       against no coupling after an idle period, one stream from three
       contexts meeting at commit (only the count is fixed), and the committed
       and committed plus excess rates over about 40,000 cycles within two
       frames and 1 %
     - Per-stream filtering and policing
     - See "Failures"
   * - ``stats_lines``
     - Counters read zero in the first cycle after a reset that followed
       traffic and again after initialization, every size bucket, cast and
       receive outcome, read latency within 8 cycles, the high word taken
       from the low word's snapshot, writes refused and holes unmapped in the
       statistics block, and ``STATS_CLEAR`` of each group and of all
     - Statistics
     - See "Failures"
   * - ``irq``
     - ``TBL_DONE``, ``TBL_ERR``, ``RX_ERR``, ``RX_DROP``, ``FDB_SET_FULL``,
       ``LEARN_DROP`` and ``TS_AVAIL`` at the top level: set while masked,
       ``irq_o`` once enabled, cleared by writing one. ``LEARN_DROP`` is
       only raised when the burst of 24 new addresses during a flush
       overflows the learn FIFO, and otherwise must stay clear
     - Interrupts
     - See "Failures"
   * - ``egress_ts``
     - Timestamped host frames to every port among other traffic, each
       timestamp equal to the time model in the cycle the first beat was
       offered, a FIFO of one port overflowing with ``OVERFLOW`` and its
       interrupt, and steps forward and back while timestamped frames leave,
       with at least one of them starting before each step and one after
     - Egress timestamps
     - See "Failures"
   * - ``stats_reset``
     - Traffic on every port, stream filter and stream gate, then a reset and
       every counter of every group read back to back from the first cycle
       after the reset (both words, through initialization), each read 0
       with OKAY. Then all counters again after initialization, and the same
       traffic counted from zero
     - Statistics
     - Passes. 3,930 counter words read from the first cycle after reset, the
       last 27,503 cycles after it, with 171 counters holding a value before
   * - ``psfp_errored``
     - Every frame of the errored set, one at a time, on a filtered stream,
       with the filter counters compared after each frame. A frame that
       reaches filtering counts in ``MATCHING`` only, and one dropped at
       receive counts nowhere
     - Per-stream filtering and policing
     - Passes at seed 39 in the suite run of ``make test``
   * - ``table_reads``
     - The same 200 single 64-octet frames cross an idle switch twice, alone
       and while VLAN, multicast group and stream filter entries are read back
       to back (each read compared with the model). The worst latency from
       the last ingress beat to the first egress beat must not grow beside
       the reads. A pause shorter than the latency spread of the frames alone
       (about 4 cycles) can go unseen
     - Forwarding, table commands
     - Passes at seed 40 in the suite run of ``make test``: worst latency 32
       cycles alone and 32 beside 629 reads (6,400 cycles in all both ways)
   * - ``psfp_gate_reset``
     - Every stream gate's ``GATE_OCTETS`` read right after reset and
       initialization, then octet limits of exactly one frame on six gates
       (with and without the closure): that frame passes and a 64-octet
       frame after it is dropped, with ``GATE_OCTETS``, ``GATE_STATUS`` and
       the filter and gate counters compared with the model
     - Per-stream filtering and policing
     - Passes
   * - ``storm_isolation``
     - Ports 0 to 3 send express unicast (IMIX) at 25 Gb/s, each to the next,
       while ports 4 to 7 flood preemptable broadcast and multicast at line
       rate (1.18 copies offered per cycle). Queue thresholds and
       ``DESC_RESERVE`` stay at their reset values, so only the descriptor
       reserve keeps the storm off the express copies' entries. Each express
       egress starts behind a standing queue, and over
       52,000 cycles its wire must carry no idle and no preemptable octet. Every
       express frame must leave once, whole and in order, with no receive drop
       or error on ports 0 to 3. Each storm port sends frames of one length,
       cast and class, so the model books its receive drops and truncations
       from the port counters on any of its frames without a copy. The rest of
       those frames are queue drops, and every other missing copy must be
       counted in ``TAIL_DROP`` of its egress and class, in the register and
       the class statistics. All counters are then compared with the model
     - Queues and admission, Express delay
     - Not yet run without the former cap of 256 frames on the preemptable
       queues
   * - ``overload_whole``
     - Ports 0 and 1 send 64 to 1,518-octet frames of one class to port 2 at
       25 Gb/s for 60,000 cycles. An express reserve of 1,500 cells, which no
       frame uses, leaves a shared pool of about 1,700 cells, so the overload
       reaches it early. No frame may be truncated, every frame without a copy
       is booked as refused at admission, and every counter must match. Then
       ``ADM_HEADROOM`` is set to 32 cells and each port sends 36 frames of
       9,216 octets. A frame without a copy is refused or truncated, the two
       counts must add up per port, and a truncated frame must be counted
       with a whole number of cells short of its length
     - Queues and admission
     - Passes
   * - ``psfp_yellow``
     - Meters without refill on VID-tagged unicast, broadcast (port 3 takes
       it untagged), untagged and priority-tagged frames. The yellow copies
       that leave tagged must have DEI 1 and a new FCS, untagged copies and
       green frames are unchanged, and a filter without a meter keeps DEI 1.
       A color-aware meter takes DEI 1 as yellow and drops such a frame once
       the excess bucket is empty, with committed tokens left. The model must
       mark exactly 32 copies
     - Per-stream filtering and policing
     - Passes
   * - ``psfp_wildcard``
     - Wildcard filters for PCP 1, 3 and 6 beside three identified streams:
       the lower of two wildcards of one priority wins, a disabled wildcard is
       skipped, an identified frame keeps its own filter over the wildcard's
       maximum SDU, and one whose filter is disabled or is a wildcard passes
       unfiltered. Untagged frames take the default PCP, a wildcard meter
       turns frames red, PCP 5 has no wildcard, and a trapped frame is never
       filtered. All 256 filter rows are compared with the model
     - Per-stream filtering and policing
     - Passes
   * - ``bank_full_order``
     - Two rounds behind gates that stay shut for 80 us and then open
       together on all eight network ports. While they are shut both
       contexts of every port send 1,518-octet frames at line rate until
       admission refuses them. In the first round, with the default
       headroom of 432 cells, a frame admitted from the shared pool always
       finds its cells, so no frame may be truncated, and the lowest
       ``FREE_CELLS`` must reach the headroom, the 64-cell margin, the
       unused reserves of port 8 and 8 cells per bank (810 cells). The
       second round runs with no headroom and no reserves, so the pool runs
       down to 128 cells and frames in flight may be truncated. In both,
       the sixteen sides must start within 8 cycles of each other after the
       gates open, the transmit MAC model fails the test on any mid-frame
       gap, every frame without a copy must be counted as refused or
       truncated (refusals per side by ``RX_FRAMES``, truncations with whole
       cells short of the frame), and every cell, charge and descriptor must
       be back at idle
     - Queues and admission, Stream format
     - Fails in round 0 at seed 68: the lowest ``FREE_CELLS`` was 1,314
       cells, above the bound of 810
   * - ``bank_balance``
     - Port 0 alternates 2,200 frames of 64 octets to port 4, whose MAC
       takes nothing, with 7-cell frames to the idle port 1. The register map
       has no free count per bank, so the test checks instead that
       ``FREE_CELLS`` follows the cells held at port 4 (within 8 cells once
       the sources stop), and that no frame is refused or truncated while
       the pool is far above its headroom. Then port 4 drains and every
       frame must leave
     - Queues and admission
     - Passes at seed 69. ``FREE_CELLS`` read 14,133 with the 2,200 frames
       held, 16,330 at idle
   * - ``discard_fcs``
     - Both contexts of every port send frames of 1,518 to 9,216 octets
       with a bad FCS at line rate for 40,000 cycles, one good frame in
       eight. No frame may be refused, ``RX_ERR_FCS`` must count every bad
       frame, every counter must match the model and every cell must be
       free at idle
     - Stream format, Queues and admission
     - Passes at seed 70, 439 bad frames, ``FREE_CELLS`` at least 15,578
   * - ``bank_spread``
     - The pattern of ``bank_balance`` with no reserves, then the pool that
       admission sees is bracketed. With 2,200 frames held at port 4,
       ``ADM_HEADROOM`` + 64 is set 128 cells under ``FREE_CELLS``, and 32
       more pairs must go in without a refusal. The allowance
       covers the 32 held cells, 32 cells in flight and 8 cells per bank, so
       with admission by the emptiest bank the banks must stay within a few
       cells of each other. Then ``ADM_HEADROOM`` is set to ``FREE_CELLS``
       less 64 and 16 short frames must all be refused, which shows the
       bracket is tight. Port 4 then drains and every cell must be free at
       idle
     - Queues and admission
     - Passes at seed 73 on the design before the bank wheel, where
       admission counts the whole pool. ``FREE_CELLS`` read 14,133 with the
       frames held, the 32 pairs went in under a headroom of 13,941, and all
       16 frames were refused at the bracket's upper end
   * - ``discard_rate``
     - Every network port at its top speed (25 Gb/s on ports 0 to 3, 10 Gb/s
       on the others) sends frames of 1,519 to 9,216 octets, all with a bad
       FCS, for 60,000 cycles. The frames alternate between the two sides,
       so preemptable frames are cut and both contexts of a port receive at
       once. ``FREE_CELLS`` must never fall more than two of the largest
       frames per context (4,608 cells) under its idle value, which a discard
       engine a tenth of a cell per cycle behind the ingress would pass. Per
       port, ``RX_ERR_FCS`` must count every frame and no frame may be
       refused or truncated. ``COMMIT_COUNT[RX_ERROR]`` must count them all,
       and ``FREE_CELLS`` must read 16,330 at idle
     - Stream format, Queues and admission
     - Passes at seed 74 with 622 frames. ``FREE_CELLS`` fell to 15,584 at
       the lowest, against the bound of 11,722, and the 25 Gb/s receive FIFO
       peak was 35 octets
   * - ``wheel_spare``
     - Frames of 64 and 65 octets at line rate in each speed group of four
       ports: the first port alternates unicasts to the second with
       multicasts to the third and fourth, the second alternates unicasts to
       the first with the same multicasts, and the third alternates unicasts
       to the first two. Every egress then takes exactly its line rate from
       two ingresses. Heads sit in the bank with the most free cells, so a
       side that follows its queue finds its next bank anywhere on its lane's
       turn, and its own lane alone can't keep up with 64-octet frames. Every
       egress must run at 100% with no idle octet over 200,000 cycles after
       20,000 cycles of warm-up, behind a standing queue, with no drop and
       every frame checked by the scoreboard
     - Throughput target, Buffer manager, RV5
     - Passes at seed 75 on the design before the bank wheel, with every
       egress at 100% and a 25 Gb/s receive FIFO peak of 47 octets
   * - ``bank_mixed_congested``
     - Port 0 alternates frames to port 4 with frames of 64 to 1,024 octets
       to the idle port 1. Three in four frames to port 4 have 64 octets and
       the fourth 2 to 7 cells. Reserves keep their defaults, and the fill
       pool is worked out from ``FREE_CELLS`` and ``CTX_USED`` by the
       reference model's admission rule. With port 4 stalled, 1,500 pairs
       must go in without a refusal and ``FREE_CELLS`` must follow the cells
       held at port 4 (up to 16 cells above once the sources stop). Then
       ``ADM_HEADROOM`` is set under the fill pool by the exact cells of 64
       more pairs, 64 cells in flight and 8 cells per bank, and the pairs
       must go in without a refusal. Port 4 then drains at 10 Gb/s while
       port 5 adds short frames to it, with nothing refused. Last, with port
       4 stalled and the headroom 16 cells above the fill pool less its
       margin, 16 short frames from port 0 must all be refused. At idle every
       cell, charge and descriptor must be back
     - Queues and admission, RV6
     - Passes at seed 76 on the design before the bank wheel. 2,778 cells
       held at port 4 with ``FREE_CELLS`` at 13,555, the 64 pairs went in
       under a headroom of 11,120 and all 16 probes were refused at the
       bracket
   * - ``jumbo_start_all``
     - All eight network ports start a 9,216-octet frame on the wire in the
       same cycle, each to another port of its speed. Then, in two rounds,
       both contexts of every port receive one behind closed gates and all
       gates open in one cycle, so the sixteen transmit sides start within 8
       cycles of each other. The transmit MAC model takes beats at line rate
       and fails the test on any underrun, and every frame must arrive
       intact. The head bank of a frame is the buffer manager's choice, so
       no round can put the heads in one bank
     - Stream format, Transmission, RV2
     - Passes at seed 77 on the design before the bank wheel, with the
       sixteen starts of each gated round within 3 cycles
   * - ``host_ingress_ts``
     - The host sends frames of 64 to 1,518 octets to 01-80-C2-00-00-05,
       which come back to port 8 as trapped frames. Each must carry on
       ``mgmt_tx_sb_o.ts`` the time that the model's time counter holds in the
       cycle of its first ``mgmt_rx`` handshake. The source pauses 0 to 64
       cycles between the first two beats. Three rounds of eight frames run
       after a ``SET``, after a new increment and a ``SET``, and after a
       ``STEP``
     - Management port, Time counter
     - Fails at seed 81 on the design before the host stamp was moved to the
       first handshake: the first frame (180 octets, no pause) read 300 s
       19,000,106 ns against 19,000,100 ns. Passes at seed 81 after it
   * - ``lag_reduced_init``
     - On the reduced build, ``PORT_PREEMPT`` 0xF0 on every port, then each
       network port in turn gets ``ADMIN_GATE_STATES`` 0 and ``ENABLE`` 1
       without a list. ``GATE_STATUS`` must read 0 and
       ``OPER_GATE_STATES`` 0, with ``hold_req_o`` low, and after
       ``ENABLE`` clears the gates read open. Three more rounds move each
       port's writes by up to 31 cycles. No assertion may fire. Whether the
       transmit assertions are reached depends on the initial state, so it
       runs at the seeds in ``tests_reduced.txt``
     - Gate outputs, Transmission
     - Fails at seeds 15 and 217 on the design before the lag mend, where
       ``LagNeverFitsClosed`` fired for port 0 (classes 2 and 5) at cycle
       4,213 and 4,212, right after port 0 was enabled. They were the only
       failures of seeds 1 to 470, of which 1 to 60 ran all four rounds and
       the rest the first round alone. After the mend it passes at both
       seeds and at seeds 1 to 240, though a seed's initial state changes
       with the design
   * - ``ct_runt_one_beat``
     - C-tagged runts of 20, 19 and 18 octets on port 0's express context cut
       through to port 1, whose VLAN sends them untagged. The model must
       predict each to cut through stomped, with a copy of its first ``L`` - 8
       octets unpadded. Each must leave in one beat on the express side with
       ``tuser`` set, matching the model's copy and ending in the complement of
       its FCS, and no assertion may fire. The runts are taken aside at port 1,
       since they carry no id. A long frame then cuts through on the same
       context
     - Stomping and FCS
     - Fails at seed 82 on the design before the editor mend, where
       ``EditFirstNotLast`` fired on the first runt (20 octets). With
       ``+verilator+noassert`` every runt left as the rule says. Passes at
       seed 82 after the mend
   * - ``gate_list_length``
     - ``ADMIN_LIST_LENGTH`` must read back bits [8:0] as written (272 and
       0x118). A change with 272 entries or one more than the build's list
       size must be refused with ``CONFIG_ERR`` alone, and one at the list
       size must run with ``OPER_LIST_LENGTH`` equal to it. It runs on both
       builds
     - Gate registers, Config change
     - Fails at seed 83 on the reduced build before the register mend, where
       272 read back as 0x010. Passes at seed 83 on the full build before
       the mend and on both builds after it
   * - ``gate_lead_bit31``
     - ``GATE_SETUP_LEAD`` resets to 2,048 and reads back bits [30:0] of
       every write, bit 31 as 0, also for a write of the top byte lane alone.
       With a lead of all ones written, a change with base time 0 and a
       1 ms cycle must be scheduled at the first cycle start at least
       0x7FFFFFFF ns after the request
     - Gate registers, Config change
     - Fails at seed 80 on the design before the mend, where a write of
       0xFFFFFFFF read back 0xFFFFFFFF. Passes at seed 80 after it
   * - ``preempt_churn``
     - Ports 0, 1, 4 and 7 send 160 frames each (64 to 1,518 octets, every
       priority), about a third unicast and the rest multicast or broadcast
       with fanout 2 to 8, to ports 2, 3, 5 and 6. Preemption is active on
       ports 2 and 5 and inactive on 3 and 6. Every 100 to 400 cycles one of
       those ports gets a random ``PORT_PREEMPT``. At least 150 writes must
       land while the port is sending and 20 must turn a class express while
       its preemptable side is sending. Every copy must arrive once and
       intact, and the buffer must return to its idle counts. Sides are not
       checked, since a frame may leave on either side around a change
     - Frame preemption, Buffer
     - Passes at seeds 84, 85 and 86 on the design before the staging
       hand-over mend (560 to 584 writes, 90 to 99 of them turning a class
       express). It did not reach the staging block's double read, which
       only ``tb_tx_port_net`` with a delayed start has shown

Cut-through
-----------

The cut-through model (``dv/tb/bj_tb_ct_model.svh``) runs inside the
reference model. For every frame that reaches a forwarding result it decides
from the conditions of the specification whether the frame cuts through,
using what it knows: the registers (``CT_ENABLE``, speeds, preemptable
classes), the destinations, the stream filter's meter, the gate model's time
to close, the express copies still outstanding at each egress, whose enqueue
may fall within the 16-cycle guard before the decision, and the frame before
in the same receive context. A preemptable copy goes to the other side of the
egress and does not start the guard. The decision comes about 10 cycles after
the header's second beat, and a condition whose state may change within that
window (an egress that goes idle, a frame that may still be in commit, a gate
near its close, two frames from different contexts decided close together for
one egress) makes the prediction "either". Frames of one context are decided
in order, so a later frame never makes an earlier one of its context
uncertain. A frame that ends in error, or over its stream's max
SDU, gets a stomped copy when it cuts through and none when it is stored.

With ``rx_burst`` set for a port, its receive MAC model fills its FIFO at one
beat per cycle without gaps, as a MAC that holds whole frames would. The
decision of such a frame can come after more than ``CT_CLAIM_MAX_BEATS``
beats, so the model predicts "either" where it would otherwise predict a
cut.

A stored frame with n copies holds the queue manager's enqueue port for n - 1
cycles while its copies are linked. A stored frame offered meanwhile waits,
and a decision that finds a request waiting from an earlier cycle is
refused. The model therefore makes a decision of another context "either"
when it may fall into such a link, which it places from 16 cycles after the
stored frame's last beat over 32 cycles of commit delay plus one cycle per
copy.

A stored frame keeps its context's pending count up until its last accepted
copy is linked, so the model holds a later frame of the context stored for
one cycle per further copy after the earliest commit, or for the 16-cycle
guard when an express copy goes to the same egress. The window in which the
count may still be up grows by the copies of the stored frames of other
contexts that came in up to 32 cycles before it, which the linker may take
first.

A copy counts as cut through when its first beat was offered before the last
beat of its frame came in. A stored copy can only start after that, so for
frames longer on the ingress wire than the 64-cycle target plus a margin the
two are told apart by timing alone. As each copy leaves, a predicted cut must
have cut through, a predicted store must not have started early, and a
stomped copy must end with ``tuser`` and the complement of the FCS of the
octets before it. Every copy that cut through must have started within 64
cycles of its first beat in, which is checked when the test ends. The worst latency per
speed pair is printed as ``FIGURE ct_latency_<in>_to_<out>``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``ct_latency``
     - Every allowed speed pair (25 to 25, 25 to 10, 10 to 10, 2.5 to 2.5,
       1 to 1 and slower egresses) with preemptable traffic on every port,
       latency at most 64 cycles, a faster egress stored
   * - ``ct_cond_preempt``, ``ct_cond_faster``, ``ct_cond_busy``,
       ``ct_cond_queued``, ``ct_cond_gate``, ``ct_cond_pending``,
       ``ct_cond_disabled``
     - One condition each, with a control frame that must cut through. A
       preemptable class at the egress, or a frame on the preemptable
       context; a faster egress; an egress sending a cut-through or stored
       frame; a frame of a closed class waiting in an express queue; the
       class gate closing sooner than a 9,216-octet frame needs (3,084 ns at
       25 Gb/s, 7,517 ns at 10 Gb/s); a runt in commit ahead of the frame,
       where the model cannot fix the outcome, so at least one of 24 frames
       must be stored; ``CT_ENABLE`` clear on the ingress, the egress or one
       group member, a copy to port 8, and a disabled group member that
       leaves the rest to cut through
   * - ``ct_fcs_stomp``
     - Bad FCS, ``tuser`` and over max SDU (a stream filter of 1,000 octets)
       endings, each stomped, with the next frame of the context and frames
       on other ports intact. A preemptable frame to the same egress may be
       enqueued within the guard, so at least 6 of the 12 failing frames and
       6 of their neighbours must cut through. The failing frames and the
       neighbours are at least 813 octets long, so a cut copy always starts
       before their last beat in
   * - ``ct_cond_psfp``
     - A filtered frame is stored while its filter has ``BLOCK_OVERSIZE`` set
       or its stream gate has ``GATE_OCTET_MAX`` not 0, and cuts through with
       neither (with no max SDU, or one above the frame). An unfiltered frame
       cuts through while the filter holds
   * - ``ct_guard_preempt``
     - A 64-octet stored frame enqueued to the egress at 16 offsets around
       the decision of a cut-through frame to the same egress. Every frame
       behind a preemptable copy must cut through, and at least one behind an
       express copy must be stored
   * - ``ct_ring_free``
     - 160 frames at 1 Gb/s, four pairs, then ``FREE_CELLS`` at its idle value
   * - ``ct_runt``
     - Runts of 22 to 63 octets at 25, 10, 2.5 and 1 Gb/s leave stomped at
       their own length, and the frame behind each is intact
   * - ``ct_two_claims``
     - Two frames to one egress 0 to 3 cycles apart, exactly one cuts through
   * - ``ct_order``
     - A frame with a copy to port 8 (stored) followed by one of the same
       class and context to the same egress, which must be stored behind a
       long first frame and must never overtake
   * - ``ct_slow``
     - 1 to 1, 2.5 to 2.5, 2.5 to 1 and 10 to 1 Gb/s, with a 4,000-octet frame
   * - ``ct_mcast``
     - Broadcast and a three-port group cutting through to ports of mixed
       speeds together
   * - ``ct_edit``
     - Tag removed, tag added and VID set on cut-through copies, with the
       FCS recomputed, and stomped when the frame arrived bad
   * - ``ct_reset``
     - Reset at a random point under cut-through traffic on six pairs, three
       times, then cut-through again and every cell back at idle
   * - ``ct_mcast_speeds``
     - A 9,216-octet group frame from 25 Gb/s to egress ports at 25, 10 and
       1 Gb/s, four times, one with a bad FCS and one with ``tuser``. Every
       copy cuts through and leaves intact or stomped without running dry.
       When the last beat comes in, the 25 Gb/s copy must trail by fewer
       than 48 beats, and the slower two by more than 80 even if their
       reader were 32 beats ahead of the wire, so they finish from the banks
   * - ``ct_release``
     - Runs of long frames at 25, 10, 2.5 and 1 Gb/s, each into a port of
       its own speed and 200 cycles after the one before has come in, then
       the same the other way. Every frame must cut through, and after each
       half ``FREE_CELLS`` must read 16,330 and every ``CTX_USED``,
       ``CLASS_USED`` and ``QUEUE_FRAMES`` 0
   * - ``ct_back_to_back``
     - 64 frames from one express context, short and long, to six egress
       ports at 25 and 10 Gb/s, back to back or after gaps of 40 or 4,000
       cycles. A long frame right behind a long one to the same egress must
       be stored, one after a 4,000-cycle gap must cut through, and at
       least one long frame right behind a long one to another egress must
       be stored by the pending count. Order and octets are checked by the
       scoreboard
   * - ``ct_latency_worst``
     - The worst case of the specification, 48 times: all eight network
       ports at 1 Gb/s send express frames of 100 to 400 octets to their
       neighbours with the first beats in one cycle, spread over up to 3
       cycles at random, or in rising or falling port order, so their
       headers arrive together. Port 8 sends a 64-octet broadcast of a
       preemptable class, linked around the decisions, and a frame on each
       of its two contexts whose headers arrive with the express ones. A
       round counts when all eight frames cut through, at least 40 rounds
       must count, and every cut copy must start within 64 cycles of its
       first beat in
   * - ``ct_latency_pairs``
     - The same load at mixed speeds (ports 0 to 7 at 25, 25, 2.5, 1, 10,
       10, 2.5 and 1 Gb/s), with the first beats placed so that all eight
       second beats arrive together. Two kinds of round alternate, 40 in
       all, and between them use every allowed speed pair. Ports without a
       measured frame send one to their own station, which loads the header
       arbiter and has no destination. Each pair must have at least 10 cut
       copies and its worst latency (``FIGURE ct_latency_<in>_to_<out>``)
       must be 64 cycles or less
   * - ``ct_order_linker``
     - Frame A, a 64-octet class 6 broadcast from port 0's express context,
       follows two 64-octet broadcasts from ports 2 and 3 (16 copies, of a
       class that is preemptable everywhere) into the linker. Frame B, class
       6 unicast to port 1, follows A on the same context with a gap that
       moves over 32 rounds. B must never start on port 1 ahead of A, and the
       scoreboard checks the order as well. From the specification's stage
       counts A's last copy is linked no sooner than 40 cycles after the last
       beat of the first broadcast, and at least 8 rounds must have B's whole
       decision window between A's last beat and that cycle. B alone must
       cut through before and after the rounds
   * - ``ct_claim_late``
     - Port 0's MAC sends eight short express frames, a 12-cycle gap and a
       frame of 2,000 to 4,000 octets to port 1 at one beat per cycle, eight
       times. In every other round each network port first sends nine short
       preemptable frames and ports 1 to 7 then send short express frames, so
       a preemptable header waits at the header arbiter, port 0 is served
       about once in 12 cycles and the long frame's header waits behind three
       others. Alone, the long frame must cut through and ``CT_LATE_COUNT``
       must not move. Under load the count must rise by one exactly when the
       frame was stored, and at least one loaded round must be late
   * - ``ct_reset_replay``
     - Reset while a 9,216-octet group copy goes out at 1 Gb/s, twice while
       the frame still comes in and twice after it has, then a frame of the
       same group and a unicast frame must cut through and every cell,
       charge and descriptor must be back at idle

Every test ends with the usual checks: each frame leaves each egress at most
once, in order within its class and receive context, with a good FCS unless
it was stomped, with no gap on the wire in mid-frame, and every counter,
cell and descriptor at its idle value.

Failures
--------

The cut-through stream tests and ``start_align`` were run on this branch
before and after merging the new ring and replay stream, the express-first
commit and the transmit read rules. Before the merge every one of them passed
except ``ct_claim_late``, which was not run because ``CT_LATE_COUNT`` did not
exist yet, and ``start_align`` ran with an earlier stimulus that did not aim
the contexts' cells at one bank. After the merge ``ct_mcast_speeds``,
``ct_release``, ``ct_back_to_back``, ``ct_latency_worst`` and
``ct_reset_replay`` pass. The worst 1 to 1 Gb/s latency of
``ct_latency_worst`` was 61 cycles before the merge and 62 after it.

The new ``ct_latency_worst`` fails at seed 65. All 48 rounds cut all eight
frames through, and 84 of the 384 copies started more than 64 cycles after
their first beat in, the worst at 68 cycles; the first late copy (id 6 to
port 4, 66 cycles) was reported at cycle 75,729. ``ct_latency_pairs`` passes
at seed 72, with 1 to 1 Gb/s at 62 cycles and every other pair at 50 or
less. ``ct_order_linker`` passes at seed 71: 18 of the 32 rounds decided B
while A was surely being linked, and B was stored in every round.

``ct_claim_late`` failed then in its first round, which has no load,
because its short frames still awaited commit when the long frame was
decided. With a gap before the long frame it passed, and after the header
arbiter let two express grants pass a waiting preemptable header its loaded
rounds were no longer late, because the receive MAC model sends express
frames first and left no preemptable header waiting. The loaded rounds now
start with preemptable frames on every port, and the test passes at seeds
64, 7 and 2024 with all four loaded rounds late. ``start_align`` then failed at cycle 51,605 with the
preemptable side of port 3 dry at octet 112, under the slot arbiter with
urgent reads. On the bank wheel with burst reads and a turn's worth of
staging it passes at all 20 seeds in ``make test``.

The whole suite was run on the merged design with the transmit MAC model
treating a gap in mid-frame as an error, the receive FIFOs sized by speed and
the 42-cycle bound on ``tready``. Both MAC models already did what the
specification asks: the transmit model counts a wire that runs dry in the
middle of a frame as an error in every test (only the ``UNDERRUN_COUNT``
plusarg turns it into a figure, and no test uses it), and the receive model
sizes its FIFO at 512 octets at 25 Gb/s and 256 octets below, with an
overflow ending the test from 64 cycles after ``INIT_DONE``.

Four of the earlier failures were in the tests, not in the design:

* ``gate_accuracy`` and ``release_cancels_hold`` took a preemptable frame
  kept back by a hold for one selected at the gate opening. Hold falls in
  the cycle the class opens in both lists, so the frame selected just before
  the hold rose starts exactly at the opening, as "Gates and hold" says. The
  start checks now recognise such a frame and check it on its own rule.
* ``lag`` queued its frames before the CCT, while the admin gates were open
  and the time to close counted to the CCT, so the 193-octet frames left
  legitimately before the lists ran.
* ``stats_lines`` compared port 0's ``RX_OCTETS`` after an oversize frame,
  which the model left unknown. The specification fixes its stored length at
  9,216 octets, so the model now counts that.
* ``preempt_inactive_hold`` never had a preemptable frame in flight when
  preemption went inactive, because express traffic filled the port. It now
  sends only preemptable frames up to each hold.

Two scheduled-traffic tests still fail, each with its reason in
``dv/tests/known_failures.txt``. In ``time_step_lists`` an express frame is
selected 4 cycles before the first CCT with 22 ns to close, because the
design's time to close ignores the pending list while no list runs. In
``gate_accuracy`` one first start on the 256-entry list of port 2 comes a
cycle late. Of the new tests, ``table_reads`` fails because table reads
still pause lookups. ``psfp_errored`` failed on the model, which wanted 18
octets before it identified a stream. An untagged frame only needs octets 0
to 13, and octets past the end of a short frame read as zero, so a 17-octet
runt is identified, and the test now passes.

Ten cut-through tests passed on the merged design from the start
(``ct_cond_disabled``, ``ct_cond_faster``, ``ct_cond_pending``,
``ct_cond_preempt``, ``ct_cond_gate``, ``ct_edit``, ``ct_mcast``,
``ct_order``, ``ct_reset`` and ``ct_two_claims``). Of the seven that failed,
one is a design failure and six were traced to the testbench:

* ``ct_ring_free`` started 2 of its 160 copies at 1 to 1 Gb/s 65 and 66
  cycles after their first beat in. A cut-through entry now starts the cycle
  after it reaches the front of its queue, with its length check in a lane of
  its own, and the worst copy starts at 63.
* ``ct_latency``, ``ct_slow`` and ``ct_fcs_stomp`` had frames stored behind a
  preemptable frame that their ingress had just sent to the same egress. The
  16-cycle guard of the decision counted every copy enqueued to the egress.
  It now counts only copies of express classes, as the specification says,
  and so does the model. ``ct_latency`` runs 20 rounds, so that at least 40
  frames are predicted to cut through.
* ``ct_cond_queued`` sent its class 2 frame before its gate list ran, while
  every gate is open, so the frame left at once. It now starts at the list's
  base time.
* ``ct_runt`` expected the transmitted runts in ``TX_BROADCAST``, because the
  statistics model added a frame below 64 octets to the size bucket before
  the first. Such a frame is in no bucket. It then failed on
  ``COMMIT_COUNT[0]``, 80 read against 100 expected. The design was right.
  The model counted a stomped runt as enqueued at its prediction and again
  when the good frame behind it on the same context made it uncertain and its
  copy left. Frames of one context now never make each other uncertain,
  because their decisions come in order, and a prediction that turns
  uncertain takes its count back until a copy leaves.
* ``ct_cond_busy`` failed in a run of an earlier testbench that sent its
  second frame 170 cycles after the first, inside the first frame's guard.
  It now waits 200 cycles.

On the merged design every cut-through test but ``ct_runt`` passes. The
latency bound is checked once at the end of each cut-through test, so every
test prints the worst figure of each speed pair it uses. The worst over all
tests of ``make test`` are:

.. list-table::
   :header-rows: 1

   * - Ingress to egress
     - Worst first beat in to first beat out
   * - 25 to 25, 25 to 10, 25 to 2.5, 25 to 1 Gb/s
     - 45, 25, 26, 27 cycles
   * - 10 to 10, 10 to 2.5, 10 to 1 Gb/s
     - 44, 23, 23 cycles
   * - 2.5 to 2.5, 2.5 to 1 Gb/s
     - 40, 36 cycles
   * - 1 to 1 Gb/s
     - 63 cycles
   * - 1 to 1 Gb/s
     - 63 cycles

With the guard modelled exactly, ``ct_fcs_stomp`` fails, and the fault is in
the test. Its neighbour frames are now predicted to cut through, and
``ct_expect_cut`` tells a cut copy by its start before the frame's last beat
in. A 422-octet neighbour at 25 Gb/s left 44 cycles after its first beat,
which fits cut-through, but its last beat came in at 43. The rule only holds
for frames longer on the wire than the 64-cycle target, as in the scoreboard's
own check, so the test needs longer frames. Its failing frames and
neighbours now start at 813 octets, and it passes. ``ct_guard_preempt`` shows
that a preemptable copy from another port or from the same port never stops a
cut-through.

``ct_cond_psfp`` fails on the filter table. Every cut-through outcome it
checks agrees with the model, including the frame stored while
``BLOCK_OVERSIZE`` is set. A later write of the same filter with
``BLOCK_OVERSIZE`` clear reads back with bit 29 still set (``0xa00085dc``
against ``0x800085dc``), although a table write must set ``BLOCK_OVERSIZE``
from the written entry. The other 18 cut-through tests pass on the same
build.

Two weak points of the gate model and the shaper test were found by reading
them against the specification and are not fixed yet:

* The model decides once per list which Set-And-Release entries are ignored
  because a Set-And-Hold entry follows within ``HOLD_ADVANCE``. Near a swap,
  an old entry at or after the CCT raises no hold, so a release of the old
  list in the last ``HOLD_ADVANCE`` before the CCT should then drop hold. The
  model keeps hold high in that case. Only the random lists of port 5 in
  ``gate_swap_past`` can meet it.
* ``cbs`` allows one frame plus one cycle of idle slope, as the
  specification states. A lower-class frame in progress lets the shaped
  class earn positive credit while it waits, up to the idle slope times that
  frame's wire time (about 1,000 bits for 604 octets at 2 of 10 Gb/s), and
  the window count can differ by that much more. A failure of the rate check
  by less than this amount points at the stated bound rather than at the
  shaper.

``FREE_DESC`` at idle was once expected at 16,384. The specification now
gives 16,312, because every queue keeps one empty tail entry.

Throughput measurement
----------------------

The throughput tests used to allow one largest frame plus overhead of idle
wire per window, and IMIX showed 1 to 7 idle octets on some egresses. The
ingress wires were never idle in the window, so the feeder was not short, and
the window edges add nothing because idle octets are only counted while the
wire has no frame. The idle octets came from the store-and-forward latency.
Frames that met an idle egress took 20 to 24 cycles from their last ingress
beat to their first egress beat. Ingress and egress run at exactly the same
rate, so the egress waits whenever a largest frame meets a higher latency
than any before it, and it can never catch up. That is a property of the
measurement, not a gap the switch leaves.

We now start every egress behind a standing queue. The transmit MACs are
stalled until about three of the largest frames have arrived, and since the
rates are equal that queue stays for the whole run. Latency variation then
can't reach the wire, so the allowance is zero idle octets, and any idle
octet means the switch held a frame for the port and did not send it.

The tests of learning, stream filtering, statistics, interrupts and egress
timestamps were run on the merged design:

.. list-table::
   :header-rows: 1

   * - Test
     - Seen
   * - ``learn``, ``learn_aging``
     - Pass. The learn burst during a flush lost nothing (0 of 40 dropped),
       because learning takes turns with the flush. The specification bounds
       the engine rate from below only, so no test forces a learn FIFO
       overflow
   * - ``psfp_ident``, ``psfp_filter``, ``psfp_meter``
     - Pass. Committed and excess meter rates within their windows
       (34,000 octets against 34,237, 51,000 against 52,155)
   * - ``stats_lines``
     - Pass. The octet counters count an oversize frame with the 9,216
       octets stored, as the model now predicts
   * - ``irq``, ``egress_ts``, ``regs``
     - Pass

Overload and isolation
----------------------

The model does not predict receive, truncation or queue drops, so
``storm_isolation`` and ``overload_whole`` book them after the traffic from
the counters and the scoreboard. A frame that left no copy is one of them,
and the tests give each port's counts to its frames without a copy before
comparing every counter. In ``storm_isolation`` every frame of a storm port
has the same length, cast and class, so the choice of frames does not change
a counter. A truncated storm frame of two cells is counted with 64 octets.
In the first phase of ``overload_whole`` every frame without a copy must be
an admission refusal, and in the jumbo phase the model takes the octet and
size counters of the truncated frames within the bounds given above.

The tests were first run on this branch before the designers' changes were
merged:

.. list-table::
   :header-rows: 1

   * - Test
     - Seen
   * - ``storm_isolation``
     - Pass. 1.176 copies offered per cycle, every express egress 100 % with
       no idle and no preemptable octet, 299 commit-full drops on the
       preemptable contexts, 56,579 tail drops. Classes 0 and 1 lose most of
       their frames, because the 10 Gb/s egresses serve classes 2 and 3 first
       and the express egresses never send a preemptable frame
   * - ``overload_whole``
     - Fails. Port 0 truncated 208 frames of at most 1,518 octets and refused
       5, since admission had no headroom yet
   * - ``psfp_yellow``
     - Fails. The first yellow frame leaves egress 1 with DEI 0
   * - ``psfp_wildcard``
     - Fails. A filter entry loses ``WILDCARD`` and ``PRIORITY`` on read-back

After merging the commit, buffer manager and stream filtering changes, all
four pass at their seeds (61 to 64), each in under 90 s of wall time:

.. list-table::
   :header-rows: 1

   * - Test
     - Seen
   * - ``storm_isolation``
     - Pass. Every express egress 100 % over 52,000 cycles, 1,329 frames each,
       304 commit-full drops and 56,543 tail drops on the preemptable side,
       no express drop
   * - ``overload_whole``
     - Pass. 615 frames refused whole and none truncated in the first phase.
       With a headroom of 32 cells, 24 of the 72 jumbo frames were truncated
       and none refused
   * - ``psfp_yellow``, ``psfp_wildcard``
     - Pass

Adding the filter bits to the model also made ``ct_cond_psfp`` pass, since
the model had dropped ``BLOCK_OVERSIZE`` from every filter write and the
read-back then differed from the design.

Planned cases
-------------

These cases wait for features that are not built. Each gets its test when the
feature lands, under the name given here.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Covers
   * - ``lag_inactive``
     - Preemption inactive, a 1,518-octet preemptable frame on the wire and an
       express frame whose gate closes before it could leave: not started
     - R4
   * - ``hold_release``
     - A release entry shorter than the hold advance, and a list swap onto a
       release entry: hold stays asserted for the next window
     - R5
   * - ``gate_swap``
     - Admin list swapped mid-window with a base time in the past: hold edges
       and no frame past a close
     - DR2
   * - ``gate_step``
     - Offset step forward and back with 32-cycle lists: every gate change
       against the model
     - DR4

Planted faults
--------------

``make mutants`` applies every row of ``dv/mutants/mutants.tsv`` to a copy of
the repository and runs the test named in the row there. A row is drawn by
``dv/mutants/draw.sh`` from the lines of the named files, and ``MATCH`` can aim
a draw at the lines of one function, as for the editor's FCS path below. A
row whose test is ``tb_top:<name>`` builds the top-level testbench in the copy
and runs that test with seed 1. A plusarg may follow a unit testbench's name
(``tb_tx_port_net+start_delay=15``) and is passed to its run.
The copies are built without C++ optimization, which takes about 40 % less
processor time than the suite's ``-O1`` and runs a unit testbench about twice
as slow (``tb_commit``: 52 against 87 processor seconds to build, 7.5 against
3.8 to run). The gate engine's ``tb_time_gate`` and ``tb_gate_dense`` are the
exception. Their runs took 4 to 12 minutes each at ``-O0``, so their copies
keep ``-O1``, and their rows start first so that the table does not end on
one of them. The target runs three quarters of ``JOBS`` copies at a time,
because each build takes two jobs and each run one. A failed check, an assertion or the testbench's cycle watchdog
kills a fault. A run that hits the 1,800-second limit is reported as out of
time and fails the target, as does a row that does not build. The target ends
with one line of counts over the whole table.

On the bank wheel the whole table was run once in ``.ci/run``: of 160 rows,
156 were killed, M47 is proved equivalent, M256 and M265 survive and are
waived, and M26 survived. M26 lets the fetcher show a frame's last beat
before the next row is in, and the reworked ``tb_tx_port`` bank model, which
hands rows back early, no longer reaches that case. ``tb_tx_port_net`` kills
it with a wrong octet (frame 430, octet 60) on the faulted copy that the run
had built, so the row now names that test. The rest of the table was not run
again after that change.

Rows that moved, changed or came back
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A row names its line by number and by its exact text, and ``run.sh`` takes the
matching line nearest to the number, so a rework usually only moves the
number. Where a rework rewrote the line itself, the row was rewritten to put
the same fault on the line that now does that job: M60 (statistics
accumulator), M71 and M119 (commit result) and M121 (pending count of the
reworked commit contexts). The late first-beat check moved the margin of
``bj_tx_lag`` into a function and has the first-beat block of
``bj_tx_select`` read ``fits`` instead of ``fit_q``, so M47 (margin at the
latency), M245, M247, M248 and M273 (first-beat block) and M249 (fit kept at
selection) were rewritten in the same way. Five rows changed their catching test: M47 is
proved equivalent by Yosys, M49 is caught by ``tb_tx_port``, M91 and M92 run
``tb_gate_dense``, and M39 went to the top-level ``psfp_gate_reset`` and back
to ``tb_psfp`` once the reset checks were in.

M12 was drawn on the default clear of ``step_q`` in ``bj_mgmt_regs``. When
register additions moved that line, ``run.sh`` matched the identical reset
clear five lines above it instead, and that fault survived. The row was then
pointed back at the default clear, so the surviving fault left the table. It
is back as a row of its own, M130.

Eight rows that had been dropped because their lines changed were put back
with their old IDs, because their logic is still in the design: M06
(forwarding table read data), M09 (free way of an FDB set), M14 (fraction
carry, now in ``bj_time_counter``), M16 (bank read response after reset, now
the response mask), M22 (frame leave at commit), M28 and M29 (editor end and
byte enables) and M82 (a staging read stepping aside). All eight are killed,
run with ``dv/mutants/run.sh`` on those rows: M06, M09, M14, M22 and M29 by a
testbench check against the model, M28 and M16 by an assertion, and M82 by
the read-bound check of ``tb_tx_port_net``. Four rows stay out, because their
logic left the design: M08 and M10 (the first FDB engine's state machine and
entry valid bit, replaced by the learning engine, whose faults are M32 to
M37), M43 (a next-entry register of the gate walker before the shared
calculators), and M85 (the rule that the preemptable side gave up its read
urgency while an express frame was in flight, which the design no longer
has).

The cut-through units and the statistics RAM pipelines got these rows, each
run with ``dv/mutants/run.sh ct stats``:

.. list-table::
   :header-rows: 1

   * - Rows
     - Unit
     - Test
     - Result
   * - M51, M52
     - ``bj_commit_ct`` (candidate flag, static conditions)
     - ``tb_commit``
     - Killed
   * - M53, M54
     - ``bj_rx_ct_prog`` (reset of ``done`` and ``active``)
     - ``tb_rx_adapter``
     - Killed
   * - M55, M56, M57
     - ``bj_tx_ct_reader``
     - ``tb_tx_ct``
     - Killed
   * - M62
     - ``bj_tx_editor`` (FCS of an edited frame)
     - ``tb_tx_ct``
     - Killed
   * - M58, M59, M60, M61
     - ``bj_mgmt_stat_ram``, ``bj_mgmt_stat_merge``
     - ``tb_mgmt``
     - Killed

M58 keeps a dead stage-3 operation of the statistics pipeline live in stage 4.
It survived ``tb_mgmt`` and was waived while the pipeline un-staled a row as
soon as an operation on it entered. A sequential miter of the module against
the fault (Yosys reads both copies as the ``equiv:`` mode does, maps the RAM
to flops, zeroes every initial value and writes the miter as AIGER) showed
with ABC's ``dprove`` a difference within six cycles, for a read entering in
the cycle of a clear, which the specification lets return either value. The
pipeline now un-stales a row only when a live operation writes it back, and
its forward takes priority over the zero of a stale row. That makes the dead
operation's sum visible at the clear boundary that ``tb_mgmt`` checks, and
M58 is killed there. No row is waived now.

Note that ABC's ``dsec`` compares two networks. Given only a miter, it takes
the network as its own spec and reports M59's miter equivalent in 4 s,
although ``tb_mgmt`` kills M59, so it must get the gold and the faulty
network as two files (it then finds M59
in 3 s and had not finished M58 after 300 s). ``dprove`` on the miter reports
both M58 and M59 as not equivalent in about a second.

M130 sets the time step request in reset, so the management unit asks the
counter for a step in the first cycle after reset without a register write.
The step then adds the zero reset offset, so the time stays right and the
older checks passed. ``tb_mgmt`` now keeps a per-cycle model of the set and
step requests, which come only in the cycle after the handshake of a
``TIME_CTRL`` write with ``SET`` or ``STEP``, and compares the unit's time
control output with it in every cycle from the start of reset on.

M39 makes a stage register of the stream gate check come out of reset valid.
We built the top-level testbench with it and ran ``psfp_gate_reset``, which
reads every gate's ``GATE_OCTETS`` right after reset and checks a one-frame
octet limit. The test passes at seeds 1, 2 and 38, so the top level does not
see the fault, and its row keeps ``tb_psfp``, which kills it.
M45 and M46 are killed by the reset checks that ``tb_time_gate`` gains with
the gate engine's register split (both rows rerun with ``run.sh`` on a copy of
that change). Both are killed in this tree.

The gate engine's rows (M13, M41, M42, M44 to M46 and M90 to M93) were
rerun with ``dv/mutants/run.sh gate time`` after the list parameters moved
into shared RAMs, with their lines pointed at the new code. M92 and M91 now
run ``tb_gate_dense``, the testbench's dense case on its own, which kills
M92.

M91 makes the calculator ignore a pending change time when it decides whether
the running entry has a next one, so the walker fetches an entry that starts
at or after the change. The swap wins when both fall due in the same clock,
and the fetched entry is then treated as passed over. A passed-over
Set-And-Hold entry of the advance walker still raises hold, which the
interface forbids for an entry that starts at or after the CCT less the new
hold advance. We therefore ended ``tb_gate_dense`` with an edge run. After a
fresh start at 4,000 s, every port and stream gates 0, 1, 16, 17, 32, 33, 48
and 63 run lists of 125 ns entries with a Set-And-Hold entry, and each list
swaps twice with its change time on the start of that entry, 1 or 3 ns before
it, 4 ns before it, 1 or 3 ns after it, 60 ns into it or 1 ns before the end
of the cycle. In the second swap the hold entry is the last one and the cycle
time cuts it by 1 or 2 ns. The fresh start puts every clock on 0, 3, 6 ... 21
ns modulo 25 ns, and each swap picks a cycle whose hold entry starts on a
multiple of 25 ns, so a change 1 or 3 ns before the entry start falls due in
the entry's own clock and one 4 ns before it does not. Port 1 and stream gate
1 take a base time 1,000 cycles in the past, which rolls forward onto the
entry start. Port 7 moves its hold advance from 50 to 80 ns and back, so that
only its look-ahead change meets the entry start. A step forward of 1,234,750
ns and one back of 777,250 ns then restart every list on the start of its hold
entry or up to 4 ns before or after it. The schedule model checks every gate
state, hold, ttc and stream gate tick in every cycle, and the change times
read back must match the roll-forward. At seed 1 the run has 32 swaps after
the first start and two steps, and 16 changes or restarts land exactly on an
entry start and 37 fall due in its clock. M91 now fails at the first of them,
where port 0 raises hold at the CCT less its hold advance, and its waiver is
gone.

The twelve new rows all use unit testbenches, which take one to two minutes
each to build on a quiet machine, so they add about six minutes to the sixteen
that ``make mutants`` took before with four jobs. The whole table was not
rerun after these rows were added, only the rows of ``ct``, ``stats`` and
``psfp``.

Forwarding, management, commit and the time counter had one to three rows
each, so they got four or five more (M110 to M127). We picked them by hand in
logic whose function stays when these units are reworked for area, that is
decisions, comparisons and counters, and each ``old`` text matches exactly one
line of its file. They were run with ``dv/mutants/run.sh fwd commit``,
``dv/mutants/run.sh mgmt commit`` and ``dv/mutants/run.sh time``:

.. list-table::
   :header-rows: 1

   * - Row
     - Module
     - Fault
     - First failure
   * - M110
     - ``bj_fwd_result``
     - A broadcast DA follows its FDB entry
     - Result differs from the model
   * - M111
     - ``bj_fwd_result``
     - The ingress filter drops members instead of non-members
     - Result differs from the model
   * - M112
     - ``bj_fwd_parse``
     - A priority-tagged frame gets VID 0 instead of the PVID
     - Result differs from the model
   * - M113
     - ``bj_fwd_pipeline``
     - A known station asks to learn and a moved one does not
     - Result differs from the model
   * - M114
     - ``bj_fwd_pipeline``
     - VLAN index 4,096 is taken as in range
     - Table response without ``err``
   * - M115
     - ``bj_mgmt_table``
     - The FDB flush is refused and other flushes go to the bus
     - Table request the model does not expect
   * - M116
     - ``bj_mgmt_table``
     - Every finished command sets the error interrupt
     - ``IRQ_STATUS`` differs from the model
   * - M117
     - ``bj_mgmt_axil``
     - A refused write is answered OKAY
     - Write response differs from the model
   * - M118
     - ``bj_mgmt_axil``
     - A write whose address came first takes the address from the bus
     - Write response differs from the model
   * - M119
     - ``bj_commit``
     - A forwarding drop wins over a receive error
     - Wrong drop cause
   * - M120
     - ``bj_commit``
     - A frame refused on every port still learns
     - Learn request the model does not expect
   * - M121
     - ``bj_commit_context``
     - The pending count falls at the take instead of the retire
     - Wrong pending count
   * - M122
     - ``bj_commit``
     - A cut-through frame is counted again at its end record
     - Second count of a cut-through frame
   * - M123
     - ``bj_time_counter``
     - A negative step adds its seconds
     - Time differs from the counter model
   * - M124
     - ``bj_time_counter``
     - No fold for a double carry of the nanoseconds
     - ``fold_in_range`` assertion
   * - M125
     - ``bj_time_counter``
     - The linear rebuild is one shift short
     - ``lin_tracks_time`` assertion
   * - M126
     - ``bj_time_counter``
     - The linear copy ignores a step it follows
     - ``lin_tracks_time`` assertion
   * - M127
     - ``bj_commit``
     - The preemptable round-robin moves when an express frame is taken
     - Round-robin order differs from the model

The tests are ``tb_fwd_pipeline``, ``tb_mgmt``, ``tb_commit`` and
``tb_time_gate``, and all eighteen rows are killed, so no new test was needed.
Each run stops at a failed check or assertion in a cycle of its own, well
inside the testbench watchdog, so none is killed by a build error or the
900-second limit. Three of the time counter rows are caught by the counter's
own assertions (M124 to M126). We also built ``tb_time_gate`` for those
three copies without ``BJ_ASSERT_ON`` and ran it at seed 1, and the
testbench's own checks then kill each of them: M124 at the counter model one
cycle later, M125 at a port hold and M126 at a stream gate tick that differ
from the schedule model.

The commit rework added two rows in its head queues (M128, M129), and M121
was redrawn on the pending count of the reworked contexts. ``tb_commit``
kills M128. M129 makes a context that is being refilled show the OR of its
stale head flops and the RAM head, which corrupts only the policing request
and the copy count of the preemptable budget. ``tb_commit`` now checks every
policing request field by field in the cycle its frame is taken, and the
preemptable copy count in every cycle, against its model, and it kills M129
with a wrong policing request. Its policing stand-in answers with drops,
yellow and holds chosen by the model, and every forwarding-result field is
random, where the old stimulus left ``psfp`` at 0 and sent nearly every frame
to port 0. The run fails unless it sees more than 10,000 requests and a
minimum of every answer kind. Three rows aimed at the policing request and
hold with ``draw.sh`` are killed too: M133 by the ``SlotMatchesContext``
assertion, M134 and M135 by a wrong policing request.

M103 (the filter table written early against the wildcard flags) is now
killed by a directed case of ``tb_psfp`` that clears a block with a filter
write while frames of that filter arrive every cycle. M66 is killed by a
case of ``tb_tx_ct`` whose sink takes a beat every cycle, so stream beats
meet window reads in flight, and M83 by the read-bound case that
``tb_tx_port_net`` now runs every time. M58 was waived then and is killed
since the statistics pipeline's stale-bit fix.

Four rows cover the statistics clear and the FDB hit bits, run with
``dv/mutants/run.sh stats learn``:

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Fault
     - Result
   * - M143
     - ``bj_mgmt_stat_ram``
     - An operation that a clear kills still marks its row written
     - Killed by ``tb_mgmt``, whose clear boundary check then reads a count from before the clear
   * - M144
     - ``bj_fwd_age_hits``
     - Hits on way 3 are not recorded
     - Killed by ``tb_fwd_learn``, a kept key ages out
   * - M145
     - ``bj_fwd_age_hits``
     - A hit marks every way of its set
     - Killed by ``tb_fwd_learn``, an idle key outlives 3P + S
   * - M146
     - ``bj_fwd_age_hits``
     - SA hits on way 1 are not recorded
     - Killed by ``tb_fwd_learn``, a kept key ages out

``tb_mgmt`` races clears against one row of the filter group and one of the
receive group. It drives the bus and the events cycle by cycle and checks at
the ports of the group's RAM pipeline that the race took place as planned.
In one case the row's update enters the pipeline in the cycle before a clear
and the read is issued two cycles after it, so the read must return 0. In the
other the update enters right after the clear and a second clear comes in
the cycle that the read is issued. The read must then return 0 or the one
event of the update, and a read 40 cycles later must return 0. Before the
fix the second case read 5, the row's count from before the first clear.
The testbench also takes ``+seed=<n>`` for its random stream, and the
default stream is the one it always ran.

``tb_fwd_learn`` runs in the suite at its default stream with Verilator
seed 1, and as ``tb_fwd_learn_seed2``, ``tb_fwd_learn_seed8`` and
``tb_fwd_learn_seed9`` with ``+seed=<n>`` and ``+verilator+seed+<n>`` both set
to that seed. At Verilator seeds 2, 8 and 9 it used to stop at "learn fields
of a new SA" with the drop cause ``DROP_STREAM_GATE``. The testbench left the
pipeline's stream identification ports unconnected, so ``psfp_look_i`` kept
its random initial value, and at those seeds that value said that every
header belonged to a stream whose gate was closed. The design was right. The
testbench now ties ``psfp_look_i`` to zero (no stream identified), as
``tb_fwd_pipeline`` does. A sweep of seeds 1 to 40 then showed one more
failure of the testbench at seed 12, where a key of the aging run fell into
the set that four other keys fill, so its table write failed. That set, and
the set of the full-set case before it, are now drawn away from the sets of
the keys already in the table, and seeds 1 to 40 pass.

Five rows aim at the learn path and are killed by ``tb_fwd_learn`` at its
default seed (``dv/mutants/run.sh learn``, run on a copy of the table holding
only these rows):

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Fault
     - Result
   * - M192
     - ``bj_fwd_pipeline``
     - A group SA may learn
     - Killed, a learn flag for a group SA
   * - M193
     - ``bj_fwd_pipeline``
     - An SA with a static entry at another port asks to learn
     - Killed, a learn flag for an SA with a static entry
   * - M194
     - ``bj_fwd_fdb_engine``
     - A learn moves a key only when the port is the same
     - Killed, no ``moved`` event for a station move
   * - M195
     - ``bj_fwd_fdb_engine``
     - Learns wait until a scan or flush ends
     - Killed, the key is not visible 80 cycles after its request
   * - M196
     - ``bj_fwd_fdb_engine``
     - A learn moves a static entry
     - Killed, a ``moved`` event for a learn on a static entry

M195 survived at first, because the latency check counted its 80 cycles from
the moment the learn FIFO had drained. It now counts from the request.

The aging run of ``tb_fwd_learn`` also fills four sets with dynamic entries.
Two sets take DA hits and two take SA hits, on the even ways of one set and
the odd ways of the other, so every way of each lookup side is kept in one
set and left idle in another, next to ways that are hit. The testbench reads
back the way of every entry to be sure. The earlier run kept only two keys,
each alone in its set and so in way 0, and it passes with M144.

The rows for the linked pending count (M205 to M207), the first-beat block
(M240 to M249) and the gate engine's next-close times and lap counts (M250
to M259) were run on their own with ``dv/mutants/run.sh`` on a table of just
those rows. All were killed except M256, which keeps a far change time's lap
count from counting down. ``tb_gate_dense`` checks only that no list swaps
early, and the run that reaches a far swap through a step
(``tb_gate_far_step``) is a known failure, so M256 is waived in
``dv/mutants/waivers.txt``.

The bank wheel's rows were run the same way, on a copy of the table holding
only them. M260 (a read lane's express access decoded from the write lane)
fails the ``bank_wheel`` proof, M261 (reads and writes swapped in the spare
round-robin's requests) and M262 (every discard lane decoded as lane 0) fail
``tb_buffer_manager`` on the bank's grant assertions, M263 (an unused
cell charged to admission) fails it on admission's held count going negative,
and M264 (an unused cell never freed) on the free cell count at idle. All five
were killed. The rows of the slot arbiter
(M80, M81) and of the read count clear (M19), whose lines are gone, left the
table.

The rows on the one-transmitter logic of selection, the adapter and the
express checker fail these checks. The first-beat checks of gate, fit and
hold sit in ``stop``, where M240 and M246 drop the hold or the gate from
``stop[SIDE_PRE]`` and M245, M247 and M273 change ``stop[SIDE_EXP]``. M269
lets the preemptable side yield only to an express class that is eligible,
and M270 makes ``exp_clear`` read the preemptable side's classes.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault in the copy
     - Failed
   * - M281
     - ``wire_o`` leaves out a first beat that is shown but not taken
     - ``tx_gate``, one transmitter at the MAC, step 11
   * - M282
     - ``clear`` ignores the other side's busy class
     - ``tx_select``, class busy on the other side, step 1
   * - M283
     - The preemptable first beat yields to a clear express class while the
       express side is busy
     - ``tx_select``, preemptable first beat as its own checks allow, step 3
   * - M284
     - ``exp_going`` ignores the express side's own checks
     - ``tx_select``, preemptable side starts its highest class, step 1
   * - M285
     - The preemptable first beat does not yield to a selected express
       frame that can go
     - ``tx_select``, preemptable first beat yields, step 4
   * - M286
     - The preemptable side never yields in selection
     - ``tx_select``, both sides start, step 1
   * - M287
     - The express first beat ignores a preemptable frame on the wire
     - ``tx_select``, first beat alone on the wire, step 3
   * - M288
     - The preemptable first beat ignores an express frame on the wire
     - ``tx_select``, first beat alone on the wire, step 2
   * - M289
     - Eligibility ignores the other side's frame on the wire
     - ``tx_select``, start beside the other side's frame, step 1
   * - M290
     - ``bj_tx_assert_express`` counts a wait behind a preemptable frame on
       the wire with preemption inactive
     - ``tb_tx_port_net``, ``PortExpressBound``
   * - M291
     - The adapter never shows an express frame as unsent, so a
       preemptable first beat goes ahead of a selected express frame
     - ``tb_tx_port_net``, ``PortExpressBound``

The rows of ``sel``, ``first`` and ``express`` (34 rows before M291) were
run with ``dv/mutants/run.sh``, one unit at a time. 33 were killed and M47 is
proved equivalent. M273 fails the bounded express job at step 13, on the
harness's invariant on the selection age of a pending express frame, and
not on the delay bound. ``tx_gate`` does not decide M287 (its base case of
12 steps passes and its induction fails), so the row names ``tx_select``.
The bounded express job without a fault takes about 39 minutes and was not
run on this tree.

Proofs
------

``make formal`` runs SymbiYosys on the harnesses in ``dv/formal``. Each
harness instantiates one unit, constrains its inputs to what its neighbours
do, and states its properties as immediate assertions, because Yosys takes
no SVA sequences. Every job runs two engines: ABC's PDR, which proves, and a
k-induction engine whose base case finds short counterexamples. A job passes
only when the log says the proof is done and passed, so a time-out or an
error fails the target. Each job is a make target of its own
(``make formal-cell_free``), with a limit of ``FORMAL_TIMEOUT`` seconds (2,400
by default). SymbiYosys is started without make's job server. As a client of
it a proof can wait for tokens that the proofs beside it hold, and in one CI
run under ``make -j6`` six proofs that take minutes here were still running
when CI stopped them two hours later.

.. list-table::
   :header-rows: 1

   * - Job
     - Unit and size
     - Property
   * - ``read_count``
     - ``bj_bm_read_count``, full size, ops on two rows
     - Every read op reports the fanout reached exactly when the reads of
       that cell since its write, counted in the harness, meet the fanout,
       with ops on another row in between (DR7). The count logic treats all
       rows alike, so two rows stand for all of them.
   * - ``bank_wheel``
     - ``bj_bm_wheel`` and the eight ``bj_bm_wheel_grant`` with ``BJ_FORMAL``
       (wheel of 8 lanes, 2 ports, 4 discard lanes), free requests
     - Every bank serves exactly the lane (t - ``WHEEL_OFFSET[b]``) mod
       ``WHEEL_LEN`` in cycle t after reset, every lane visits every bank
       exactly once per turn and in bank order, and every bank grants at
       most one access, only to a requester at that bank, to the owner's
       access (express before preemptable) whenever the owner has one, and
       to some requester whenever one waits. PDR and k-induction both prove
       it in about 20 s. With bank b given the offset of bank b + 1 in a
       copy of ``bj_bm_wheel`` the proof fails in the base case at step 2,
       and the owner decode fault M260 fails it too.
   * - ``fwd_arbiter``
     - ``bj_fwd_arbiter``, all 18 receive contexts
     - With headers held until taken, no header of an express context waits
       more than 13 cycles for ``hdr_ready``, and none of a preemptable
       context more than 27. The harness counts the wait of one
       context per group, chosen freely at reset and then held.
       k-induction proves it in about 12 s.
   * - ``free_list``
     - ``bj_bm_free_list`` with ``BJ_FORMAL`` (4 rows a bank, 32 cells)
     - A row handed out is never owned already, the free count equals the
       rows not owned, and a free row is offered within 3 cycles.
   * - ``cell_alloc``
     - The eight ``bj_bm_free_list`` and ``bj_bm_allocator`` with
       ``BJ_FORMAL`` (32 cells, 4 streams), free entitlement and pops
     - A bank hands the allocator only a cell in its free list, and a
       context pops only a cell in a pre-allocation FIFO, never the same
       cell as another context in that cycle. Frees come from the harness,
       only of cells that were popped.
   * - ``cell_free``
     - The eight ``bj_bm_bank`` on ``bj_bm_wheel`` with ``BJ_FORMAL``, free
       reads, writes (used or unused) and discard ops
     - A bank pushes a cell onto its free list exactly two cycles after the
       grant of its last read (the read whose readers bring the reads since
       its write to the fanout), of its discard op or of its unused cell
       write, and at no other time.
       Contexts take only free cells and write their own, and the transmit
       sides read only stored cells, never more often than the fanout.
   * - ``cell_discard``
     - ``bj_bm_discard`` (4 lanes), frames of 1 to 6 cells (two chain
       reads in flight), free grants
     - Each lane frees the cells of its own frame in order, each exactly
       once, following the ``next2`` chain, and goes idle only after the
       last.
   * - ``tx_select``
     - ``bj_tx_select``, free inputs
     - The preemptable side never starts while hold is requested, no side
       starts a class whose gate is closed, that is not staged, not mapped to
       it, short of credit or (where length-aware gating applies) too long,
       and with preemption inactive the sides never start together. The side
       mapping and the preemption status change freely, and a class never
       starts on one side while its frame, or the last beat of its frame, is
       still on the other.
       With preemption inactive no first beat is let go while the other side
       has a frame on the wire, and the preemptable side neither selects nor
       lets its first beat go while express starts, has an idle side with a
       class to start, or has a selected frame not yet offered that its own
       checks let go. An open express side with a class it can start starts
       the highest one unless preemption is inactive and a preemptable frame
       is on the wire, and its first beat waits only for its own checks and
       that frame. When express is held up and off the wire, or preemption is
       active, the preemptable side starts its highest class if it is open
       and not held, and its first beat waits only for its own checks (hold,
       gate and fit). The harness assumes what the adapter shows: an idle
       side is open, a busy side is open only with its frame on the wire
       (``tx_gate`` proves this for the adapter), and an express frame not
       yet offered keeps its side busy.
   * - ``tx_lag``
     - ``bj_tx_lag`` with ``BJ_FORMAL`` (2 classes), free time to close,
       speed, front entries and side frames
     - Whenever a class reads fresh, ``fit`` equals the rule of
       ``doc/interface.rst`` (length-aware gating) computed exactly in the
       harness: ``ceil((L' + 20) * 8 / R) + 32 <= ttc``, with ``ttc`` and the
       speed of three cycles before. A class with a known length reads fresh
       exactly when its front entry has not changed in the last three cycles.
       The harness lets a front entry change only in the cycle after
       ``bj_tx_port`` flags it, and takes lengths up to 9,216 octets. In
       every cycle each side's ``side_fit_o`` equals the same rule with 10 ns
       in place of 32, on the side's length, edit and class and on ``ttc``
       and the speed, all of three cycles before. The side's frame and class
       change freely in every cycle, the class being one of the port's.
   * - ``tx_hold``
     - ``bj_tx_adapter`` of network port 0 and its ``bj_tx_select``, with
       ``BJ_FORMAL`` (2 classes, 32 cells), every input free
     - No new preemptable frame offers its first ``tvalid`` while
       ``hold_req_o`` is high.
   * - ``tx_gate``
     - Same harness
     - A new frame on either side offers its first ``tvalid`` only while the
       gate of the class last selected on that side is open. An express
       frame, and a preemptable frame while the registered preemption status
       is inactive, must also fit: by the selection's check up to the fourth
       cycle after selection, and by the side's own check (a free input
       here) from the fifth. With the registered preemption status inactive,
       no first beat is offered while the other side has a frame open or a
       beat shown. A busy side is open for selection only with its frame on
       the wire.
   * - ``queue_manager``
     - ``bj_queue_manager`` with ``BJ_FORMAL`` (2 ports, 2 classes, 16
       descriptor entries, so the pool is dry at 12 queued copies), free
       thresholds, pops, express classes and descriptor reserve
     - Every enqueue handshake is answered exactly once in the next cycle,
       accepts only destinations it asked for and flags a tail drop for each
       other one, and each queue's frame count equals the copies accepted
       less the copies popped. A stored frame with an accepted copy in a
       preemptable queue leaves at least the reserve of its handshake in
       ``free_desc_o``.
   * - ``queue_free``
     - ``bj_qm_free`` with ``BJ_FORMAL`` (16 entries, the first 4 held as
       queue tails from reset), free promises of up to 2 copies with a free
       express share, a free reserve, takes of promised entries and returns
     - An entry handed out is never one the harness holds, the free count
       equals the entries it does not hold, and a return always finds the
       RAM ready. Returns come from the harness, only of entries it holds.
       The available count plus the promised copies equals the free count,
       so a promised copy always finds an entry. The express answer is
       exactly "express copies <= available" and the preemptable answer
       exactly "all copies + reserve <= available", and after a promise
       that takes a preemptable copy at least the reserve is available.
   * - ``queue_order``
     - ``bj_queue_manager`` with ``BJ_FORMAL``, frame thresholds of 6 or
       below, free enqueues, pops, express classes and descriptor reserve
     - Every pop shows the oldest copy accepted into its queue and not yet
       popped, and each queue's frame count equals its copies. A stored frame
       with an accepted copy in a preemptable queue leaves at least the
       reserve of its handshake in ``free_desc_o``. The free list is assumed
       to offer free entries only, which ``queue_free`` proves.
   * - ``tx_stage``
     - ``bj_tx_stage`` with ``BJ_FORMAL`` (2 classes), staging reads answered
       once each in any order, fetches at free times
     - Every fetch is granted in its cycle, and no row write reaches an entry
       from the start of its frame until the side has fetched its last
       staged row, on both sides.
   * - ``tx_express``
     - ``bj_tx_adapter`` of network port 0 and its ``bj_tx_select``, with
       ``BJ_FORMAL`` (2 classes, 32 cells), stored frames of 64 to 1,024
       octets with every edit, reads answered ``RD_LAT`` cycles after their
       handshake, free payload, gates, holds, preemption status and MAC ready
     - From the first cycle of ``exp_eligible_o``, the express side offers
       the frame's first beat at its stream output within 8 cycles, counted
       as ``bj_tx_assert_express`` counts, and never without such a cycle,
       whatever the preemptable side does. A wait in which the gate of the
       frame's class closes, or in which preemption is inactive while a
       preemptable frame is on the wire, is left out, as in the checker.
       Without either the first beat is out by the fourth cycle after
       selection, before the side's own length check takes over. With
       preemption inactive the two sides never offer first beats in one
       cycle, nor one while the other has a frame open or a beat shown.
   * - ``tx_express_path``
     - ``bj_tx_fetch`` into ``bj_tx_editor`` of the express side, stored
       frames of 64 to 9,216 octets with every edit, free payload and MAC
       ready, eligibility formed as the adapter forms it
     - The first beat leaves the editor within 4 cycles of the first cycle
       of ``exp_eligible_o``, and never without such a cycle.
   * - ``tx_no_underrun``, bounded to 24 cycles
     - ``bj_tx_reader`` and ``bj_tx_fetch`` of one side with ``BJ_FORMAL``
       (a wheel of 8 cycles, 2 cells staged at 25 Gb/s), one frame of 1 to
       32 cells from a free head bank, started at a free cycle with its
       staged rows in place, reads granted only at the visits of the side's
       read lane with rows 3 cycles later, free staging reads sharing the
       request flop, and a MAC that takes a beat whenever its 25 Gb/s credit
       (78.125 bits per cycle from a free phase) allows
     - Once the first beat is taken, a beat is ready at every later slot of
       the MAC until the last one. Task ``less`` stages one cell fewer and
       must fail.

With the descriptor reserve, ``make formal-queue_manager`` proved in 2 min
14 s and ``make formal-queue_free`` in 20 min of wall time (k-induction) on
the shared machine at a load average of about 40. ``make
formal-queue_order`` proved in 37 min at a load average of about 70, close to
its 2,400 s limit, after a first run at the same load was stopped undecided
by that limit.

The three cell jobs make up the cell ownership proof of the buffer manager at
32 cells, and they meet at the free lists. Each harness keeps a map with the
state of every cell, updated from the ports of the units. In ``cell_alloc`` a
cell is in its bank's free list, in a pre-allocation FIFO, or out. In
``cell_free`` it is free, held by context n, written, stored with its reads
left, waiting for a discard op, or on its way to the free list. ``cell_alloc``
assumes that frees name only cells that are out, which ``cell_free`` proves,
and ``cell_free`` assumes that contexts take only free cells, which
``cell_alloc`` proves. Neither guarantee in a cycle depends on what the other
side does in that cycle, so together they hold for the whole unit.
``cell_free`` takes the discard ops as inputs, each naming a cell that waits
for one, and ``cell_discard`` proves that the engine issues exactly those, one
per cell of the frame. It assumes that a bank returns the row of a read op
three cycles after the grant and that the row holds the ``next2`` the context
wrote. The harnesses also state where the units keep each cell (every entry of
a free list or FIFO, the ops in the two bank stages, the read count RAM and
its forward register, the queue and the reads in flight of a lane) as part of
the one property. That makes the property inductive, so k-induction decides
each job. We compare entries pairwise instead of counting cells, because
counts make the solver prove pigeonhole cases, and with them the induction
step had not finished after two minutes. On a loaded machine ``cell_free``
takes about 7 minutes (4 minutes of CPU time), ``cell_alloc`` about 6 (3 of
CPU time) and ``cell_discard`` 12 s. A single harness of the whole unit with a
map and no invariants was still undecided by PDR after eight minutes.

Together ``tx_select`` and ``tx_lag`` give requirement (3) at selection: the
select proof takes ``fresh`` and ``fit`` as free inputs and shows a start
needs both, and the lag proof shows what they mean. ``tx_lag`` with the
side lanes is decided by k-induction (bitwuzla) in 12 s of wall time (30 s
of process time over both engines), the other new jobs in a few seconds. The same rules at the stream outputs are ``tx_hold`` and
``tx_gate`` (see "Hold, gate and express bound at the stream outputs"
below).

The gate engine's cycle-boundary rule is stated by ``bj_gate_assert_cycle``
(``rtl/time/``), which is bound into every ``bj_gate_walker``. It keeps its
own record of the running cycle, the start and cycle time taken when the
walker loads entry 0. Entry 0 may be loaded only when the time of the next
cycle has reached the end of that cycle (start plus cycle time) or, for a swap
or the restart after a step, the change time of the list. Inside a cycle the
entries must advance one at a time and never past the last one.
``tb_time_gate``, ``tb_gate_dense`` and the top-level testbench bind it into
the main and advance walkers of every list. With it bound and the fixes below
in, ``tb_time_gate`` (18,750,137 checks), its ``+dense`` run (26,869,289) and
``tb_gate_dense`` (32,562,421) pass at seed 1 with the same check counts as
before, and so do the top-level tests ``hold``, ``express_delay``,
``gate_accuracy``, ``gate_swap_past``, ``time_step_lists``,
``release_cancels_hold``, ``preempt_inactive_hold``, ``psfp_gate_reset`` and
``ct_cond_gate`` at their suite seeds.

The harness ``dv/formal/bj_fv_gate_cycle.sv`` runs one stream gate list with
``BJ_FORMAL`` (4 entries) on its own ``bj_gate_calc``, with 64-bit times.
Register and table accesses, the admin parameters, the change times from the
schedule calculator, steps, sets and the increment are free, within the
handshakes of ``bj_gate_params``. The copy answers in the cycle after the
request, a calculator job is granted only when asked for and ends only after
its grant, and register accesses are three cycles apart. Because the change
times are free, the roll-forward in ``bj_gate_math`` is not covered, and the
result would cover the list, walker and calculator for any change time they
are given. The base case passes to depth 12 in about 30 s, and a bounded run
went through 22 cycles without a failure in 21 minutes. The proof does not
decide yet, so there is no ``gate_cycle.sby``. With the assertions of the rule
alone, and before the fixes below, PDR proved ``CycleNextInList`` in 2 minutes
but had not decided ``CycleStartOnBoundary`` after 15 minutes on a loaded
machine. With the invariants in the harness (the walker's slots against the
record, one job in flight and each calculator stage against the walker) PDR
had proved 29 of the 40 assertions after 20 minutes, ``CycleNextInList`` among
them but not ``CycleStartOnBoundary``. k-induction of depth 12 fails on the
invariant of the slot that follows the cycle end within one increment. Until
it decides, the rule is checked by simulation only.

The harness was moved onto the narrow walker (35-bit slot times, the change
time shown to the walker modulo that width) by comparing the walker's slots
and the calculator stages with the list's ``cct_slot`` instead of its 64-bit
change time. One PDR run (``abc pdr``, depth 12, from a scratch ``.sby`` with
the same files as the harness) found an assertion violated in frame 6 after
23 minutes on a machine with a load average above 40. The run was stopped by
its 30-minute limit while it converted the trace, so the assertion and the
cause (a fault of the walker or an invariant of the harness that the change
time's near flag breaks) are not known. The harness therefore still has no
job, and the bounded result of the previous paragraph applies to the 64-bit
walker only.

The first bounded run found a race between a step and a swap in
``bj_gate_list``, and reading the code for it showed a second one. In the
cycle after a new change time was loaded, the walkers were still armed with
the old one while the row of entry 0 still read as valid. A restart due in
that cycle then loaded the new list at the old time and dropped the step's new
cycle start. A config change whose change time arrives one cycle before a
pending restart would have taken effect at the restart in the same way. The
row is now dropped in the cycle the change time loads. A swap in the very
cycle that the counter moves also cleared the restart that the step had just
staged, so the list kept its old alignment after the step. The list now keeps
that restart pending on the list it has just started.

The same rules are also concurrent assertions in bound checker modules, so
the full-size unit testbenches check them. ``bj_cq_assert``
(``rtl/cq/bj_cq_assert.sv``, bound into ``bj_queue_manager`` by
``tb_queue_manager``) keeps a model of every queue and checks the answers,
the tail drops, the frame counts, that a valid head belongs to a non-empty
queue, that each pop shows exactly the oldest copy accepted into that queue
(fanout and edit included), and that the free count plus the queued copies
stay within one pending return per queue of the pool.
``bj_fwd_assert_arbiter`` (``rtl/fwd/``, bound by ``tb_fwd_pipeline``)
checks the two arbiter bounds, leaving out the grant slots that a VLAN table
write skips.
``bj_tx_assert_lag`` and ``bj_tx_assert_select`` (``rtl/tx/``, bound by
``tb_tx_port``, the lag checker also by ``tb_tx_port_net`` and ``tb_tx_ct``)
check the fit rule, the freshness and the stable front entry, and the other
side's class at a start. The fit rule of a class is checked only while the
front entry holds a frame. Each side's fit (``LagSideFitExact``) is checked
in every cycle from the third after reset, against the rule with 10 ns on
the side's frame, class, ``ttc`` and speed of three cycles before, because
the side's descriptor is reset and changes only at a selection. With the
side check bound, the top-level tests ``lag``, ``lag_close_1g``,
``lag_close_2g5``, ``preempt_inactive_hold``, ``hold``,
``release_cancels_hold``, ``inactive_express_first``, ``smoke``,
``gate_accuracy``, ``gate_swap_past``, ``time_step_lists``,
``preempt_suspend``, ``express_delay``, ``ct_latency``, ``ct_cond_gate``,
``start_align``, ``preempt_churn`` and ``tput_64`` were run at their suite
seeds and pass, as do ``tb_tx_port``, ``tb_tx_port_net`` (also with
``+start_delay=15``) and ``tb_tx_ct`` at seed 1. An empty entry keeps the descriptor it last held,
or a random one after reset, because ``desc_q`` in ``bj_tx_stage`` has no
reset, and its length can wrap in the rule's arithmetic. The lag checker is
therefore bound into ``bj_tx_port``, where the entry's valid state
(``held``) is visible. ``bj_tx_assert_express`` (bound into
``bj_tx_port`` by ``tb_tx_port``, ``tb_tx_port_net`` and ``tb_tx_ct``) checks
the express bound, the hold and the gate at the two stream outputs, as the
MAC sees them. A beat is the first of a frame when the last beat handshake on
its side was of a last beat, and the frame starts in the cycle that beat's
``tvalid`` rises (``PortFirstSeen`` checks that this is exactly the adapter's
own first-beat flag). From the first cycle in which ``exp_eligible_o`` is
high, the express side must offer the first beat within 8 cycles, and it must
never offer one without such a wait. Cut-through frames are left out of the
bound, because their first beat also waits for the lead of the ingress
(section "Cut-through" of ``doc/interface.rst``), which can take well over 8
cycles. With the bound lowered to 3 in a copy of the checker, ``tb_tx_port``
fails on ``PortExpressBound``. No preemptable frame may start while
``hold_req_o`` is high (``PortNoPreFirstUnderHold``). An express frame, and a
preemptable frame while preemption has been inactive for 12 cycles, may start
only while the gate of its class is open (``PortExpressFirstOnOpenGate`` and
``PortPreFirstOnOpenGate``). The gate checks apply only where the rule can
hold: the MAC has taken every offered beat within 3 cycles over the last 12,
every open gate's time to close fell by at most 4 ns a cycle, and a
preemptable frame did not follow a cycle of hold. The top-level
testbench binds the three transmit checkers too, into every port. With them
bound, ``preempt_suspend``, ``hold``, ``express_delay``, ``gate_accuracy``,
``gate_swap_past``, ``release_cancels_hold``, ``preempt_inactive_hold``,
``ct_latency``, ``tput_64`` and ``tput_imix`` were run at their suite seeds
and pass. That run predates the checks at the stream outputs, which so far
were run in ``tb_tx_port``, ``tb_tx_port_net`` and ``tb_tx_ct`` (seed 1, all
pass).

Planted faults and tighter bounds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each new job was rerun on an edited copy of its unit (outside the tree), and
each failed there.

.. list-table::
   :header-rows: 1

   * - Job
     - Fault in the copy
     - Result
   * - ``tx_select``
     - The eligibility term no longer checks ``prev`` of the other side
     - Fails at once (PDR), on the new assertion against the other side's
       last beat
   * - ``tx_select``
     - Selection as it was before the port became one transmitter on the
       wire: a side waits only at selection for the other side's frame, the
       preemptable side yields to every ready express class, and the first
       beat waits only for its own checks
     - A bounded run to depth 8 that keeps going after a failure fails on
       five assertions of the one transmitter: the first-beat block against
       the other side's wire, the preemptable first beat and selection while
       express can go, the express first-beat block, and the preemptable
       start while express is held up
   * - ``tx_gate``
     - The same copy of ``bj_tx_select``
     - A bounded run to depth 12 fails at step 11, on a first beat offered
       while the other side has a frame open or a beat shown
   * - ``tx_express``
     - The same copy of ``bj_tx_select``
     - A bounded run to depth 16 fails at step 13, on a first beat offered
       while the other side has a frame open or a beat shown and on two first
       beats in one cycle. The express bound itself held to that depth.
   * - ``tx_lag``
     - At 2.5 Gb/s the scaled margin is one larger (``5 * margin + 1``)
     - Fails in the base case at step 4 and in induction
   * - ``tx_lag``
     - The side lanes take 9 ns in place of 10
     - Fails in the base case at step 4, on the side fit
   * - ``tx_lag``
     - The side lanes scale the margin by the speed of the current cycle
     - Fails in the base case at step 4, on the side fit
   * - ``queue_manager``
     - A tail drop follows the threshold check only, so a copy refused
       because the pool is dry is not flagged
     - Fails in the base case at step 16, after the pool has run dry
   * - ``bank_wheel``
     - Bank b takes the offset of bank b + 1 in ``bj_bm_wheel``
     - Fails in the base case at step 2, on the owner lane of bank 0
   * - ``cell_alloc``
     - The allocator asks a bank for a cell without checking that the
       stream's pre-allocation FIFO has room, so a cell leaves the free list
       and is lost when the FIFO is full
     - Fails in the base case at step 8, once a FIFO has filled
   * - ``cell_free``
     - A read op also reaches the fanout when the count it read was 0, so
       the first read of a multicast cell frees it
     - Fails in the base case at step 6
   * - ``cell_free``
     - The read count takes the RAM value without the forward register
       (DR7)
     - A bounded run of the harness to depth 12 fails at step 7, two reads
       of one cell in consecutive slots
   * - ``cell_discard``
     - A lane reads the row of cell 0 as well, so cell 2 comes back from
       the chain a second time
     - Fails in the base case at step 4
   * - ``tx_stage``
     - A head is popped into an entry that is still locked for its fetch
     - Fails in the base case at step 10, on the invariant that a locked
       entry holds no head. Without its invariants the harness fails on the
       row write at step 10.
   * - ``tx_express``
     - Row M273 of ``dv/mutants/mutants.tsv``: selection also blocks the
       express first beat while the preemptable side is busy
     - The base case alone (``dv/formal/bounded/tx_express_fault.sby``, 20
       steps) fails on the bound at step 13, with a preemptable frame in
       progress. The job itself fails its induction step on the bound.
   * - ``bj_fv_gate_cycle`` (bounded, no job yet)
     - The walker arms the first start of a list 1 ns before its change
       time, so the list can start one clock early
     - A bounded run without the invariants fails at step 6 on
       ``CycleStartOnBoundary``
   * - ``queue_free``
     - The read pointer of the return RAM no longer steps, so a returned
       entry is read out again
     - PDR fails at step 14 on the invariants that place every free entry
   * - ``queue_order``
     - A queue links a copy into its empty head cache while older copies
       are still in the entry RAM
     - A bounded run of the harness to depth 10 fails at step 7 on the
       invariants of the queue and of the refills in flight. The job itself,
       with a base case of 3 steps, reports it only as a failed induction.

The ``fwd_arbiter`` bounds are exact. With ``BJ_FV_TIGHT_EXPRESS`` the
express bound is 12 and with ``BJ_FV_TIGHT_PREEMPT`` the preemptable bound
is 26, and each run fails with a counterexample. The arbiter that alternated
the groups after every express grant had bounds of 17 and 18 counted the
same way.

The older rules are concurrent assertions in the units themselves
(``ReadCountNotPastFanout``, ``FreeListCountExact``, ``SelNoPreStartUnderHold``,
``SelStartGateOpen`` and the rest), which every simulation checks, and
``tb_buffer_manager`` checks the bank bounds on every handshake.

The first tries at the order of the queues did not decide. We ran
the queue manager harness with one tracked enqueue and a count of the copies
ahead of it in each queue, and with a free count that must account for every
queued copy and pending return. PDR had decided neither after about seven
minutes of CPU time, even with the frame thresholds held at 2, because the
order needs the length of each linked list in the entry RAM and the free count
needs the pending return of every queue.

The order proof is now split at the free list, in the same way as the cell
ownership proofs. ``queue_free`` takes ``bj_qm_free`` alone, and its harness
plays the linker and the queues. It takes an entry only when one is offered
and returns only entries it holds. Its invariants place every free entry in
exactly one stage (the RAM slots between the two pointers, the three read
stages, the bump stages and the ahead FIFO), never in the harness's hands and
never above the bump pointer, and allow at most one parked return.
k-induction with bitwuzla proves it in about 2 minutes.

``queue_order`` takes the whole unit and assumes of its free list only what
``queue_free`` proves, namely that an offered entry is free in the harness's
map of owners. Both maps change on the same take and return, so the two jobs
together cover the unit. The harness keeps a FIFO per queue of the copies
accepted into it (fanout and edit included), checks every pop against the
head of that FIFO, and keeps the owner of each of the 16 entries (free, the
tail of a queue, linked, or held in a head cache or a pending return). For
induction it states where the unit keeps every copy and entry: the head
caches, the rows walked from each head to its tail (parked writes and the
write in the request stage of the entry RAM included), the refills in flight
and the copy still to be linked. A parked write drains before the refill of
its own entry completes. The harness states this for each stage of the
refill from the bank of the read in the bank stage and the bank of the refill
issued in the same cycle, and a write at the head of the park may still wait
one cycle while the refill is in its second stage. A queue with a refill in
flight has no pending return. The counterexamples to induction at depth 3
came from these two rules. The park rule for the second stage was too
strict, and the rule for a refill in flight was missing.

The frame thresholds are held at 6 or below, which still lets two full queues
take the whole pool of 12 entries. To keep the job small, only the low two
bits of the tag are compared, together with the cells, fanout, edit and cut
flag. The unit never reads the tag, so a lost, repeated or swapped copy
shows with two tag values as it would with 256. The job runs a single
engine, k-induction at depth 3 with bitwuzla, which proves it in 7 to 10
minutes on the shared machine (about 4 with the thresholds held at 3). A cover run of the harness
reaches a pop from a full queue while another copy links (step 11), a refill
answered from the park (step 13) and a pop of a cut-through copy (step 3),
so the assumptions do not rule these out.

Before the split the free list was part of the order job, with thresholds up
to 6 and the full tag. k-induction at depth 4 was then still in its last step
after 25 minutes, and PDR had proved 4 of the 15 properties after 6 minutes.

The order is proved at the formal size only. At full size, order and no loss
are checked by simulation (``bj_cq_assert`` and the unit's own
``PopInOrder``), and the ownership of a cell outside the buffer manager (in the
receive contexts, commit and the queues) and the gate engine's cycle-boundary
rule are checked by simulation only.

The express bound (section "Prefetch and express delay" of
``doc/interface.rst``) is proved by ``tx_express`` on ``bj_tx_adapter`` as
built with its ``bj_tx_select``, at the express stream output (see "Hold,
gate and express bound at the stream outputs" below). Nothing on the
preemptable side reaches this path. The express side has its own reader,
fetcher, editor and staging RAM copy, its first beat comes from the staged
rows without a bank read, and the hold blocks only the preemptable side.
Cutting a preemptable frame at a fragment boundary is done by the MAC merge
sublayer (section "Gates and hold" of ``doc/interface.rst``), so the fragment
rules of 802.1Qbu are not a property of this core, and no job states them.
Cut-through frames are left out, as in the checker. The harness keeps the
cut-through reader as built but never claims it, so a stored frame that
starts at the tail of a cut-through frame is covered by simulation only.

Two other jobs stand beside it. ``tx_stage`` shows the staging rule for both
sides, while ``tx_express`` states it for the express entries only. Its
harness counts the rows in flight for every entry, in the readers and in the
write FIFOs, and with that count k-induction decides it in about 35 s.
``tx_express_path`` takes the express side's fetcher and editor alone, for
stored frames of 64 to 9,216 octets, because ``tx_express`` can name only
1,024 octets of a class at the formal size. Its harness forms
``exp_eligible_o`` from the start and the pending flag the way the adapter
does and answers each fetch one cycle later with rows of the frame's shape.
It proves that the first beat leaves the editor within 4 cycles of the first
cycle of eligibility. For frames of up to 1,024 octets ``tx_express`` covers
the same path with the adapter as built, and the modelled lines do not
depend on the length.

Hold, gate and express bound at the stream outputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The requirements state the hold, the gate and the express bound as what the
MAC sees. ``dv/formal/bj_fv_tx_adapter.sv`` takes ``bj_tx_adapter`` as built
(network port 0 with ``BJ_FORMAL``, so 2 classes and 32 cells) together with
``bj_tx_select``, wired as in ``bj_tx_port``, and watches the adapter's stream
outputs. As in the checker, a beat is the first of a frame when the last beat
handshake on its side was of a last beat, and the frame starts in the cycle
that beat's ``tvalid`` rises. A define selects the property. The gate state,
the shaper's answer, ``fresh`` and ``fit``, the holds, the preemption status,
the queue heads, the read answers, the cut-through inputs and the MAC's
``tready`` are all free for the hold and the gate, and the only constraint
is a reset in the first cycle.

The design makes both rules hold at the outputs directly. Selection names,
per side, whether a first beat may go in the current cycle, and the adapter
keeps ``tvalid`` low while the side has no frame open at its outputs (see
"Gates and hold" in ``doc/tx_port.rst``). The harness keeps its own record
of the open frame, of the class and fit at each side's last selection and of
the registered preemption status, and asserts that each equals the units'
own register. With these the induction step succeeds within its first two
cycles. Both jobs run k-induction with yices at depth 12, because the base
case must reach a first beat (step 7 in the planted-fault runs on the
current tree) to show a planted fault, and bitwuzla took over 20 minutes for that step where yices took
about a minute. ``make formal-tx_hold`` took 3 min 7 s and ``make
formal-tx_gate`` 3 min 17 s of wall time, side by side at a load average
near 30.

Both rules now hold for every frame. The two cases the earlier port harness
had to leave out, a preemptable frame kept back by a hold past its gate's
close and one selected while preemption was active whose first beat came
after it went inactive, are blocked at the first beat. Up to the fourth
cycle after selection the fit is the one seen at selection, because the
class's fit moves on to its next front entry, and from the fifth it is the
side's own fit. How both relate to the time to close is the ``tx_lag``
proof.

``tb_tx_port_net`` has a case for a first beat kept back past the selection's
check. With preemption inactive, a preemptable frame is selected while no
close is ahead, and the bench raises the hold (the schedule's, or the
software hold for one of them) in the next cycle. Under the hold, ``ttc`` of
the class drops to the frame's wire time plus 9 ns and the hold is released.
The first beat must not be offered in the next 300 cycles. Then ``ttc``
becomes the wire time plus 10 ns, and the bench records the gate, ``ttc``
and ``hold_req_o`` of every cycle and works out the first cycle, from the
fifth after selection, in which the gate is open, the hold is low and the
``ttc`` of three cycles before is at least the wire time plus 10 ns. The
first beat must come in exactly that cycle. The case runs at each speed, for
a kept, a pushed, a popped and a frame of unknown length (1,500 octets at
25 Gb/s, 1,497 pushed at 10 Gb/s, 66 popped at 1 Gb/s, unknown at
2.5 Gb/s). With ``bj_tx_select`` keeping the fit of the selection in every
cycle, in a copy outside the tree, the bench fails on its first case, where
the 1,500-octet frame is offered 32 cycles after selection, in the cycle the
hold falls, with ``ttc`` at 496 ns against the 497 it needs. With the side
lanes taking 11 ns in a copy of ``bj_tx_lag``, ``LagSideFitExact`` fails in
the same case.

The express bound on the same harness (``BJ_FV_EXPRESS``) is the job
``tx_express``. The wait is counted as ``bj_tx_assert_express`` counts it,
from the first cycle of ``exp_eligible_o`` (the selection's term or the
adapter's pending flag) to the cycle the express first beat's ``tvalid``
rises, and the job asserts that it stays under 8 cycles and that no express
first beat comes without such a wait. As in the checker, a wait in which the
gate of the frame's class closes is left out, so the gate, ``fresh``,
``fit``, the holds, the preemption status and the MAC's ``tready`` stay free
inputs. The harness assumes only the following of its environment.

.. list-table::
   :header-rows: 1

   * - Assumption
     - Reason
   * - Speed, the side of each class and each class's frame length held from
       reset, and ``init_done_i`` never falls
     - The bound is stated for stored frames on a running port. A setting
       changed under traffic is left to simulation.
   * - Every class's frames have one length, 64 to 1,024 octets, with
       ``head``, ``second``, ``len``, ``cells`` and ``qclass`` of the
       descriptor to match. Edits, VID, PCP and the other fields are free.
     - A row's octet count and last flag then follow from its address, and
       1,024 octets are the 16 cells a class can name among 32.
   * - No cut-through claim
     - The bound does not apply to cut-through frames.
   * - Every read is answered exactly ``RD_LAT`` cycles after its handshake
       with the row the address names (``next1``, ``next2``, octet count and
       last flag of the frame, no error flag), payload and timestamp free
     - The bank wheel answers each grant ``RD_LAT`` cycles later. The error
       flag marks only the last beat.

Without further help the induction step starts from states no run can
reach, and PDR and k-induction with bitwuzla, side by side, had not decided
the harness after 35 minutes.
The harness therefore keeps its own record of what the bound depends on and
asserts that each part equals the units' own registers, so every invariant
is proved along with the bound:

* where the first beat is in every cycle until it is offered (staging RAM
  read, shaping, CRC or output register), how far the wait count can have
  run by then, and the MAC's view of the open frame
* the express fetcher's rows numbered by the rows it has issued, each with
  its octet count and last flag, the editor's body octets left for each edit,
  and nothing following the last beat of a body, so that a side that can take
  a start holds nothing of its last frame but that frame's last beat
* the express reader's frame reads in cell order (flight stages, request
  flop, known addresses) and its cell FIFO holding the rows from the
  fetcher's next cell on
* for every staging entry, the reads in flight in either reader (request
  flop, parked read, flight stages) and write FIFO, in row order, as many as
  issued less written, and the staged rows and next-cell pointers of every
  held entry
* an express entry locked exactly while the express fetcher reads its rows,
  each fetcher and staging read on a class of its own side, and the
  cut-through reader idle

The preemptable side's editor, its fetcher's rows and its reader's frame
reads get no invariants. Only its staging reads are placed, as for every
entry above, and its fetcher is kept to the classes of its side, so the
induction step may start that side in any other state. k-induction with yices proves the job at depth 3. ``make
formal-tx_express`` took 80 s of wall time at a load average near 5. With the bound lowered to 4 cycles in a copy of the harness
the job still proves (66 s), so the first beat is offered within 4 of the 8
cycles that the requirement allows.

Row M273 of ``dv/mutants/mutants.tsv`` plants the fault that the bound
guards against: selection also blocks the express first beat while the
preemptable side is busy. The job fails on it in 10 s, in its induction
step, on the bound, so ``make formal-tx_express`` reports it as failed. Because a base case of 3 steps cannot reach a first beat,
``dv/formal/bounded/tx_express_fault.sby`` runs the same harness as a bounded
check of 20 steps, and ``dv/mutants/run.sh express`` runs it on the faulty
copy (``M273 killed``). It fails on the bound at step 13, after 4 min 11 s of
wall time. In the trace of the same run before the side opened at its last
beat's handshake, the express frame is selected at step 8 and a preemptable
frame at step 10, and the express first beat is held back from
step 11 while the preemptable frame is in progress.

Rows M240 to M249 of ``dv/mutants/mutants.tsv`` plant faults in the block,
M278 to M280 in the age of the selection and M275 to M277 in the side lanes
of ``bj_tx_lag``. All of them were run with ``dv/mutants/run.sh sel first
express`` on the tree with the side lanes' proof, and all were killed. Each
formal row fails in the base case of its job, on the property and at the
step below. M273 of the same run failed the bounded express job at step 13,
after 4 min 11 s of wall time. On the same tree without a fault,
``tb_tx_port`` and ``tb_tx_port_net`` pass at seed 1, ``tx_hold``,
``tx_gate`` and ``tx_lag`` prove, and the bounded express job passes its 20
steps in 23 minutes.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault in the copy
     - Failed
   * - M240
     - Selection drops the hold from the preemptable block
     - ``tx_hold``, hold, step 11
   * - M241
     - The adapter never blocks a first beat
     - ``tb_tx_port``, ``AdapterNoFirstUnderBlock``
   * - M242
     - ``tvalid`` ignores the block
     - ``tx_hold``, hold, step 11
   * - M243
     - A beat taken in its cycle still counts as shown
     - ``tx_hold``, record of the shown beat, step 8
   * - M244
     - A side never closes its open frame
     - ``tx_gate``, record of the open frame, step 8
   * - M245
     - The express block drops the gate
     - ``tx_gate``, gate, step 7
   * - M246
     - The preemptable block drops the gate and the fit
     - ``tx_gate``, gate, step 11
   * - M247
     - The express block reads the other side's class
     - ``tx_gate``, gate, step 7
   * - M248
     - The preemptable block drops the fit
     - ``tx_gate``, preemptable fit, step 11
   * - M249
     - The kept fit is taken from the side's old class
     - ``tx_gate``, record of the kept fit, step 3
   * - M278
     - The side's own fit takes over from the sixth cycle after selection
     - ``tx_gate``, record of the age, step 7
   * - M279
     - A selection does not restart the age
     - ``tx_gate``, record of the age, step 4
   * - M280
     - A late first beat still goes on the fit of the selection
     - ``tx_gate``, express fit, step 7
   * - M275
     - The side lanes take 9 ns in place of 10
     - ``tx_lag``, side fit, step 4
   * - M276
     - A side lane reads the time to close of the other side's class
     - ``tx_lag``, side fit, step 4
   * - M277
     - A side lane's margin skips its second stage, so it is a cycle newer than the wire time
     - ``tx_lag``, side fit, step 4

M278 and M279 fail first on the harness's record of the age. We also ran
them, and M280, against a copy of the harness without that record, as a
bounded check of 12 steps that passes on the design. There each fails on a
first beat's fit, M278 and M280 at step 7 on the express side and M279 at
step 11 on the preemptable side.

``tb_tx_port_net`` also fails on M275 to M278 and on M280, on
``LagSideFitExact``, ``SelAgeSaturates`` and its late-release case, but
passes with M279. Without the restart the age stays at 5 after its first
count, so every first beat goes on the side's own fit, which in the first
cycles after a selection still describes the side's previous frame.
``tx_gate`` fails on it with a preemptable frame that was selected while
preemption was active and offers its first beat within four cycles, after
preemption went inactive, on the fit of the frame before.

The concurrent checks of ``bj_tx_assert_express`` state the same properties
for simulation at full size. ``PortNoPreFirstUnderHold`` and
``PortFirstOnOpenGate`` (per side) hold for every first beat, cut-through
frames included, and the adapter asserts ``AdapterNoFirstUnderBlock``.

Burst reads on the bank wheel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The transmit readers were reworked for the bank wheel, before the wheel
itself is in the buffer manager, so the top-level runs below still use the
bank arbiter with every read marked not urgent. ``tx_no_underrun`` was run
in three ways on one side at the formal size, with 2 staged cells at
25 Gb/s:

.. list-table::
   :header-rows: 1

   * - Run
     - Staged cells
     - Result
   * - ``bounded/tx_no_underrun_pdr.sby`` task ``prove`` (ABC PDR)
     - 2
     - Not decided: stopped by its 45-minute limit at frame 18, at a load
       average near 20. It counts as not proved.
   * - ``tx_no_underrun`` (BMC, ``smtbmc yices``, in ``make formal``)
     - 2
     - No counterexample in the first 24 cycles after reset. A BMC run to
       40 cycles found none up to cycle 37 and was stopped by its
       30-minute limit.
   * - ``bounded/tx_no_underrun_pdr.sby`` task ``less`` (BMC, expected to fail)
     - 1
     - Fails at step 8: the side runs dry once the first cell has gone,
       while the first read waits for its bank.

The unit benches ``tb_tx_port``, ``tb_tx_port_net`` and ``tb_tx_ct`` pass at
seed 1 with the wheel model. Rows M265 to M267 of ``dv/mutants/mutants.tsv``
plant faults in the staging start rule and in the burst read issue, all
against ``tb_tx_port_net``. M266 (two rows in hand instead of six) and M267
(staging for 10 Gb/s at every speed) are killed by its read-bound case, and
M265 survives and is waived (``dv/mutants/waivers.txt``).

Coverage
--------

``make coverage`` builds every unit testbench and the top-level testbench a
second time, in ``build/coverage``, with Verilator's line coverage
(``--coverage-line``) and user coverage (``--coverage-user``). The define
``BJ_TB_COVER`` adds the covergroups of ``dv/tb/bj_tb_cover.sv`` to the
top-level testbench, so the binaries of ``make test`` stay as they were. The
target runs the test list of ``make test`` and each run writes its own data
file. ``dv/scripts/coverage_report.py`` merges them with
``verilator_coverage``, writes annotated sources to
``build/coverage/annotated`` and the uncovered points to
``build/coverage/uncovered.txt``, and prints the line coverage of each unit
and the hit and empty bins of every covergroup. Verilator's
``get_coverage()`` returns 0, so the report reads the merged data file. The
target fails when a test fails or a unit is under 90 %.

Verilator counts a block of statements as one line and every branch arm as
another. We count each such point once per source position and take it as
hit when any instance hit it. A point belongs to the unit of its source
folder under ``rtl/`` (``cq`` is commit and the queue manager). A run that
ends in ``$fatal`` writes no data, so a test on the known-failure list adds
nothing.

The covergroups sample the top's ports, the reference model's decisions and
the testbench's own events. The model reports its decisions through
``bj_observer`` in ``bj_tb_pkg``, whose methods do nothing in ``make test``.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Sampled at
     - Bins
   * - ``cg_ct_refused_alone``
     - Every stored prediction whose refusing condition is the only static
       condition that fails (side, ``CT_ENABLE`` at the ingress or an egress,
       a copy to port 8, PSFP, ``PORT_PREEMPT``, speed), or a dynamic one
       (pending, busy egress, gate) with every static one met
     - One per condition
   * - ``cg_ct_refused``
     - Every stored prediction, by its first refusing condition
     - One per condition
   * - ``cg_ct_open``
     - Every copy of an "either" prediction as it leaves, by the condition
       the model could not settle, crossed with cut or stored
     - Pending, busy, idle, gate, late decision (ring), an enqueue that may
       wait (link), two decisions close together
   * - ``cg_ct_speed_pair``
     - Every copy that cut through, by ingress and egress speed
     - The ten pairs with the egress no faster than the ingress
   * - ``cg_ct_stomp``
     - Every stomped copy as it leaves, by cause, crossed with whether its
       first beat left before the frame's last beat came in
     - ``tuser``, FCS, runt, oversize, ``MAX_SDU``
   * - ``cg_edit``
     - Every predicted copy
     - The six cells of "Egress edits", padding after a pop, yellow marking,
       host and trap frames kept as they are
   * - ``cg_drop``, ``cg_rx_error``
     - Every rise of the model's ``COMMIT_COUNT``, ``RX_DROP`` and ``RX_ERR``
       counts
     - The 11 drop causes, the 5 receive errors
   * - ``cg_drop_counted``
     - Every read of a ``COMMIT_COUNT`` register at the AXI4-Lite port that
       returns more than 0
     - The 11 drop causes
   * - ``cg_gate_op``
     - Every entry of a watched port's list as it starts, in the gate model
     - SetGateStates, Set-And-Hold-MAC, Set-And-Release-MAC
   * - ``cg_hold``
     - ``hold_req_o`` in the cycle before and two cycles after a list start,
       a swap, a step written and applied (``STEP_ARMED`` read as 0), the
       restart after a step and a stop
     - Event crossed with hold before, and with hold after
   * - ``cg_corner_suspended``
     - Every express frame whose first octet goes on a receive wire while the
       same port's preemptable frame is suspended, once the model has both
       destination sets
     - One egress in common, or none
   * - ``cg_corner_swap``
     - Every swap of a running list, by the old list's position at the CCT
       and whether the base time of the request was in the past
     - Mid-cycle or at a cycle boundary, crossed with base in the past or
       ahead
   * - ``cg_corner_fcs_after_start``
     - Every stomped copy of a frame with a bad FCS
     - Transmit started before the frame's end, or not
   * - ``cg_corner_inactive``
     - Every fall of ``preempt_active_i``
     - ``hold_req_o`` crossed with a preemptable frame on the transmit wire
       (sending or suspended)

The report also lists the RTL's own cover properties (``BJ_COVER``) with
their counts.

Measured coverage
~~~~~~~~~~~~~~~~~

The coverage build of the top-level testbench now finishes. Three settings
of the Makefile do it, and each applies to the unit testbenches of ``make
coverage`` as well:

* ``dv/tb/bj_tb_cover.vlt`` turns line coverage off for every file under
  ``dv/``, so only the design is counted. The covergroups are user coverage
  and are kept.
* ``--output-split-cfuncs`` cuts every generated function at 4,000
  statements (``COV_SPLIT``), because gcc's time grows much faster than the
  length of a function.
* The cold code (constructors, the coverage point table and the initial
  settling) is compiled at ``-O0`` (``COV_OPT_SLOW``), while the code that
  runs every cycle stays at ``-O1``.

With these, Verilator writes 145 MB of C++ in 298 files for
``build/coverage/top/Vtb_top``, against 113 MB without coverage. The build
took 9 minutes 19 seconds with ``JOBS=3`` on the shared machine at a load
average of about 15, and used 1.5 GB at its peak. Verilator itself took
about 85 seconds of that. The longest compile was one of the three units
that hold the testbench and design classes, at 414 seconds, and the three
``-O0`` units took between 42 and 103 seconds. We did not build with each
setting on its own, so we cannot say which of them saved the most.

Under coverage the time limit of every run is three times that of ``make
test`` (``COV_TIME_SCALE``), so ``tb_time_gate`` has 2,700 seconds and a
top-level test 4,500 seconds. The limits of ``make test`` are unchanged.

The suite has not yet been measured as a whole. The figures below come from
the coverage binaries of ``make coverage``, run with its command lines, and
were merged by ``make coverage-report``. They hold the runs listed here and
nothing else:


* 45 top-level tests, all passed: ``adm_thresholds``, ``cbs``,
  ``cbs_blocked``, ``ct_claim_late``, ``ct_cond_busy``, ``ct_cond_disabled``,
  ``ct_cond_faster``, ``ct_cond_gate``, ``ct_cond_pending``,
  ``ct_cond_preempt``, ``ct_cond_psfp``, ``ct_cond_queued``, ``ct_edit``,
  ``ct_fcs_stomp``, ``ct_guard_preempt``, ``ct_mcast``, ``ct_mcast_speeds``,
  ``ct_order``, ``ct_release``, ``ct_runt``, ``ct_two_claims``,
  ``egress_ts``, ``errors``, ``express_delay``, ``flood_mcast``,
  ``gate_swap_past``, ``hold``, ``irq``, ``lag``, ``preempt_inactive_hold``,
  ``preempt_suspend``, ``psfp_errored``, ``psfp_gate_reset``,
  ``psfp_wildcard``, ``psfp_yellow``, ``queue_thresholds``, ``regs``,
  ``release_cancels_hold``, ``reset_tail``, ``smoke``, ``tables``, ``time``,
  ``time_step_lists``, ``unicast_all`` and ``vlan_edits``.
* One unit testbench, ``tb_time_gate``, which passed in 1,347 seconds on
  the loaded machine (339 seconds of CPU time), past the 900 seconds of
  ``make test`` and inside its coverage limit.

The other 25 top-level tests and the other unit testbenches were not run to
the end with coverage, and most unit coverage binaries were not built.
``tb_time_gate_dense`` passed under coverage in 1,364 seconds, but its data
file was deleted before the report, so it is not counted. A unit's count
holds the modules that these runs instantiate.

.. list-table:: Line coverage of the runs above (``make coverage-report``, target 90 %)
   :header-rows: 1

   * - Unit
     - Lines hit
     - Lines
     - Coverage
   * - ``rx``
     - 179
     - 181
     - 98.9 %
   * - ``bm``
     - 227
     - 228
     - 99.6 %
   * - ``fwd``
     - 281
     - 306
     - 91.8 %
   * - ``commit/qm``
     - 258
     - 265
     - 97.4 %
   * - ``tx``
     - 600
     - 626
     - 95.8 %
   * - ``time``
     - 646
     - 688
     - 93.9 %
   * - ``psfp``
     - 248
     - 255
     - 97.3 %
   * - ``mgmt``
     - 392
     - 398
     - 98.5 %
   * - ``common``
     - 84
     - 85
     - 98.8 %
   * - ``top``
     - 5
     - 5
     - 100.0 %

Every unit is above 90 % from these runs alone, so no unit needs reasons
for its uncovered blocks yet. Most of the 25 uncovered points of ``fwd`` are
in the aging and learning engine (``bj_fwd_age``, ``bj_fwd_fdb_engine``),
whose tests (``learn``, ``learn_aging``) were among those not run.

The covergroups hit 124 of 158 bins. The bins that stayed empty are listed
below. Many of them belong to tests that were not run (``storm``,
``overload_whole`` and ``dr1_pool`` for the admission and commit-full drops,
``ct_slow`` and ``ct_ring_free`` for the open cut-through conditions), so we
do not yet give a reason for any of them.

.. list-table:: Covergroup bins never hit in the runs above
   :header-rows: 1

   * - Covergroup
     - Bins hit
     - Empty bins
   * - ``cg_ct_refused_alone``
     - 10 of 10
     -
   * - ``cg_ct_refused``
     - 10 of 11
     - ``other``
   * - ``cg_ct_open``
     - 11 of 23
     - ``egress_went_idle``, ``gate_near_close``, ``queued_link`` and
       ``ring_late``, each both stored and cut
   * - ``cg_ct_speed_pair``
     - 9 of 10
     - ``from_10_to_2g5``
   * - ``cg_ct_stomp``
     - 9 of 11
     - ``oversize``, alone and cut
   * - ``cg_edit``
     - 9 of 9
     -
   * - ``cg_drop``
     - 10 of 11
     - ``commit_full``
   * - ``cg_drop_counted``
     - 7 of 11
     - ``admission``, ``commit_full``, ``port_down``, ``short_frame``
   * - ``cg_rx_error``
     - 4 of 5
     - ``truncated``
   * - ``cg_gate_op``
     - 3 of 3
     -
   * - ``cg_hold``
     - 28 of 34
     - ``stop`` with every hold value before and after, and
       ``step_restart`` with hold high after
   * - ``cg_corner_suspended``
     - 1 of 2
     - ``other_egress``
   * - ``cg_corner_swap``
     - 5 of 8
     - ``base_ahead``, at a boundary and mid-cycle
   * - ``cg_corner_fcs_after_start``
     - 1 of 2
     - ``stored``
   * - ``cg_corner_inactive``
     - 7 of 8
     - Hold low with a preemptable frame on the wire

Three of the six RTL cover properties were hit. ``EngineLearnWaitsForSet``
and ``EngineLearnAndScan`` of ``bj_fwd_fdb_engine`` and ``RingClaimQueued``
of ``bj_rx_ct_ring`` were not.

A top-level run under coverage executes between 550 and 1,200 cycles per
second of CPU time (725 on average over the 45 runs). The 45 runs took
2,976 seconds of CPU time and about 56 minutes of wall time with three side
by side on the loaded machine. They stopped, as the tests do, after 2.16
million of their 5.68 million cycle limits. The 25 tests not run have 6.6
million cycles of limit between them and include every throughput test.
Together with the 16 unit coverage builds, which took 11 to 12 minutes each
here, we estimate the whole ``make coverage`` at more than an hour with
``JOBS=3`` on an idle machine. CI already takes 65 to 80 minutes without it
and must stay under 100, so ``make coverage`` is not run in CI.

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
* The threshold tests predict their drops in the test itself. A blocked
  transmitter may still take frames out of its queues and read their cells,
  which releases their charge, up to the two frames per class that the specification gives. The tests stall
  the egress behind two frames from another port in class 7 and in every
  class they use, and expect those frames, and no frame of the test, to have
  left the queue.

* The scheduled tests take a frame's selection to be 4 cycles before its first
  beat. They make the MAC transmit FIFO large enough that ``tready`` never
  holds a first beat back, and they don't check the gate of a preemptable
  frame whose first beat waited for ``hold_req_o`` to fall.
* The first start after an opening is compared with the exact cycle only when
  the class has a frame that arrived at least 200 cycles earlier, the side
  started nothing in the 40 cycles before, preemption is active, and for an
  express frame the time to close at the opening lets it pass length-aware
  gating.
* After an offset step, a list's new cycle start is the first cycle start at
  or after the arming time plus the step, 65,536 ns, the setup lead and the
  hold advance, with the arming time taken one cycle after the ``TIME_CTRL``
  write handshake.
* Every traffic test that ends with ``finish_traffic`` also compares every
  64-bit counter of the receive, transmit, class and switch groups, and the
  filter and gate rows in use, so the throughput tests check the counters at
  line rate. Counters that depend on a length the model cannot know (a
  truncated frame) are only checked for a zero high word.
* A learned entry is written within 80 cycles of commit, so tests that
  depend on it wait for the traffic to drain and 400 cycles more. The model
  applies the entry at once.
* For aging, the model keeps the last use of every entry and only decides
  presence outside the window from 2P to 3P + S after it. A lookup inside the
  window fails the test as a testbench fault. A table read is not taken as a
  use, and tests never read an entry that is still to age.
* The meter tick of a frame is taken 40 cycles plus one per beat after its
  first beat. Tests keep the bucket contents far from a frame boundary, or
  mark the meter as undecided. The copies of an undecided meter are
  optional in the scoreboard, and the test checks their count and the
  filter counters instead.
* Stream gates are held at their admin state with their lists disabled, so
  the octet count of a gate never clears during a test.

The MAC transmit FIFO holds 128 octets unless ``+TX_FIFO=<octets>`` says
otherwise. A larger FIFO is useful to tell a slow egress from a starved one. With
``+UNDERRUN_COUNT`` a transmit underrun is counted and shown instead of
stopping the run, which helps to see what else a failing run would show. The
suite never sets it.
