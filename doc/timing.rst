Timing
======

We synthesize each unit with the OpenROAD flow on ASAP7 (RVT cells, slow
corner WC) and time it against one 320 MHz clock, ``clk_i`` with a period of
3,125 ps. All figures in this document are in picoseconds. The flow reads the
whole file list with the slang front end, defines ``SYNTHESIS`` and
``BJ_MACROS``, and keeps the hierarchy of large modules. With ``BJ_MACROS``,
``bj_ram_sp`` and ``bj_ram_tp`` arrays over 4,096 bits become tiles of
``fakeram7_*`` and ``fakeregfile_128x64``, and the flow treats those as black
boxes with the Liberty timing of the platform.

Running it
----------

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make synth``
     - Whole switch (``bj_tsn_switch``) at full size, built bottom up
   * - ``make synth-unit UNIT=<module>``
     - One unit top at full size, ``PORT`` = 0 where the unit has it
   * - ``make synth-unit UNIT=<module> REDUCED=1``
     - The same with ``BJ_REDUCED``, in a separate build folder
   * - ``STAGE=place syn/timing.sh <module>``
     - Floorplan and placement, then timing with wires estimated from the
       placed pins

The flow writes into ``build/syn`` in the repository (set ``SYN_WORK`` to
move it). The script prints the cell count, the worst setup slack (WNS), the
total negative slack (TNS), the worst hold slack and the worst path for each
pair of start and end registers, with the number of cells on it. The full
report, with the three worst paths cell by cell, is
``reports/asap7/<module>/<variant>/timing_<stage>.txt`` in that folder.

Whole switch
~~~~~~~~~~~~

A single Yosys run over the whole switch never finished. It spent hours in
the generic ``synth`` and ``opt`` passes over about two million cells in one
process, and slang names every instance of a module as a module of its own,
so the nine receive adapters and nine transmit ports were each optimized and
mapped separately. ``make synth`` therefore builds the switch bottom up
(``syn/bottom_up.mk``):

1. Each unit below the top is synthesized on its own by the OpenROAD flow,
   with the same settings as ``make synth-unit``. Up to three Yosys runs go
   side by side (``SYN_JOBS``), one core each, the longest first. The
   receive adapter and transmit port are synthesized twice, for port 0 and
   for the management port 8.
2. The top is synthesized with those units as black boxes. It holds only the
   two management gearboxes and the wiring (2,194 cells), and it is
   flattened, because Yosys can't weigh black boxes when it decides which
   hierarchy to keep.
3. ``syn/netlist.py`` gives the management port copies their own module
   names (suffix ``_p8``) and points instances ``g_rx[8]`` and ``g_tx[8]`` at
   them.
4. The flow reads all netlists as one (``SYNTH_NETLIST_FILES``), links the
   switch in OpenROAD and times it with the same SDC and the same two
   reports (netlist and buffered) as a single unit.

Network ports 1 to 7 use the port 0 netlists. Their RTL differs from port 0
only in the constant stream number that each receive context writes into
its frame headers, so the logic and its depth are the same.

Each step is incremental, because the OpenROAD flow keeps a netlist until
its sources change.

Constraints
-----------

Every data port has an input or output delay of 25 % of the period (781 ps)
for setup and 5 % (156 ps) for hold, because each port faces a register of a
neighbouring unit through a little logic. Inputs are driven by ``BUFx2`` and
outputs carry 4 fF. ``rst_ni`` is a false path. Before placement we also
switch off recovery and removal checks, because the reset net has thousands
of sinks and no buffers yet. There is no clock uncertainty, and the clock is
ideal.

Netlist and buffered figures
----------------------------

A synthesized netlist has zero wire delay but also no buffering of its own
beyond what ABC adds. A net that drives every address pin of a row of macro
tiles then shows several nanoseconds on one gate (an ``AO21x1`` driving 256
``fakeregfile_128x64`` address pins takes 8.2 ns), which placement would
never leave. The script therefore reports each netlist twice: as
synthesized (*netlist*), and after ``repair_design -pre_placement`` has
buffered it to the Liberty slew, capacitance and fanout limits, still with
zero wire delay (*buffered*). The buffered figure is the one to design
against. The placement trial below shows what wires add.

Results
-------

All figures were measured with ``make synth`` on the RTL that contains
every unit, including cut-through, at full size and the slow corner. The
machine has 8 cores and 24 GB and was shared with other builds. Its load
average stood between 13 and 27 during the run, so each Yosys process got
40 to 50 % of a core, and the times below are about twice what a quiet
machine would need.

Unit netlists
~~~~~~~~~~~~~

Cells are those of the Yosys netlist, with each macro tile counted as one
cell. The time is the wall time of the Yosys run (step ``1_2_yosys``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Yosys time
   * - ``bj_tsn_switch`` top, units as black boxes
     - 2,194
     - 1 min
   * - ``bj_queue_manager``
     - 118,538
     - 10 min
   * - ``bj_commit``
     - 195,897
     - 12 min
   * - ``bj_fwd_pipeline``
     - 292,426
     - 18 min
   * - ``bj_buffer_manager``
     - 440,099
     - 27 min
   * - ``bj_mgmt``
     - 272,408
     - 29 min
   * - ``bj_tx_port``, port 0
     - 309,023
     - 33 min
   * - ``bj_psfp``
     - not finished
     - more than 75 min
   * - ``bj_time_gate``
     - not finished
     - more than 55 min
   * - ``bj_tx_port``, port 8
     - 143,037
     - 12 min
   * - ``bj_rx_adapter``, port 0
     - not finished
     - more than 5 min
   * - ``bj_rx_adapter``, port 8
     - not started
     -

The eight finished netlists hold 1.77 million cells. In every finished unit
run ABC took 60 to 72 % of the Yosys time, and most of the rest went to the
``opt`` rounds. ``bj_buffer_manager`` took 60 minutes to its netlist in the
earlier round, run alone under a similar load, and now takes 27.

Three units dominate the run:

- ``bj_tx_port`` is 309,023 cells, and 155,283 of them are the cut-through
  reader ``u_adapter.g_ct.u_ct_reader`` (81,669 ``OA21x2`` and 28,684
  ``AO21x1``, with about 1,300 flops). With eight network ports the readers
  alone come to about 1.24 million cells. The management port has no
  reader, and its port is 143,037 cells.
- ``bj_psfp`` spent about 30 minutes in the generic passes and then stayed
  in ABC on ``u_sid``, the stream identification table of 256 key and mask
  entries held in flops and compared all at once, as it did in the earlier
  round.
- ``bj_time_gate`` was still in the ``opt`` rounds after the technology
  mapping of flops (``opt_clean`` round 88 of step 7) when the run was
  stopped.

Unit timing
~~~~~~~~~~~

Each unit netlist was also timed on its own with ``make synth-unit``, one
unit at a time on one core, which reuses the netlist above. WNS is the worst
setup slack and is positive when the unit meets timing.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells buffered
     - WNS netlist
     - TNS netlist
     - WNS buffered
     - TNS buffered
     - Hold WNS
   * - ``bj_queue_manager``
     - 132,934
     - 601
     - 0
     - 434
     - 0
     - 67
   * - ``bj_commit``
     - 212,258
     - 1,076
     - 0
     - 1,086
     - 0
     - 78
   * - ``bj_fwd_pipeline``
     - 326,609
     - -4,828
     - -8,315,996
     - 1,354
     - 0
     - 67
   * - ``bj_mgmt``
     - 296,190
     - 943
     - 0
     - 972
     - 0
     - 67

The forwarding pipeline fails on the netlist only because ``init_done_o``
drives the write address of all three FDB copies (``u_fdb/u_copy_a`` to
``u_copy_c``) before any buffer is inserted (3 cells, -4,828). After
buffering that net no longer shows. The worst path between registers runs
from ``u_engine/u_learn_fifo`` to ``u_age_hits``. It misses by 38 ps on the
netlist, where nothing is buffered, and passes with 1,697 after buffering.
The unit timing of ``bj_buffer_manager`` and of the transmit port was not
reached.

Whole switch
~~~~~~~~~~~~

The bottom-up run was started with three Yosys jobs and stopped after 97
minutes, with ``bj_psfp`` and ``bj_time_gate`` still in Yosys and the
receive adapter begun, so the switch was never linked and no whole-switch
figure of the current RTL exists. Had ``bj_psfp`` finished, the run would
still have needed the two receive adapters, and then the link and timing
of more than 3.9 million cells (the finished netlists with every port
instance counted, before the receive adapters, stream filtering and the
gate engine). The link step itself was checked on the
finished netlists (the top, ``bj_commit`` and ``bj_queue_manager``), which
OpenSTA read and linked without error. The unit timing runs above went on
one further core beside the three Yosys jobs.

Worst paths
-----------

Buffered figures, one line per pair of start and end registers, instance
paths below the unit top.

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack
     - Cells
     - Path
   * - ``bj_queue_manager``
     - 434
     - 57
     - ``enq_req_i`` (the descriptor's class and cell count) through the
       threshold compares and the accept set to ``cells_o`` of queue
       (3, 2). The same input reaches ``frames_o`` of queue (6, 7) with 502
       and ``link_left_q`` with 717. No register-to-register path and no
       macro pin is among the worst.
   * - ``bj_commit``
     - 1,086
     - 14
     - ``ct_idle_i`` to ``enq_req_o``, a path from input to output port.
       The worst path from a register runs from the count of context 0's
       result FIFO to the output ``pol_req_o`` (1,451, 23 cells).
   * - ``bj_fwd_pipeline``
     - 1,354
     - 6
     - ``tbl_req_i`` to ``tbl_ready_o``, from input to output port. The
       worst register path runs from the learn FIFO's read pointer
       (``u_engine/u_learn_fifo``) to a bit of the hit flops of
       ``u_age_hits`` (1,697, 43 cells).
   * - ``bj_mgmt``
     - 972
     - 50
     - ``s_axil_awaddr_i`` through the register decode to ``cfg_o`` and
       ``step_sec_q`` in ``u_regs``.

Placement trial
---------------

We placed two units with ``STAGE=place`` (floorplan at 40 % utilization,
global placement, ``repair_design`` and detailed placement) and timed them
with wire parasitics estimated from the placed pins. Recovery and removal
are checked here. The trial was run on the RTL before the gate engine and
stream filtering were added and has not been repeated since, so it shows
what wires cost rather than where the units stand now.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - WNS netlist
     - WNS buffered
     - WNS placed
     - Worst placed path
   * - ``bj_time_gate``
     - 6,244
     - 1,330
     - 1,292
     - 1,177
     - ``ctl_i`` to ``sec_offset_q`` (19 cells)
   * - ``bj_fwd_pipeline`` (reduced)
     - 22,763
     - n/a
     - n/a
     - 1,344
     - ``cfg_i`` to the read address of ``u_vlan.u_ram`` (tile row 28,
       12 cells)

In ``bj_fwd_pipeline`` the placer's ``repair_design`` inserted 2,635
buffers on 521 nets that broke slew or capacitance limits, and the
``init_done_o`` net that failed by 2,267 in the netlist no longer shows
among the worst paths. Detailed placement of that unit failed on one buffer
(``DPL-0036``), so its figure is taken after global placement and repair,
before legalization. Wires cost 115 ps on ``bj_time_gate``. In
``bj_fwd_pipeline`` the path from ``cfg_i`` to the address of the VLAN
table, whose 32 tiles are spread over the block, lost about 650 ps (1,989
buffered, 1,344 placed). The VLAN
table has the same size in both builds, so the comparison holds even though
only the placed run is reduced.

Other runs
----------

No unit was taken through clock tree synthesis or routing, so hold figures
use an ideal clock and mean little. Only the slow corner (WC) is timed. The
figures belong to the RTL as it stood when they were measured and will move
as the units change.
