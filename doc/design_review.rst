Design review
=============

The architecture plan was reviewed before design work by working concrete
cases through it: operations that meet on the same state, full queues, errors
and resets in mid-operation, and the budgets. A second reading of the plan
against the requirements added the R cases. A code review of the first full
build added the CR cases, and a review of the revised plan the RV cases. Each
fault below has its fix and the test or run that covers it. "Not built" means
the part is not in the RTL yet. Its rule is in ``doc/interface.rst`` and its
case in the test plan (``doc/verification.rst``).

.. list-table::
   :header-rows: 1
   :widths: 6 8 40 30 16

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR1
     - critical
     - A multicast frame passes the threshold check with fanout 3, then the
       descriptor pool empties while its copies are linked. Two copies are
       dropped, the read counts never reach 3 and the cells leak.
     - The one-cycle enqueue check counts free descriptors less those promised
       to copies still being linked, before the fanout is fixed.
     - ``tb_queue_manager`` (multicast into a nearly empty pool),
       ``dr1_pool``. The ownership proof covers one bank's free list only
       (``make formal``, ``free_list``)
   * - DR2
     - critical
     - An admin list without hold entries replaces a list while its hold
       window is open, so ``hold_req_o`` stays high for good.
     - Advance walker with its own bank select, hold state loaded at the
       change time, roll-forward adds the advance, time to close is the
       smaller of old and new while a swap is pending.
     - ``tb_time_gate`` (swap in the hold window, four mid-cycle swaps with
       past base times), ``gate_swap_past``
   * - DR3
     - major
     - A stored frame waits in commit while a later frame of the same context
       and class cuts through ahead of it.
     - Cut-through needs the context's count of frames awaiting commit to be
       zero, and every egress idle with empty express queues.
     - ``tb_commit`` (a frame cuts through exactly when every condition
       holds, pending count included), ``ct_order``, ``ct_cond_pending``
   * - DR4
     - major
     - After a time step, 72 lists queue on one divider and lists with 32-cycle
       entries miss gate changes.
     - The step is armed, every restart is computed first, then all apply in
       one cycle.
     - ``tb_time_gate`` (steps while lists run), ``time_step_lists``
   * - DR5
     - critical
     - All express heads sit in one bank when the windows open, and the ninth
       read misses the 8-cycle bound.
     - The first cells of every express head are staged in the transmit
       adapter (five at 25 Gb/s, two at 10 Gb/s, one below), and every side
       stages as many before it starts a frame. A read waits at most one turn
       of the bank wheel.
     - ``tb_tx_port``, ``express_delay``. ``make formal`` proves the wheel
       (``bank_wheel``), the start rule on one side is checked to 24 cycles
       (``tx_no_underrun``, bounded), and the express bound is not proved
       end to end
   * - DR6
     - critical
     - A slow cut-through frame waits for a whole cell before its header
       leaves.
     - The header is the first 32 octets, sent at the second beat.
       Cut-through readers take beats from a ring in the ingress context.
     - Header at the second beat and the ring of the progress record:
       ``tb_rx_adapter``. Latency per speed pair: ``ct_latency``, ``ct_slow``,
       ``ct_ring_free``
   * - DR7
     - critical
     - A broadcast cell read in consecutive slots gets stale counts from the
       count RAM and is never freed.
     - Two-stage read-modify-write with same-address forwarding.
     - ``tb_buffer_manager`` (back-to-back reads of one cell), and the proof
       ``read_count`` of ``make formal`` with the forwarding path in
   * - DR8
     - major
     - Five counter groups need 3.7 read-modify-writes per cycle against one
       RAM.
     - One RAM and pipeline per counter group and direction.
     - ``tb_mgmt`` (every event source in every cycle, counters against a
       model), ``stats_lines``, and the counter comparison at the end of the
       traffic tests, ``tput_64`` among them
   * - DR9
     - major
     - An IPV override charges one class at admission and credits another at
       release.
     - The admission class travels with the frame apart from the queue class,
       and every release credits it.
     - ``tb_buffer_manager`` (credit by admission class), ``psfp_filter``
       (IPV remap, admission counters back to zero at idle)
   * - DR10
     - major
     - A 64-octet tagged frame leaves an untag port as a 60-octet runt.
     - A pop that leaves fewer than 60 octets before the FCS pads to 60.
     - ``tb_tx_port``, ``vlan_edits``
   * - R1
     - critical
     - A cut-through frame sent wholly from the beat ring never has its cell
       read, so the cell is never freed.
     - The reader issues the normal count update for every cell it finishes,
       in the cell's bank slot, after the cell's write.
     - ``tb_tx_ct`` (every cell read once, after its write),
       ``ct_ring_free`` (``FREE_CELLS`` back to idle after a long run of
       1 Gb/s cut-through frames)
   * - R2
     - critical
     - A runt that cut through has a descriptor but no cell, and its head cell
       becomes the next frame's.
     - Once the header is sent, the frame always writes its head cell, flagged
       last and in error for a runt.
     - ``tb_rx_adapter`` (runts, and the progress record ending a runt with
       ``err``), ``errors``, ``tb_tx_ct`` (runt stomped), ``ct_runt`` (fails
       on a commit counter, see the known issues)
   * - R3
     - major
     - After a reset in mid-frame the MAC delivers the tail, which the switch
       takes as a new good frame.
     - Every frame's FCS is checked on receive, so the tail fails and is
       discarded.
     - ``tb_rx_adapter`` (reset in mid-frame), ``reset_tail``
   * - R4
     - major
     - With preemption inactive, an express frame passes its gate check but
       waits behind a preemptable frame and leaves after its gate closed.
     - With ``preempt_active_i`` low both sides act as one transmitter, and the
       check is made when the other side's frame has left.
     - ``tb_tx_port_net`` (preemption inactive), ``lag``,
       ``preempt_inactive_hold``
   * - R5
     - major
     - A release entry clears the hold already raised for the next express
       window.
     - A release is ignored once the advance walker has passed a later hold.
     - ``tb_time_gate``, ``release_cancels_hold``
   * - R6
     - major
     - Two frames cut through to one egress in consecutive cycles, and the
       second passes length-aware gating with length zero.
     - A cut-through decision claims its egress sides at once, and gating
       treats length zero as a maximum-size frame.
     - Selection part: ``tb_tx_port_net`` (unknown length checked as 9,216
       octets). Decision part: ``tb_commit`` (no port is claimed again
       within 16 cycles of an express enqueue to it). Top level:
       ``ct_two_claims``
   * - CR4
     - major
     - Each network transmit port's cut-through reader reads four slots a
       cycle out of every ingress context's 64-beat ring held in flops, about
       155,000 cells per port and 1.24 million over eight ports.
     - Each express context keeps its ring in a RAM and replays a claimed
       frame on one stream. Each reader takes the stream of its claimed
       ingress through one 8-to-1 multiplexer into its own 64-beat window RAM.
     - ``tb_rx_adapter`` (replay timing), ``tb_tx_ct``, every ``ct_*`` test,
       ``make synth-unit UNIT=bj_tx_port`` (cells in ``doc/timing.rst``)
   * - CR5
     - critical
     - The transmit frame start is on time only while at most three other
       sides are urgent at the bank of its first read, and two reads in flight
       starve a 25 Gb/s side mid-frame when every read waits long.
     - Replaced by the bank wheel. Each port's read lane visits every bank
       once per turn, a side reads its cells in bank order at every visit,
       and it starts a frame only with a turn's worth of cells staged.
     - ``make formal`` (``bank_wheel``), bounded ``tx_no_underrun``,
       ``tb_buffer_manager``, ``tb_bm_wheel``, ``tb_bm_storm``,
       ``tb_tx_port_net`` and ``start_align``
   * - CR6
     - major
     - Four 10 Gb/s ports send preemptable broadcast of 64 octets, about 1.3
       copies per cycle. Commit falls behind and express frames of other
       ports are dropped at receive.
     - Commit serves express contexts before preemptable ones, round-robin
       within each group.
     - ``tb_commit``, ``storm_isolation``
   * - CR7
     - major
     - Under overload frames are admitted and then truncated when the pool
       runs dry mid-frame.
     - A frame admitted from the shared pool needs the pool to hold
       ``ADM_HEADROOM`` cells as well, so frames are refused whole.
     - ``tb_buffer_manager``, ``overload_whole``
   * - CR8
     - major
     - The gate engine was still in ABC after 94 minutes in two whole-switch
       synthesis runs, and no whole-switch timing figure exists.
     - Each list keeps only its running entry and two slots with comparators
       in flops; the next-change arithmetic runs in calculators shared by all
       lists.
       The list parameters, change times and staged step results of all
       lists now sit in shared RAMs behind one list controller.
     - ``tb_time_gate``, ``tb_gate_dense``, ``make synth-unit
       UNIT=bj_time_gate`` (1.52 million cells before the parameter RAMs,
       not yet run after them), ``make synth`` (the whole switch linked at
       5.31 million cells, its timing not reached; ``doc/timing.rst``)
   * - CR9
     - minor
     - Rewriting stream filter 2 without ``BLOCK_OVERSIZE`` reads back the
       entry as it was before the write.
     - The design returned what was written. The reference model dropped
       ``BLOCK_OVERSIZE`` on every filter write and is fixed.
     - ``ct_cond_psfp``
   * - CR10
     - minor
     - Three planted faults survive, one more than the two waivers allowed.
     - A reset read of every gate's octet count and a check of the first
       lookup after reset kill M38 and M39. M58 stays waived with its
       argument. New directed cases kill M66 (``tb_tx_ct``), M83
       (``tb_tx_port_net``), M103 (``tb_psfp``) and M92 (``tb_gate_dense``).
       Three waivers stand, one over the limit: M58, M91 and M129, a fault in
       the commit heads that only the policing request shows.
     - ``tb_psfp``, ``make mutants``
   * - CR11
     - major
     - The proofs cover single units, and coverage is not measured.
     - Proofs at the formal size (``BJ_FORMAL``): the queue manager's answers
       and counts, selection across sides and length-aware gating, cell
       ownership at the free lists (``cell_alloc``, ``cell_free``,
       ``cell_discard``), queue order with no loss or duplicate
       (``queue_free``, ``queue_order``) and the express bound at the
       express side's frame start. Each property is also bound as assertions
       in simulation. The gate engine's cycle-boundary harness does not
       decide, and the transmit port harness at its stream outputs reaches
       only bounded depths. ``make coverage`` has measured 45 of the
       top-level tests.
     - ``make formal``, ``dv/formal/bounded/``, ``make coverage``
       (``doc/verification.rst``)
   * - RV1
     - critical
     - A frame cut through at equal speeds passes wholly through the window,
       no bank read of its cells happens, and the cells leak.
     - Every cell of a cut-through copy is released exactly once after the
       progress counters show it written, by its bank read or by a read whose
       data is dropped.
     - ``tb_tx_ct``, ``ct_release``, ``ct_mcast_speeds``
   * - RV2
     - critical
     - Eighteen sides urgent at one bank: the last is served about 21 cycles
       late and a frame runs dry after its first beat.
     - Replaced by the bank wheel, so no two sides meet at a bank. A read
       waits at most one turn of 22 cycles for its lane, and the staging
       depth covers that turn, the RAM and the path to the MAC.
     - ``make formal`` (``bank_wheel``), bounded ``tx_no_underrun``,
       ``tb_bm_storm``, ``tb_tx_port_net``, ``start_align`` and its 19
       other seeds
   * - RV3
     - critical
     - At 1 Gb/s the decision waits behind an 8-copy broadcast in the linker
       and the first beat leaves at about cycle 73.
     - Cut-through copies go straight into their empty queues' head caches
       in the decision cycle.
     - ``tb_queue_manager``, ``ct_latency_worst``
   * - RV4
     - major
     - A swap that rolls forward to 2 cycles after an old entry boundary
       lands up to about 30 cycles late with one next-change slot.
     - Each list has a second slot with its own comparator for the next
       cycle start, filled when the event is armed.
     - ``tb_time_gate``, ``tb_time_gate_dense``, ``tb_gate_dense``
   * - CR12
     - critical
     - With every side starting a long frame at once, the preemptable side
       of port 3 runs dry 12 cycles after its first beat (``start_align``).
       Arbitration lets every side meet every other at one bank, and a
       frame collects several cells in one bank when banks run short.
     - Fixed. The bank wheel replaces arbitration, and each transmit side
       reads in bursts along its lane and stages a turn's worth of cells
       before a start. Cells still follow the allocator's rotation over the
       banks, so a frame lies in bank order while its next bank has free
       cells; strict bank-order placement is not built (RV6).
     - ``start_align`` at seed 66 and seeds 1 to 19, ``jumbo_start_all``,
       bounded ``tx_no_underrun``, ``bank_wheel``
   * - CR13
     - major
     - The specification's stage count gives 71 cycles of cut-through
       latency at 1 to 1 Gb/s with every express header at once, against 64.
     - Not fixed. The arbiter of RV7 would bring the count to 66, and the
       cut-through copy written straight into the staged entry is needed to
       reach 64. Neither is in the design.
     - ``ct_latency_worst`` (68 cycles, fails, known issue),
       ``ct_latency_pairs`` (every pair 62 or less)
   * - CR14
     - major
     - The gate engine is 1,075,112 cells against 150,000, mostly in walker
       rows that carry the close offsets and in 64-bit slot times.
     - Walker rows hold gate states, operation and interval only, and the
       time-to-close block reads the close offsets of the next entry from
       the list RAM. Walker and calculator times are 35 bits, compared
       modulo that width, which took the unit to 959,131 cells. Next-close
       times and fewer calculators are not built.
     - ``tb_time_gate``, ``tb_time_gate_dense``, ``tb_gate_dense``,
       ``make synth-unit UNIT=bj_time_gate``
   * - CR15
     - minor
     - ``tb_fwd_learn`` fails "learn fields of a new SA" at simulator seeds
       2, 8 and 9.
     - A testbench fault: the stream lookup inputs were left unconnected,
       so their random start-up value closed a stream gate. Two more
       testbench faults were fixed with it (a set collision at seed 12 and a
       latency check timed from the drained FIFO). The design was right.
     - ``tb_fwd_learn`` and its runs at seeds 2, 8 and 9, ``learn_seed2``,
       planted faults M192 to M196
   * - CR16
     - minor
     - At ``start_align`` seed 7 the ``LagFitExact`` checker reads an empty
       front entry whose descriptor is not reset and fails on a wrapped
       length.
     - The check is qualified by the entry's valid state, and the checker
       is bound into the transmit port, where that state is visible.
     - ``tb_tx_port``, ``start_align`` at seed 7 (no checker failure; the
       known underrun remains), every top-level test at seeds 101 and 202
   * - CR17
     - major
     - The express bound harnesses copy adapter lines, and hold and the
       gate are proved at selection only, not at what the MAC sees.
     - A first beat now waits at the adapter's outputs while selection
       blocks it: the hold (preemptable side), a closed gate, or a frame
       under length-aware gating that did not fit at its selection. Hold and
       gate are proved on ``bj_tx_adapter`` as built with its selection, and
       so is the express bound, for stored frames of up to 1,024 octets.
     - ``tx_hold`` and ``tx_gate`` (planted faults M240 to M249),
       ``tx_express`` (planted fault M273), ``bj_tx_assert_express`` in
       ``tb_tx_port`` and the top-level tests
   * - CR18
     - major
     - Under a preemptable storm, preemptable copies can take the whole
       descriptor pool and express copies are tail-dropped, unless the
       preemptable frame thresholds are lowered.
     - The one-cycle enqueue check keeps ``DESC_RESERVE`` descriptors (reset
       512) that only express copies may take.
     - ``tb_queue_manager`` (reserve rounds), ``queue_free``,
       ``queue_order``, ``queue_manager``, ``storm_isolation`` at reset
       thresholds, planted faults M185 to M191
   * - CR19
     - major
     - The switch has no timing figure as a whole, because a linked netlist
       of 5.3 million cells does not finish timing on these machines.
     - Timing is closed by unit (``make synth-unit``, table in
       ``doc/timing.rst``). ``make boundary`` checks the hierarchical rule,
       that every signal between units leaves or enters a flop, but it has
       no completed run yet. The unit reports show unregistered input to
       output paths in commit, forwarding and stream filtering, and the top
       level holds the management gearboxes and a few gates.
     - ``make synth-unit``; ``make boundary`` (not run to the end)
   * - CR20
     - major
     - With preemption inactive (always on port 8) the preemptable side
       selects its next frame during its own last beat, so its flight never
       ends and an express frame waits for the whole preemptable backlog.
     - While the port is one transmitter the preemptable side also yields to
       an express class that is ready in every respect but the other side's
       flight.
     - ``inactive_express_first``, ``mgmt_express_order``, ``tb_tx_port``,
       ``tb_tx_port_net``, planted faults M269 and M270
   * - CR21
     - major
     - At 1 and 2.5 Gb/s a side selects its next frame while its last beat
       still waits at the MAC, so the first beat comes up to 41 cycles after
       the length check and runs past the gate's close.
     - A network port's side opens for its next selection only in the cycle
       its last beat is taken, so the first beat follows the check by the
       4 cycles the check allows for.
     - ``lag_close_1g``, ``lag_close_2g5``, ``tb_tx_port_net``, planted
       fault M268
   * - CR22
     - minor
     - A host frame is stamped when its first 128-bit beat reaches port 8's
       receive context, 2 or more cycles after its first ``mgmt_rx``
       handshake.
     - The receive gearbox captures the time at the first handshake and
       carries it with the frame.
     - ``host_ingress_ts``, ``tb_rx_adapter``, planted fault M271
   * - CR23
     - minor
     - Assertions fire on legal input: ``LagNeverFitsClosed`` on an empty
       staging entry whose unreset length wraps, and ``EditFirstNotLast`` on
       a popped cut-through runt that leaves in one beat.
     - The length-aware gating checks read only held entries, and a one-beat
       frame must be stomped.
     - ``lag_reduced_init`` at two initial states, ``ct_runt_one_beat``,
       ``tb_tx_port``, ``tb_tx_ct``
   * - CR24
     - minor
     - The reduced build keeps 5 bits of ``ADMIN_LIST_LENGTH``, so 272 is
       taken as 16, and simulation keeps bit 31 of ``GATE_SETUP_LEAD``,
       which synthesis drops.
     - The length register keeps its whole field in every build, and bit 31
       of the setup lead is not written.
     - ``gate_list_length_reduced``, ``gate_lead_bit31``, ``tb_gate_regs``,
       ``tb_time_gate``, planted fault M272
   * - CR25
     - critical
     - A class turns express while its next frame is being staged on the
       preemptable read stream, and a cell of that frame is read once on
       each side, which would free it before its last reader.
     - A side takes over an entry's staging reads only once every read
       issued on the other side has written its row. Rows written out of
       cell order would let a read of cell k + 2 go out with the address of
       cell k. ``StageWriteInOrder`` and ``StageEntryOneSide`` check it.
     - ``tb_tx_port_net_delay15``, ``tb_tx_port_net`` at start delays 0, 3,
       7, 15, 30 and 61 with seeds 1 to 4, planted fault M274
   * - CR26
     - major
     - A first beat kept back past the fourth cycle after its selection, by
       a hold, a closed gate or preemption going inactive, is offered on the
       fit found at selection. A preemptable frame held through a
       Set-And-Hold entry and released into a 300 ns window runs past its
       close, and a frame selected while preemption was active, with no
       fit then, stays back while preemption is inactive.
     - Each side checks its own frame every cycle in ``bj_tx_lag``, with
       10 ns for the check's three stages, and from the fifth cycle after
       selection its first beat waits on that check. ``LagSideFitExact``
       checks the lane in simulation.
     - ``lag_hold_release``, ``lag_late_offer``, ``tb_tx_port_net`` (late
       release case), ``tx_lag`` (side lanes), ``tx_gate``, ``tx_express``,
       planted faults on the side lanes and the age
   * - CR27
     - major
     - With preemption inactive, a side selected only while the other side
       had no frame in flight, from selection to last beat. A preemptable
       frame kept back from its first beat by a hold, a closed gate or the
       late length check kept a ready express frame off an idle wire through
       its Set-And-Hold window, or for good when it fitted no window.
     - What counts is the wire, from the first beat's offer to the last
       beat. A kept-back frame leaves the wire to the other side, the
       preemptable side yields to express frames that can go, and no first
       beat goes beside the other side's frame on the wire, including one
       started before preemption fell.
     - ``inactive_blocked_express``, ``tb_tx_port_net`` (kept-back frame
       cases), the testbench's one-transmitter check, ``tx_select``,
       ``tx_gate``, ``tx_express``, planted faults on the new terms
   * - RV5
     - critical
     - 64-octet frames into a 25 Gb/s egress wait a whole wheel turn per
       frame, and a writer with one cell ready misses its next bank.
     - Transmit bursts are built: a side loads its next read in the cycle
       after each grant and takes every visit of its lane, and a visit left
       unused goes to another waiting access (spare visit). The receive
       contexts still hold two cells, and their writes keep up through the
       allocator's bank rotation and spare visits; the multi-cell write
       burst is not built.
     - ``tput_64``, ``tput_65``, ``tput_imix``, ``wheel_spare``, receive FIFO
       peak in every test, bounded ``tx_no_underrun``
   * - RV6
     - critical
     - With strict bank order a congested port's frames fill a few banks,
       and admission by the emptiest bank refuses every port.
     - Not built. A placement with the head from the fullest bank was built
       and kept out of the design, because with it ``tput_65``,
       ``tput_imix`` and ``storm_isolation`` fail. A likely cause, not
       confirmed, is that contexts restarting together all pick the same
       fullest bank and wait for its free FIFO.
     - ``bank_full_order`` (fails, known issue), ``bank_balance`` (passes;
       the register map shows the total free count only)
   * - RV7
     - major
     - The management port's express header in the express group and a
       10-cycle pipeline give 68 cycles at 1 to 1 Gb/s.
     - Not in the design. The arbiter with only the network express contexts
       in the first group and one owed grant after eight was built, and its
       bounds of 8 and 90 cycles were proved by induction, but with it
       ``ct_claim_late`` no longer reaches a late decision and fails.
     - ``fwd_arbiter`` (express bound 13 today), ``ct_latency_worst``
   * - RV8
     - critical
     - A broadcast of the express context of port 0 waits behind 16 copies in
       the linker, and a unicast of the same class behind it cuts through
       ahead of it.
     - Fixed. A context's count of frames awaiting commit falls when the
       queue manager reports the frame's last accepted copy linked.
     - ``ct_order_linker`` (B decided while A was being linked in 18 of 32
       rounds, never cut through), ``tb_commit`` with a slow stand-in
       linker
   * - RV9
     - major
     - Close offsets read at the entry start leave the old close in place for
       2 to 4 cycles and hold a window's first frame.
     - The close offsets are read with the next entry. Next-close times that
       shift with the lists at a step are not built yet.
     - ``tb_time_gate``, ``tb_gate_dense``, ``gate_accuracy``
