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

Full size, slow corner, measured with ``make synth-unit UNIT=<module>`` on
the RTL that contains the gate engine, stream filtering and the register
bus. WNS is the worst setup slack and is positive when the unit meets
timing. The cell count is that of the buffered netlist, with each macro tile
counted as one cell. The units were run two at a time with two cores each,
smallest first.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells (buffered)
     - WNS netlist
     - TNS netlist
     - WNS buffered
     - TNS buffered
     - Hold WNS
   * - ``bj_time_gate``
     - not finished
     -
     -
     -
     -
     -
   * - ``bj_psfp``
     - not finished
     -
     -
     -
     -
     -
   * - ``bj_mgmt``
     - not finished
     -
     -
     -
     -
     -
   * - ``bj_fwd_pipeline``
     - not finished
     -
     -
     -
     -
     -
   * - ``bj_commit``
     - not finished
     -
     -
     -
     -
     -
   * - ``bj_tx_port``
     - not finished
     -
     -
     -
     -
     -
   * - ``bj_queue_manager``
     - 132,834
     - 597
     - 0
     - 474
     - 0
     - 67

``bj_queue_manager`` was run later than the others, alone on one core
(``NUM_CORES=1``) on a loaded machine, in 18 minutes. It has the entry and free
RAMs built from single-port banks (``doc/commit_queue.rst``), 32
``fakeram7_2048x39`` macros in all (118,522 cells before buffering).

``bj_rx_adapter`` was not rerun. ``bj_buffer_manager`` with the urgent-read
arbiter was run after the queue manager, alone on one core, and took 60
minutes to the netlist on a loaded machine: 440,230 cells, WNS -3 and TNS -7
on the netlist, hold 48. Its buffered timing had not finished when the run
was stopped. The worst netlist path (28 cells) runs in bank 1 from the read
count stage's row register through the count forwarding compare and the free
push to the free list's write pointer. Ports to ``rd_ready_o`` show 458. The
buffer manager row below is the older run, before the gate engine and stream
filtering were added, and the whole switch is timed separately with
``make synth``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells (buffered)
     - WNS netlist
     - TNS netlist
     - WNS buffered
     - TNS buffered
     - Hold WNS
   * - ``bj_rx_adapter``
     - 46,376
     - 1,081
     - 0
     - 835
     - 0
     - 81
   * - ``bj_buffer_manager``
     - 354,897 (netlist)
     - 545
     - 0
     - not finished
     - 
     - 48

Worst paths
-----------

One line per failing or tightest path group, buffered figures, instance
paths below the unit top.

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack
     - Cells
     - Path
   * - ``bj_rx_adapter``
     - 835
     - 51
     - ``g_side[*].u_context``: ``check2_crc_q`` to ``buf_req_q`` and
       ``buf_end_q``. Passes with a quarter of the period to spare.
   * - ``bj_queue_manager``
     - 474
     - 57
     - ``enq_req_i`` (the descriptor's class and cell count) through the
       threshold compares and the accept set to ``cells_o`` and
       ``frames_o`` of a queue. The same input reaches ``free_desc_o``
       (604) and ``link_left_q`` (698). No register-to-register path and no
       macro pin is among the ten worst.
   * - ``bj_buffer_manager``
     - 545 (netlist)
     - 23
     - ``rd_req_i`` and ``wr_valid_i`` straight through the bank arbiters
       to ``wr_ready_o`` and ``rd_ready_o``, a path from port to port that
       spends half the period in the neighbours' budgets. Register paths
       start at 1,211 (``wr_valid_i`` to ``u_discard/queue_q``).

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

What was not run
----------------

Of the seven units of this round only ``bj_queue_manager`` finished
synthesis. We started
``bj_time_gate`` and ``bj_psfp`` together, each on two cores, and stopped
both after 45 minutes on a machine loaded about three times over. At that
point ``bj_psfp`` had mapped its top, ``u_gate`` and ``u_meter`` with ABC
and had spent 15 minutes in ABC on ``u_sid``, the stream identification
table of 256 key and mask entries held in flops and compared all at once.
``bj_time_gate`` was still in the generic optimization before mapping and
held 6.8 GB. Four other units (``bj_mgmt``, ``bj_fwd_pipeline``, ``bj_commit`` and
``bj_tx_port``) were never started, and ``bj_queue_manager`` was run later on
its own (see the results above).
Their figures from the earlier round were dropped because the RTL has
changed since. There is therefore no measured slack for the gate engine,
stream filtering or the register bus, and no failing path to report.

Whole switch
------------

``make synth`` finished once, on the RTL of the earlier round (before the
gate engine, stream filtering, learning, the statistics RAMs and the bank
rework went in). With the platform's speed script ABC had mapped about 90
kept modules in 80 minutes and was still going, because that script runs
five rounds of mapping on every module. We switched the flow to the area
script (``ABC_AREA`` in ``syn/config.mk``), which maps each module once and
leaves timing to the buffering and resizing that follow. The whole run then
took 75 minutes, 40 of them in ABC.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells after synthesis
     - 1,979,900
   * - Cells after pre-placement buffering
     - 2,218,499
   * - Worst setup slack, netlist
     - -6,866 ps
   * - Total negative slack, netlist
     - -27,102 ns

The worst netlist path starts at a head register of queue (8, 1) and ends on
the read address of the queue manager's entry RAM, one net driving the
address pins of all 256 ``fakeregfile_128x64`` tiles (48 cells on the path).
The second is the link descriptor register into the same RAM's write address
(-2,981 ps, 10 cells). Both RAMs of the queue manager have since been rebuilt
from single-port banks with registered requests, and the unit alone now
passes with 474 ps (above). The buffered timing of the whole switch was stopped
after buffering, before its slack was reported, because it held 8 GB while
other builds needed the memory.

A run of the RTL with the gate engine, stream filtering, learning and the
statistics RAMs stopped after 95 minutes of Yosys at the flow's memory check
(``SYNTH_MEMORY_MAX_BITS``): the transmit reader's 8-row cell FIFO, 5,040
bits in ``bj_fifo``, had been inferred as a memory. ``bj_fifo`` now keeps its
slots in a packed vector, so every FIFO stays in flops. A second run, with
the queue manager's new memories and the stream gate lists in RAM but
without cut-through, was still in Yosys after 85 minutes when these notes
were last changed, so no whole-switch figure of the current RTL exists.

Other runs
----------

``bj_buffer_manager`` spent about 40 minutes in ABC on its own top level in
the earlier round, and its buffered timing had not finished. No
unit was taken through clock tree synthesis or routing, so hold figures use
an ideal clock and mean little. Only the slow corner (WC) is timed. The
figures belong to the RTL as it stood when they were measured and will move
as the units change. The reduced builds were used only for the placement
trial.
