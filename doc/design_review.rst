Design review
=============

The architecture plan was reviewed before design work by working concrete
cases through it: operations that meet on the same state, full queues, errors
and resets in mid-operation, and the budgets. A second reading of the plan
against the requirements added the R cases. Each fault below has its fix and
the test or run that covers it. "Not built" means the part is not in the RTL
yet. Its rule is in ``doc/interface.rst`` and its case in the test plan
(``doc/verification.rst``).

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
     - The first two cells of every express head are staged in the transmit
       adapter, and every side stages two cells before it starts a frame.
     - ``tb_tx_port``, ``express_delay``. ``make formal`` proves the bank
       wait bounds the staging relies on (``bank_arbiter``), not the express
       bound end to end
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
