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
     - Whole switch (``bj_tsn_switch``) at full size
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
``reports/asap7/<module>/<full|reduced>/timing_<stage>.txt`` in that folder.
Run time depends heavily on the load of the machine. On a quiet machine
``bj_time_gate`` once took a minute and ``bj_queue_manager`` about 15 minutes
on one core. With the machine shared by other builds, the gate engine as it
is now was still in Yosys after 45 minutes on two cores.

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

Memory organisation
-------------------

Every RAM of the design is listed below at full size, as the wrappers tile
it with ``BJ_MACROS``. ``bj_ram_tp`` uses ``fakeregfile_128x64`` tiles only
(rows of 128 words, columns of 64 bits), and ``bj_ram_sp`` uses
``fakeram7_2048x39`` for 2,048 words or more and 256-bit-wide macros below
that. Arrays of 4,096 bits or less stay in flops. The last column is the
largest number of macro pins that one net drives, which is usually a read
or write address bit (a column count for a single row, a row count for a
write data bit). A RAM that several wrappers share a net with is counted
over all of them, for example the write address of the three FDB copies.

.. list-table::
   :header-rows: 1

   * - RAM
     - Depth x width
     - Ports
     - Macros
     - Pins per net
   * - FDB copies A and B (``bj_fwd_fdb``)
     - 2,048 x 288 each
     - 1R1W
     - 2 x 8 ``fakeram7_2048x39`` each
     - 8
   * - FDB copy C
     - 2,048 x 300
     - 1R1W
     - 2 x 8 ``fakeram7_2048x39``
     - 8
   * - VLAN table, lookup and command copies
     - 4,096 x 30 each
     - 1RW
     - 2 ``fakeram7_2048x39`` each
     - 4
   * - Multicast groups, two copies
     - 512 x 9 each
     - 1R1W
     - 4 tiles each
     - 8
   * - Stream filters, two copies (``bj_psfp``)
     - 256 x 32 each
     - 1R1W
     - 2 tiles each
     - 4
   * - Meter parameters and state (``bj_psfp_meter``)
     - 256 x 100 and 256 x 129
     - 1R1W
     - 4 and 6 tiles
     - 10
   * - Receive port counters (``bj_mgmt_stats``)
     - 9 x 1,408
     - 1R1W
     - 22 tiles
     - 22
   * - Transmit port counters
     - 9 x 896
     - 1R1W
     - 14 tiles
     - 14
   * - Transmit class counters
     - 9 x 1,536
     - 1R1W
     - 24 tiles
     - 24
   * - Stream filter counters
     - 256 x 320
     - 1R1W
     - 10 tiles
     - 10
   * - Stream gate counters
     - 64 x 128
     - 1R1W
     - 2 tiles
     - 2
   * - Switch counters
     - 17 x 64
     - 1R1W
     - flops
     - 
   * - Aging hit bits (``bj_fwd_age_hits``), 16 RAMs
     - 2,048 x 1 each
     - 1R1W
     - flops
     - 
   * - Cell data, one per bank (``bj_bm_bank``), 8 RAMs
     - 2,048 x 630 each
     - 1RW
     - 17 ``fakeram7_2048x39`` each
     - 17
   * - Read counts, one per bank, 8 RAMs
     - 2,048 x 4 each
     - 1R1W
     - 16 tiles each
     - 16
   * - Free lists, one per bank, 8 RAMs
     - 2,048 x 11 each
     - 1R1W
     - 16 tiles each
     - 16
   * - Queue entries (``bj_queue_manager``)
     - 16,384 x 116 in 8 banks
     - 1R1W
     - 8 x 3 ``fakeram7_2048x39``
     - 3
   * - Free descriptors
     - 16,384 x 14 in 8 banks
     - 1R1W
     - 8 ``fakeram7_2048x39``
     - 1
   * - Transmit stage, one per port (``bj_tx_stage``), 9 RAMs
     - 32 x 630 each
     - 1R1W
     - 10 tiles each
     - 10
   * - Port gate lists, two banks per port (``bj_gate_store``), 16 RAMs
     - 256 x 306 each
     - 1R1W
     - 10 tiles each
     - 10
   * - Stream gate lists, four groups (``bj_gate_bank``)
     - 1,024 x 37 each
     - 1R1W
     - 8 tiles each
     - 8

"Tiles" are ``fakeregfile_128x64``. Before this organisation the FDB took
240 tiles (80 per copy), and its shared write address drove 240 address
pins. The VLAN table took 32 tiles per copy, 64 pins on its write address.
Both were the only RAMs over a few dozen pins per net.

FDB copies
~~~~~~~~~~

Each FDB copy must take one lookup (or engine read) and one engine write in
every cycle, and the forwarding latency leaves no room for a longer read.
We therefore build every copy from two single-port copies with a
live-value table (``bj_ram_lvt``). The table holds one flop per set that
names the copy with the newest row. A read goes to that copy, and a write in
the same cycle goes to the other copy and points the table at it, so the
port timing is the same as that of ``bj_ram_tp``. The cost is storage:
2 x 8 macros of 3,387 µm² per copy, 162,600 µm² for the three copies,
against 67,400 µm² for the 240 register-file tiles, plus 6,144 flops of
live-value table. The read path adds a 2,048-to-1 mux of the table in
front of the macro address mux, and the read data a 2-to-1 mux.

VLAN table
~~~~~~~~~~

The VLAN table sees at most one lookup per cycle and few writes, so both of
its copies are plain single-port RAMs. The command copy never reads and
writes in one cycle. The lookup copy takes a write only in a cycle without
a lookup, and the pipeline makes one by skipping a single header grant when
a VLAN write command starts. The write is then done within three cycles,
and the header intake loses one slot per VLAN write.

Synthesis of the changed units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both units were run with ``make synth-unit UNIT=<module> NUM_CORES=1``, one
at a time on a loaded machine, full size and slow corner. The VLAN table is
``bj_fwd_index_table`` with ``VERILOG_TOP_PARAMS="DEPTH 4096 WIDTH 30"`` in
the environment, because its defaults give the multicast table. The first
row is the FDB with the register-file tiles, for comparison.

.. list-table::
   :header-rows: 1

   * - Unit
     - Macros
     - Cells (buffered)
     - WNS netlist
     - WNS buffered
     - TNS buffered
     - Hold WNS
   * - ``bj_fwd_fdb``, 240 tiles
     - 240 ``fakeregfile_128x64``
     - 44,020
     - -5,479
     - 1,012
     - 0
     - 199
   * - ``bj_fwd_fdb``, live-value tables
     - 48 ``fakeram7_2048x39``
     - 52,335
     - 1,257
     - 1,179
     - 0
     - 98
   * - ``bj_fwd_index_table``, VLAN size
     - 4 ``fakeram7_2048x39``
     - 442
     - 1,298
     - 1,423
     - 0
     - 124

With the tiles, the netlist failed on the shared write address (an
``init_i`` mux driving the 240 write address pins), and buffering hid that
only because there are no wires yet. With the live-value tables the worst
buffered paths run from the lookup keys (``fid_i``) through the way compare
to the hit and destination outputs, 12 to 13 cells. The worst path into a
macro starts at ``engine_set_i`` and goes through the live-value table mux
to the chip enable of copy C (26 cells, slack 1,579 behind the 781 ps input
delay). In the VLAN table every path has more than 1,400 ps of slack. The
whole forwarding pipeline was not synthesized.

Counters
~~~~~~~~

The counter RAMs keep their register-file tiles. One counter operation
updates every field of a row in one cycle, so the column count (22, 14 and
24) follows from the row width and can't be cut by folding rows, and these
nets stay under the few dozen pins we aim for. Only 9 of the 128 words of
each tile are used.
