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

Every port has an input or output delay of 25 % of the period (781 ps)
for setup and 5 % (156 ps) for hold, because each port faces a register of a
neighbouring unit through a little logic. Inputs are driven by ``BUFx2`` and
outputs carry 4 fF. There is no clock uncertainty, and the clock is ideal
until clock tree synthesis.

``rst_ni`` gets the same delays as the data inputs. It asserts
asynchronously, but it is released by the reset synchronizer in front of the
core, so its release is a timed path from that flop through the reset tree
to every asynchronous clear pin. The timer checks it as recovery (maximum
delay, like setup) and removal (minimum delay, like hold).

Before placement the reset net has a sink at every flop and no buffers, so
recovery and removal would only show the missing buffers. ``syn/timing.sh``
switches those checks off for its synthesis figures, and ``syn/preplace.tcl``
does the same in the floorplan step of the layout flow, whose timing repair
would otherwise work on the unbuffered net. Both set the timer variable
``sta_recovery_removal_checks_enabled`` instead of adding an exception to the
SDC, so the SDC that floorplan writes for the later steps has none.
Placement, clock tree, routing and the sign-off report all time the reset.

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
   * - ``bj_queue_manager`` (``make synth-unit``, commit 06dc5b5)
     - 100,070
     - 13 min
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
     - 475,241
     - 46 min (second run)
   * - ``bj_time_gate``
     - not finished
     - more than 94 min (second run)
   * - ``bj_tx_port``, port 8
     - 143,037
     - 12 min
   * - ``bj_rx_adapter``, port 0
     - 91,401
     - 2 min (second run)
   * - ``bj_rx_adapter``, port 8
     - 66,537
     - second run

A second run of ``make synth`` on the same RTL, with two Yosys jobs and the
finished netlists reused, completed ``bj_psfp`` and both receive adapters.
``bj_time_gate`` was still in ABC, mapping its list walkers one by one,
when that run was stopped after 94 minutes, so the link step was again not
reached. The first run's eight finished netlists hold 1.77 million cells. In every finished unit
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
   * - ``bj_queue_manager``, commit 06dc5b5
     - 109,228
     - 796
     - 0
     - 825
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

On commit 7fbd399 the queue manager was 111,529 cells and missed by 712 ps
after buffering (TNS -4,825,092), on the path from the enqueue request
through the threshold compares and the accept set into the adders of every
queue's frame and cell counts. Each queue now takes an accepted copy into its
counts one cycle later and adds it back at its count outputs, so the accept
set only loads flops, and the cell threshold is checked with one carry chain
after a carry-save step. The counts at the ports are unchanged. Before
buffering, the worst path starts at ``added_cells_q``, which drives 360 pins
unbuffered.

The forwarding pipeline fails on the netlist only because ``init_done_o``
drives the write address of all three FDB copies (``u_fdb/u_copy_a`` to
``u_copy_c``) before any buffer is inserted (3 cells, -4,828). After
buffering that net no longer shows. The worst path between registers runs
from ``u_engine/u_learn_fifo`` to ``u_age_hits``. It misses by 38 ps on the
netlist, where nothing is buffered, and passes with 1,697 after buffering.
The unit timing of ``bj_buffer_manager`` and of the transmit port was not
reached.

Ports after the cut-through rework
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cut-through ring moved into a RAM in each express receive context, and
each reader got a window RAM of its own. ``make synth-unit`` was run once on
each port unit, on one core of a loaded machine: ``bj_tx_port`` on the RTL of
commit 7ebc6db and ``bj_rx_adapter`` on commit 30eeb69, both before the
buffer manager and PSFP changes of the same round were merged, so the
transmit reader in those netlists has neither the urgent-read changes nor
the yellow descriptor bit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Budget
     - WNS netlist
     - WNS buffered
     - Hold WNS
     - Largest submodules (cells)
   * - ``bj_tx_port``, port 0
     - 169,145
     - 100,000
     - 743
     - 706
     - 52
     - side 0 reader cell FIFO 22,332, side 1 reader cell FIFO 22,317,
       staging 14,078. The cut-through reader is 23,900 (budget 20,000),
       down from 155,283
   * - ``bj_rx_adapter``, port 0
     - 48,979
     - 60,000
     - 906
     - 991
     - 70
     - express context 18,014, preemptable context 18,107, header FIFO
       5,413. The ring and replay are 2,027 plus one macro

The transmit port is still over its budget. Beyond the cut-through reader,
the cells sit in the two side readers' four-row cell FIFOs in flops, the
staging, the shaper (13,000) and length-aware gating (12,000).

Transmit port, cell rows in RAM
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-unit UNIT=bj_tx_port`` was run again on port 0 on the RTL of
commit 3f0db11, in one slot of a loaded machine. That RTL has the urgent
reads and eight-row cell FIFOs in flops in both side readers. The figures
below are the Yosys netlist, and the buffered column is after
``repair_design``.

.. list-table::
   :header-rows: 1

   * - Commit
     - Cells
     - Cells buffered
     - WNS netlist
     - WNS buffered
     - Hold WNS
   * - 3f0db11
     - 170,410
     - 185,404
     - 719
     - 618
     - 52

By submodule the netlist of 3f0db11 holds these cells:

.. list-table::
   :header-rows: 1

   * - Submodule
     - Cells
   * - Side 0 reader cell FIFO (``bj_fifo``, 8 rows in flops)
     - 22,332
   * - Side 1 reader cell FIFO
     - 22,317
   * - Staging (``bj_tx_stage``, with its two write FIFOs of 6,314)
     - 14,337
   * - Shaper (``bj_tx_cbs``)
     - 13,076
   * - Cut-through reader (``bj_tx_ct_reader``, with its four-row FIFO of
       10,972)
     - 13,013 + 10,972
   * - Length-aware gating (``bj_tx_lag``)
     - 12,171
   * - Editors, one per side
     - 10,694 each
   * - Fetchers, one per side
     - 8,100 and 8,103
   * - Adapter's own logic
     - 6,932

The three largest are the two reader cell FIFOs and the cut-through reader.
The worst path on both netlists starts at ``cfg_i`` (the port's speed) and
ends in the preemptable editor's shaping register.

Each side reader's cell FIFO and the cut-through reader's row FIFO now keep
their rows in a ``bj_ram_tp`` RAM behind one output register
(``bj_tx_row_fifo``). ``make synth-unit UNIT=bj_tx_port`` on port 0 on the
RTL of commit aa88264 gives:

.. list-table::
   :header-rows: 1

   * - Commit
     - Cells
     - Cells buffered
     - WNS netlist
     - WNS buffered
     - Hold WNS
   * - aa88264
     - 135,775
     - 149,333
     - 579
     - 592
     - 52

Each reader's cell FIFO fell from about 22,300 cells to 3,622 plus a
register-file macro, and the cut-through reader with its row FIFO is 16,618
(budget 20,000). The port is still 35,775 cells over its budget of 100,000
after the two reworks (cut-through window, rows in RAM), and we list it as a
miss. The largest parts are now the staging (14,090), the shaper (13,076),
the cut-through reader (12,956 and its row FIFO of 3,645), length-aware
gating (12,171) and the two editors (10,694 each). The worst path still
starts at ``cfg_i`` (the port's speed) and ends in the preemptable side's
read urgency flag.

Transmit port with burst reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-unit UNIT=bj_tx_port`` was run on port 0 on the RTL of commit
994e03d, which reads cells in bursts on the bank wheel, stages up to five
cells per head and keeps six rows per side reader.

.. list-table::
   :header-rows: 1

   * - Commit
     - Cells
     - Cells buffered
     - WNS netlist
     - WNS buffered
     - Hold WNS
   * - 994e03d
     - 172,878
     - 187,079
     - 163
     - 140
     - 52

The three largest submodules of that netlist are:

.. list-table::
   :header-rows: 1

   * - Submodule
     - Cells
   * - Side 0 reader cell FIFO RAM (``bj_ram_tp``, 6 rows)
     - 22,482
   * - Side 1 reader cell FIFO RAM
     - 22,482
   * - Shaper (``bj_tx_cbs``)
     - 13,076

The two reader RAMs are in flops, because there is no macro of 6 rows. The
staging RAM copies (128 rows each) and the cut-through RAMs map to macros.
The next commit rounds the reader's RAM up to 8 rows so it maps to a macro
as the 8-row FIFO did before (3,622 cells beside the macro at aa88264), which
would bring the port to about 128,000 cells. That netlist has not been
synthesized, and the port stays over its budget of 100,000. The worst path
starts at ``cfg_i`` (the port's speed) and ends in the preemptable side's
fetcher or editor.

Gate engine after the restructuring
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-unit UNIT=bj_time_gate`` finished for the first time on the
restructured engine (commit 429bf68, one core at low priority beside a CI
run). Yosys took 40 minutes of wall time (2,391 s by its own count, against a
target of 30 minutes), and the netlist is far over its budget.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Budget
     - WNS netlist
     - TNS netlist
     - Hold WNS
   * - ``bj_time_gate``
     - 1,524,508
     - 150,000
     - -2,230
     - -55,786,011
     - 72

About 151,000 of the cells are flops. By module the cells go to the 72 list
units (``bj_gate_list``, about 480,000 with their registers), the 80 walkers
(``bj_gate_walker``, about 455,000), the 8 time-to-close units
(``bj_gate_ttc``, about 144,000) and the register windows (``bj_gate_regs``,
about 115,000). The worst netlist path runs from the time counter
(``u_counter/time_o``) through 78 cells to the time to close of port list 1
(``g_list[1].u_list/g_port.u_ttc/ttc_o``). The per-list parameter registers
(pending, operational and bank copies of the list parameters) and the walker
slots with their 64-bit comparators are what the next rework must take into
shared RAM and shared logic.

Gate engine with shared parameter RAMs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The next rework moved the admin, pending and operational parameters of all
72 lists, their change times and the staged step results into the four RAMs
of ``bj_gate_params``, behind one list controller. ``make synth-unit
UNIT=bj_time_gate`` was started on this version (commit 5dd681d) after half
an hour in the queue for a slot. After 35 minutes it was still in Yosys, in
ABC at the 105th of its modules, and it was stopped to free the slot, so it
has no figure yet. The
figures below are therefore Yosys's own gate counts, not ASAP7 cells. Each module was read on its own
with ``BJ_MACROS`` set, run through ``synth -run :fine``, ``techmap`` and
``abc``, and counted with ``stat``. They compare the two versions but do not
predict the flow's figure, which before the rework was about twice the sum
of these counts.

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Gates each, before
     - Gates each, after
     - Flops each, before
     - Flops each, after
   * - ``bj_gate_list``, stream gate (with walker and register window)
     - 64
     - 5,948
     - 3,661
     - 1,724
     - 875
   * - ``bj_gate_list``, port (with time to close, passes, both walkers)
     - 8
     - 32,916
     - 30,196
     - 4,652
     - 3,864
   * - ``bj_gate_calc``
     - 5
     - 11,610
     - 9,905
     - 1,124
     - 1,124
   * - ``bj_gate_params``
     - 1
     - none
     - 7,130
     - none
     - 712
   * - ``bj_gate_step``
     - 1
     - not finished
     - 10,012
     - not finished
     - 1,495

Summed over the instances, the lists and calculators drop from about 702,000
to about 525,000 Yosys gates, and their flops from about 153,000 to about
93,000. Before the rework, ABC did not finish ``bj_gate_step`` on its own in
20 minutes, because the step scan read every list's schedule through a
72-way multiplexer. In a port list the largest parts are still the time to
close (11,300 gates) and the close offset passes (6,500), and in a stream
gate list the walker (2,900 of its 3,661). The target of 150,000 cells is
still far away. What is left is per list by design: two 64-bit slot times
with their comparators, the running cycle end and the next entry in every
walker, and eight 35-bit countdowns with their minimum and saturation in
every time to close.

``make synth-unit UNIT=bj_time_gate`` then finished on this version (commit
caccf37), at low priority on a machine with a load average near 30. Yosys
took 2 hours 18 minutes of wall time and 2,721 s of processor time, so on a
core of its own it would still miss the 30-minute target. The netlist has
1,075,112 cells, 29 % fewer than before the parameter RAMs and still seven
times the budget of 150,000:

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Cells
   * - ``bj_gate_walker``
     - 80
     - 432,917
   * - ``bj_gate_list``
     - 72
     - 218,251
   * - ``bj_gate_ttc``
     - 8
     - 143,992
   * - ``bj_gate_offsets``
     - 8
     - 89,896
   * - ``bj_gate_calc``
     - 5
     - 88,290
   * - ``bj_gate_store``
     - 8
     - 26,429
   * - RAM macros and the rest
     - 
     - 75,337

Its timing on the netlist is -2,539 ps WNS, and after buffering -80 ps WNS
with -85,525 ps TNS (1,159,227 cells) and 70 ps of hold slack. The worst
path still runs from the time counter (``u_counter/time_o``) through 99
cells into the time to close of port list 0. After the two reworks we list
the gate engine's area and Yosys time as misses. The walkers are the largest part, about 5,400 cells each, and hold
the per-list slot times and comparators that the plan keeps in flops.

Gate engine with narrow lists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The next rework keeps the close offsets in the list RAM and takes them into
the time-to-close unit with the next entry, so the main walker holds 42-bit
entries instead of 306-bit rows and the advance walker 34-bit rows. Walker
and calculator times are 35 bits wide instead of 64 (``doc/time_gate.rst``).
``make synth-unit UNIT=bj_time_gate`` on this version (commit f88e706, one
core, beside one testbench build) took 45 minutes of wall time, against the target of
30 minutes.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Budget
     - WNS netlist
     - Cells buffered
     - WNS buffered
     - Hold WNS
   * - ``bj_time_gate``
     - 959,131
     - 150,000
     - -2,920
     - 1,030,850
     - +141
     - +70

The buffered netlist meets 320 MHz at the slow corner, so the miss is in area
and Yosys time only. Its worst path runs from the time counter
(``u_counter/time_o``) through 96 cells into the time to close of port list 3
(``g_list[3].u_list/g_port.u_ttc/ttc_o``).

The next table gives Yosys's own gate counts for the modules that changed, each
read on its own with ``BJ_MACROS`` set, run through ``synth -flatten -run
:fine``, ``techmap``, ``abc`` and ``opt_clean`` and counted with ``stat``, close
to the method of the table of the previous rework. They compare the two versions and do not
predict the flow's figure.

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Gates each, before
     - Gates each, after
   * - ``bj_gate_walker``, port main walker (256 entries)
     - 8
     - 4,249
     - 1,916
   * - ``bj_gate_walker``, stream gate (32 entries, 37-bit rows)
     - 64
     - 2,880
     - 1,878
   * - ``bj_gate_calc`` (16 clients)
     - 5
     - 9,849
     - 6,727

The time-to-close units (about 144,000 cells in the last figure) and the
close offset passes (about 90,000) are unchanged by this step, and they and
the 72 list units hold most of what is left over the budget. The plan's next
steps are the next-close times in place of the eight countdowns per port, and
four calculators instead of five.

Gate engine with next-close times
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The next rework keeps each class's time to close as the schedule time of its
next close instead of a countdown, so a class has one adder, one compare and
one subtract where it had six, and the 64-bit subtract against the change
time is gone from every time-to-close unit. Every list now keeps the change
time as 35 bits and a 30-bit lap count with a self-arming wake-up, in place
of the 64-bit change time, its staged copy and a 64-bit subtract
(``doc/time_gate.rst``). The calculators stay at five, because four of 20
walkers failed ``tb_gate_dense``.

``make synth-unit UNIT=bj_time_gate`` was started on this version (commit
3fba402) and had not finished when these notes were written, so this version
has no cell count yet and the last figure above (959,131 cells) stands as
the engine's miss against 150,000.

Filtering, forwarding and management after the area rework
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The budgets are 300,000 cells for ``bj_psfp`` and 200,000 each for
``bj_fwd_pipeline`` and ``bj_mgmt``. Three structures held most of the cells
of these units: the stream identification table's read mux and per-entry
mode muxes (``u_sid``), the 32,768 aging hit bits in flops
(``u_age_hits``), and the statistics event logic, which picked the counter
of a frame's cast and class with a mux over the whole increment row. Each
was reworked as the unit notes describe. ``make synth-unit`` was run once
per unit on the commit named in the table, one Yosys job on a machine with
a load average near 20, so the times are wall times under that load.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Budget
     - Yosys time
     - WNS netlist
     - WNS buffered
     - Hold WNS
     - Largest submodules (cells)
   * - ``bj_fwd_pipeline``
     - e3c38ea
     - 71,715
     - 200,000
     - 6 min
     - -1,312
     - 1,353
     - 67
     - ``u_fdb`` 46,608 (the live-value tables of the three copies),
       ``u_engine`` 13,536, ``u_age_hits`` 1,317 plus four tiles
   * - ``bj_mgmt``
     - 94a6298
     - 262,234
     - 200,000
     - 14 min
     - 933
     - 1,000
     - 67
     - ``u_stats`` 194,214, ``u_regs`` 28,123, ``u_ts`` 28,030
   * - ``bj_psfp``
     - 4975fbd
     - 400,596
     - 300,000
     - 83 min
     - 1,267
     - 1,277
     - 67 (59 on the netlist)
     - ``u_sid`` 332,035, ``u_gate`` 29,031, ``u_meter`` 23,620

The forwarding pipeline was 292,426 cells before. Its netlist WNS comes from
``init_done_o`` driving the write data of the four hit-bit tiles before any
buffer is inserted (4 cells), as the FDB write address did before, and it
is gone after buffering.

The management unit is 262,234 cells, down from 272,408, and still 62,234
over its budget. Three quarters of it is the statistics block. Inside
``u_stats`` the class counter merge (``u_class_merge``) is 40,433 cells,
the class and receive counter RAM wrappers (``u_class_ram`` and
``u_rx_ram``) are 31,377 and 26,850 around their tiles, and the logic of
``bj_mgmt_stats`` outside its submodules is 25,586. The eight FIFOs of
``u_ts`` are about 3,190 cells each. The unit meets timing. Its worst path runs from
``s_axil_awaddr_i`` through the register decode into ``cfg_o`` in
``u_regs`` (46 cells), with 283,635 cells after buffering and a TNS of 0.

``bj_psfp`` is 400,596 cells, down from 475,241, and still 100,596 over its
budget. Its run shared the machine with a CI run, so the Yosys time is a
wall time under a load average between 10 and 15. Stream identification
(``u_sid``) is 332,035 of the cells, and about 67,000 of them are its flops,
which now hold only the 242 bits per entry (valid, key and care bits) that
feed the compare. We have not split the rest of ``u_sid`` further. We
expect the per-entry compare and the write enables of those flops to be
most of it, and the unit to stay over budget until the keys move into RAM
and are compared by fewer engines.
The unit meets timing. Its worst path runs from ``pol_req_i`` to
``pol_hold_o`` (8 cells), an input to output path, with 439,634 cells after
buffering and a TNS of 0.

Buffer manager and commit after the area rework
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures before the rework are those of ``make synth`` on commit 3f0db11,
split by module from the Yosys statistics of the two netlists. That target
times only the linked switch, so it gives no WNS per unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Budget
     - Yosys time
     - Largest submodules (cells)
   * - ``bj_buffer_manager``
     - 3f0db11
     - 443,347
     - 300,000
     - 22 min
     - the eight banks 226,971 (about 28,300 each), the top level 143,021,
       admission 42,415
   * - ``bj_commit``
     - 3f0db11
     - 196,215
     - 100,000
     - 14 min
     - the 18 result FIFOs 114,156, the 18 end-record FIFOs 49,428, the
       cut-through decision ``u_ct`` 13,212

In the buffer manager almost all of a bank's own cells were the select of the
write row, a priority chain of 18 multiplexers on each of the 630 bits of a
row, and the top level was the eight-way select of the response row of each
of the 18 readers. The bank now ORs the 18 rows ANDed with their one-hot
grants, which gives the same row. The read select was tried in the same form
and left as it was, because a Yosys mapping of it alone onto the same cells
came out slightly larger. Admission is mostly its 5,285 reset flops (the
ASAP7 reset flop has only an inverted output, so each costs an inverter as
well) and the adders of its 117 counters.

In commit the result FIFOs held eight results of 177 bits per context in
flops, with an eight-way read select each, although at most one result is
pushed and one taken per cycle. Every result now goes to two two-port RAMs
of 144 slots. One holds the fields that taking and policing need (52 bits),
which each context also keeps for its head in flops, and the other holds the
whole result, which the frame register reads back from the slot. The police
FIFO holds the end record and the slot instead of the whole result. The
end-record FIFOs stay in flops, because several contexts can end frames in
the same cycle.

Neither change moves a cycle of the units' behaviour. ``tb_commit`` makes
the same number of checks as before at seeds 1 to 5 and 7, and the bank's
write row is the same as before whenever its grant is one-hot, which the
bank asserts.

``make synth-unit UNIT=bj_commit`` on commit 7fb2245 (RTL of b057e95, one
core on a loaded machine) gives the reworked commit stage. Its worst path
runs from ``ct_count_i`` through the cut-through decision to ``enq_req_o``,
an input to output path.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Budget
     - Yosys time
     - WNS netlist
     - WNS buffered
     - Hold WNS
     - Largest submodules (cells)
   * - ``bj_commit``
     - 7fb2245
     - 77,595 (83,797 buffered)
     - 100,000
     - 6 min
     - 924
     - 889
     - 55
     - the 18 end-record FIFOs 49,482, ``u_ct`` 13,325, the contexts'
       own logic 6,898. The two result RAMs are 8 register-file tiles

``make synth-unit UNIT=bj_buffer_manager`` on commit 4975fbd (83 minutes of
Yosys wall time on a machine that was also running CI) gives 325,982 cells,
down from 443,347 and 25,982 over the budget. The eight banks are now 13,548
to 13,988 cells each (109,572 in all), admission 42,415, the allocator
10,602 and the discard engine 1,787, and the unit's own top level, which
holds the row select of the 18 readers, 161,606. It meets timing: the
netlist WNS is 5 ps, on a path from a bank's read count row through 28 cells
into its free list, and after buffering (373,794 cells) the WNS is 385 ps,
from ``rd_req_i`` through the arbitration to ``rd_ready_o`` (31 cells), with
a TNS of 0 and 67 ps of hold slack (48 on the netlist). The two crossbars alone (the 18-way write select in each of
the eight banks and the eight-way read select for each of the 18 readers)
have 8 x 18 x 630 = 90,720 crossing points each, which took 1.6 (read) and
2.5 (write) cells per point before the rework and now take at most about 1.8 (read)
and 1.0 (write), so we expect the buffer manager to stay above 300,000
cells until writers or readers share select lanes, for example one write
lane per port for its two receive contexts. That changes the write
arbitration and its wait bound, so it needs its own review and proof.

``make synth-unit UNIT=bj_buffer_manager`` on commit a003497, the first with
the bank wheel in place of the slot arbiters (Yosys about 8 minutes, two
cores, on a loaded machine), gives the figures below. The later commits of
the wheel only add a release input of 18 bits to admission.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Budget
     - WNS netlist
     - WNS buffered
     - Hold WNS
     - Largest submodules (cells, own logic)
   * - ``bj_buffer_manager``
     - a003497
     - 349,965 (398,580 buffered)
     - 300,000
     - -54
     - 339
     - 67
     - the unit's top level 147,445, the eight banks 129,781 (15,170 to
       17,280 each, plus 690 for each spare round-robin), admission 42,415

The unit is 23,983 cells larger than with the slot arbiters and 49,965 over
the budget. The netlist's worst path is the same as before, from a bank's read
count row through the fanout compare and the free push into its free list
(30 cells), and it comes out at -54 ps before buffering, where the 35-way
fanout of the row flop is not yet buffered. After ``repair_design`` the WNS is
339 ps with a TNS of 0, on ``wr_req_i`` through the wheel grant to
``rd_ready_o`` (36 cells). The wheel grant itself is a 40-way round-robin and
an owner decode per bank, but every bank still selects its write row from
all 18 writers, because a spare visit may go to any of them, and that select
and the read row select keep the unit above the budget.

Whole switch
~~~~~~~~~~~~

``make synth`` (three Yosys jobs) was run once more on commit 3f0db11, in the
background of a machine whose load average stood near 20. Every unit
finished this time, and the switch was linked for the first time. The unit
netlists are those of the unit table above, with ``bj_time_gate`` at
1,524,508 cells after 110 minutes of Yosys and ``bj_psfp`` at 482,660 after
97. OpenROAD linked the 5,310,233 cells of the whole switch (the nine ports
counted one by one) in 236 seconds with a peak of 13.4 GB, and wrote
``1_synth.odb``.

The timing of the linked switch was not reached. Its first report had
counted the cells and was still computing the worst slack after ten minutes,
at 15.4 GB, when it was stopped so that the test builds beside it would not
run out of memory. The switch therefore has no whole-switch WNS, TNS or
hold figure. The per-unit figures above are the timing we have, and the
units that lie far over their budgets (the gate engine, stream filtering,
the buffer manager and management) are also the ones whose netlists have no
timing after their rework. A link of 5.3 million cells would in any case
need most of the machine's 24 GB for the buffered report, so the next run
should come after the area work has brought the switch near its budget.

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
     - 825
     - 47
     - ``enq_req_i`` (bit 0 of the descriptor's class) through the threshold
       compares, the pool check and the accept set into the head cache of
       queue (6, 2), a cut-through copy loading ``cache_desc_q``. The same
       path into ``cache_valid_q`` of queue (6, 3) has 838. The script's
       list holds only these two pairs, because it drops the queue indices
       with the bit indices.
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

Stream filtering and management, second area rework
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the first rework ``bj_psfp`` was 400,596 cells against 300,000, with
332,035 in stream identification (``u_sid``), and ``bj_mgmt`` was 262,234
against 200,000, with 194,214 in the statistics block (``u_stats``).

In ``u_sid`` the compare was the smaller part. Every one of the 61,952 key
and care flops was loaded through a mux built from two cells, because ASAP7
has no flop with an enable, and the compare took about two cells per bit
(XOR with the key, AND with the care bit) plus the reduction. Each entry
now holds its compared form (``doc/psfp.rst``): a set of four matching
values for each of 56 pairs of tuple bits, and the EtherType's key and care
bit, 241 bits as before. A write registers the built entry and a one-hot
load word with its inverse, so each entry bit loads through one ``AO22``
cell, and a pair compares through one AND-OR of four bits against the
decoded lookup pair. The priority encoder and the handles were left as they
were. ``make synth-unit UNIT=bj_psfp`` on commit 6e57e61 (one core on a
machine with a load average near 40, 69 minutes of Yosys wall time and 8
minutes of processor time) gives:

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Budget
     - WNS netlist
     - WNS buffered
     - TNS buffered
     - Hold WNS
     - Largest submodules (cells)
   * - ``bj_psfp``
     - 4975fbd
     - 400,596
     - 300,000
     - 1,267
     - 1,277
     - 0
     - 67
     - ``u_sid`` 332,035, ``u_gate`` 29,031, ``u_meter`` 23,620
   * - ``bj_psfp``
     - 6e57e61
     - 282,351
     - 300,000
     - 1,297
     - 1,296
     - 0
     - 67 (58 on the netlist)
     - ``u_sid`` 211,533, ``u_gate`` 29,294, ``u_meter`` 25,635

The unit meets timing, with 294,196 cells after buffering. On the netlist
its worst path is still ``pol_req_i`` to ``pol_hold_o`` (7 cells), an input
to output path, and the worst path into a flop runs from ``reg_req_i`` into
the octet limits of ``u_gate`` (1,662, 14 cells).

In the new ``u_sid`` 64,651 cells are flops, 83,853 are ``AO22x1`` (the
entry loads and part of the compare) and 27,260 are buffers that ABC puts on
the nets that reach all 256 entries (the lookup pairs, the loaded entry and
each entry's load enables). The wildcard match is 6,521 and the unit's own
logic 8,333.

The three largest parts of ``u_stats`` in the netlist of 94a6298 are the
class counter merge (``u_class_merge``, 40,433), and the class and receive
counter RAM wrappers (``u_class_ram`` 31,377 and ``u_rx_ram`` 26,850). The
merge keeps an accumulator of 24 fields for each of the 9 ports in reset
flops, each with its own adder (72 of them 21 bits wide for the octet
fields) and a 9-way select of the granted row. Each RAM wrapper adds the
increments to a whole row of 64-bit counters (24 and 22 fields) with one
Kogge-Stone adder per field, and keeps four row-wide registers (RAM data,
sum and the two rows written last) with a five-way select in front of the
adders for the forwarding. So most of these cells are adders over 64 bits
whose increments are at most 20 bits wide, and the forwarding registers.

Each RAM wrapper now adds an increment to its counter with a ripple-carry
adder over the 20 increment bits and an incrementer in four blocks of 11
bits above them, and the octet sums of the two sides of each port in
``bj_mgmt_stats`` use ripple-carry adders as well. The merge's accumulator
adders were left as they were. ``tb_mgmt`` passes at seed 1 on this RTL
(commit 2220329). Management was not synthesized again after that change,
so it has no new figure and stays listed at
262,234 cells, 62,234 over its budget.


Hierarchical timing
-------------------

A linked netlist of the whole switch does not fit this machine (see "Whole
switch" above), so we close timing unit by unit. Every unit is synthesized
and timed alone by ``make synth-unit`` at 320 MHz and the slow corner, as a
netlist and buffered. Each data port has an input or output delay of a
quarter of the period (``io_max_fraction`` in ``syn/constraint.sdc``), so a
unit may spend three quarters of a cycle between a port and its own flops.
If a signal between two units neither leaves a flop in its sender nor enters
one in its receiver, the two units together may spend one and a half cycles
on it. The unit figures then hold for the switch only if every such signal
is registered on one side, or if the two budgets add up to at most one
cycle. The top level must hold only wiring, because no unit run times its
logic.

``make boundary`` checks both rules. ``syn/boundary.py`` has Yosys elaborate
the switch, keeps each unit of ``BJ_UNITS`` (``syn/config.mk``) as a module
and flattens everything below it and in the top. An output port is
registered when every bit comes straight from a flop or from a RAM with a
clocked read, and an input port when every bit goes only to flop or RAM
write pins (data, enable or reset). Clock and reset are left out. The script
follows each unit output through the top, gates included, to the unit inputs
it reaches, and lists every pair of ports that are both unregistered,
grouped by sending and receiving unit, and every cell of the top besides the
unit instances. A finding fails the target, and so does a file, budget line,
unit or driver the script can't find. It elaborates and flattens the whole
switch, which takes longer than two minutes (``make elab`` alone took six
minutes of wall time on a loaded machine), so it is a make target and not a
step of CI.

The first run of ``make boundary`` (commit 06231a5) took 55 minutes of wall
time on a machine with a load average near 40 and failed with "units not
instantiated in the top", because ``read_slang`` flattens the design unless
it is given ``--keep-hierarchy``. The script now passes that option, but
no second run has been made since, so there are no findings from
the check yet. What the
unit reports already show is that the rule does not hold today. ``bj_commit``
(``ct_idle_i`` to ``enq_req_o``), ``bj_fwd_pipeline`` (``tbl_req_i`` to
``tbl_ready_o``) and ``bj_psfp`` (``pol_req_i`` to ``pol_hold_o``) have
paths straight from an input to an output port, and the top holds the two
management gearboxes and the OR of the three table responses (2,194 cells in
``make synth``).

The newest ``make synth-unit`` figures of each unit are these. Cells are
those of the Yosys netlist, WNS, TNS and hold are after buffering (the
netlist WNS where no buffered figure was taken), and the commit is the RTL
that was synthesized. A positive WNS means a TNS of 0.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - WNS
     - TNS
     - Hold WNS
   * - ``bj_queue_manager``
     - 06dc5b5
     - 100,070
     - 825
     - 0
     - 67
   * - ``bj_commit``
     - b057e95
     - 77,595
     - 889
     - 0
     - 55
   * - ``bj_fwd_pipeline``
     - e3c38ea
     - 71,715
     - 1,353
     - 0
     - 67
   * - ``bj_buffer_manager``
     - 4975fbd
     - 325,982
     - 385
     - 0
     - 67
   * - ``bj_psfp``
     - 6e57e61
     - 282,351
     - 1,296
     - 0
     - 67
   * - ``bj_mgmt``
     - 94a6298
     - 262,234
     - 1,000
     - 0
     - 67
   * - ``bj_time_gate``
     - caccf37
     - 1,075,112
     - -80
     - -85,525
     - 70
   * - ``bj_tx_port``, port 0
     - aa88264
     - 135,775
     - 592
     - 0
     - 52
   * - ``bj_rx_adapter``, port 0
     - 30eeb69
     - 48,979
     - 991
     - 0
     - 70

The management port's copies of the transmit port and receive adapter
(143,037 and 66,537 cells in ``make synth``) have not been timed alone.

Placement trial
---------------

We placed two units with ``STAGE=place`` (floorplan at 40 % utilization,
global placement, ``repair_design`` and detailed placement) and timed them
with wire parasitics estimated from the placed pins. ``STAGE=place`` times
recovery and removal, but this trial was run while ``rst_ni`` was still a
false path, so its figures hold no reset path. It was run on the RTL before
the gate engine and stream filtering were added and has not been repeated
since, so it shows what wires cost rather than where the units stand now.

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

The synthesis and placement figures above use an ideal clock, so their hold
figures mean little, and only the slow corner (WC) is timed. The layout
figures below have a clock tree and both corners. All figures belong to the
RTL as it stood when they were measured and will move as the units change.
The reduced builds were used only for the placement trial.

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
   * - Stream identification read copy (``bj_psfp_sid``)
     - 256 x 256
     - 1RW
     - 1 ``fakeram7_256x256``
     - 1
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
   * - Aging hit bits (``bj_fwd_age_hits``), 4 banks
     - 128 x 64 each, with a write mask
     - 1R1W
     - 1 tile each
     - 4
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
   * - Gate list parameters (``bj_gate_params``), 4 RAMs
     - 72 x 175, 144 x 175, 144 x 64 and 144 x 80
     - 1R1W
     - 3, 6, 2 and 4 tiles
     - 6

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

Layout
------

``make pnr`` lays out the switch unit by unit. Each unit of the switch top is
taken on its own, at full size, through the stock OpenROAD flow on ASAP7
with ``syn/config.mk`` and ``syn/constraint.sdc`` (the same clock and port
delays as ``make synth``, with separate minimum and maximum delays on every
port, ``rst_ni`` included), both corners (``CORNERS = WC BC``), the fakeram
macros, floorplan, placement, clock tree and routing. The receive adapter and
the transmit port are laid out twice, for network port 0 and for the
management port 8, because ports 1 to 7 differ from port 0 only in a
constant. The top's own logic outside the units (the two gearboxes, which
are laid out as units, the AND of the units' init flags and the OR of the
table responses) has no layout of its own.

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make pnr``
     - Every unit of ``PNR_BLOCKS`` in ``syn/synth.mk``, ``PNR_JOBS`` at a
       time (default 1), each with the netlist test; a log per unit in
       ``build/pnr/logs`` and a table of pass or ``FAIL`` at the end
   * - ``make pnr UNIT=<module> [PORT=<n>] [REDUCED=1]``
     - One unit (or any module of the design), with its netlist test
   * - ``make netlist-test UNIT=<module> [PORT=<n>]``
     - The netlist test alone, on the netlist of an earlier layout

The flow writes into ``build/pnr``. Then ``syn/pnr_report.tcl`` reads the
final database, its SDC and the extracted parasitics in OpenROAD and prints
one line per corner with these columns:

.. list-table::
   :header-rows: 1

   * - Column
     - Meaning
   * - ``cells``, ``area_um2``, ``util``
     - Cells (fill cells left out), their area and the share of the core
   * - ``setup_wns``, ``setup_tns``
     - Worst and total negative slack of every maximum-delay check
   * - ``hold_wns``, ``hold_tns``
     - The same for every minimum-delay check
   * - ``recovery_wns``
     - Worst recovery slack at an asynchronous clear pin
   * - ``removal_wns``
     - Worst removal slack at an asynchronous clear pin
   * - ``drc``
     - Violations left by the detailed router
   * - ``unrouted``
     - Signal nets with two or more pins and no routed wire
   * - ``skew``
     - Worst setup clock skew

The setup and hold columns cover every check, so they include recovery and
removal. A unit fails on a missing file, a line that does not parse, a
column that is not a number (a unit without any recovery check prints
``none``), any negative slack, a DRC error or an unrouted net. It also fails
when the final SDC has an exception on ``rst_ni`` or lacks one of its two
input delays. On the shaper's global-route database, which has no wires
yet, the unrouted count is 15,689 of 15,689 nets, and on its routed database
it is 0. With ``PNR_STAGE=place`` or ``PNR_STAGE=cts``, ``syn/pnr.sh`` stops
the flow after that step and reports it with wires estimated from the
placement. Such a run prints the table and then fails, because it has no
routed wires and no DRC count.

After the layout, ``make pnr`` runs the netlist test on the same run's
synthesized netlist (below). Either part failing fails the unit.

Detailed routing sets the size of a unit this machine can lay out. Its
memory grows through the first routing pass with the unit's cells: 3.8 GB
for the shaper (15,841 cells), and peaks of 17.4 GB on four threads and
19.1 GB on eight for the receive adapter (57,507 and 60,050 cells). Of the
units in the list, only the gearboxes and the two receive adapters are
under 60,000 cells in synthesis. The others range from about 72,000
(forwarding) to about 960,000 cells (the gate engine), so on a machine of
24 GB their detailed routing is expected to run out of memory, and none of
them has been laid out. The known issues in the README list the results.

Results
~~~~~~~

The table gives the slow corner (WC) of each unit that has been laid out,
with TNS 0 at both corners wherever all slacks are positive. Every figure
is from the current RTL and scripts unless the notes below say otherwise.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Setup WNS
     - Hold WNS
     - Recovery WNS
     - Removal WNS
     - DRC
     - Unrouted
     - Netlist test
     - Result
   * - ``bj_rx_gearbox``
     - 3,439
     - 1,282.2
     - 56.6
     - 2,122.2
     - 58.7
     - 0
     - 0
     - pass
     - pass
   * - ``bj_tx_gearbox``
     - 1,360
     - 1,030.8
     - 94.0
     - 2,392.3
     - 94.0
     - 0
     - 0
     - pass
     - pass
   * - ``bj_rx_adapter``, port 0
     - 60,050
     - -89.5
     - 95.1
     - 1,895.7
     - 223.1
     - 0
     - 0
     - pass
     - FAIL (setup)
   * - ``bj_rx_adapter``, port 8
     - 47,150 in synthesis
     - 
     - 
     - 
     - 
     - 
     - 
     - 
     - not run
   * - ``bj_tx_cbs`` (part of ``bj_tx_port``, not in the list), laid out
       before ``HOLD_SLACK_MARGIN`` was set
     - 15,841
     - 1,446.2
     - 26.9
     - 2,016.3
     - 48.8
     - 0
     - 0
     - pass
     - pass

The other units of ``make pnr`` (``bj_fwd_pipeline``, ``bj_commit``,
``bj_queue_manager``, ``bj_tx_port`` for ports 0 and 8, ``bj_mgmt``,
``bj_psfp``, ``bj_buffer_manager`` and ``bj_time_gate``) have not been laid
out. At the fast corner (BC) hold is 44.8 ps on the receive gearbox,
57.4 ps on the transmit gearbox, 58.6 ps on the shaper and 38.9 ps on the
receive adapter, the receive adapter's removal is 154.8 ps, and every other
slack is larger than at the slow corner.

The two gearboxes were first laid out by ``make pnr
PNR_BLOCKS="bj_rx_gearbox bj_tx_gearbox"`` on one core each, in 4 and
3 minutes for the flow, and that run printed both as passing, layout and
netlist test. After ``HOLD_SLACK_MARGIN`` was set (see the receive adapter
below) both were laid out again from the clock tree on (``syn/pnr.sh``),
which gives the figures above. Their synthesized netlists did not change,
so the netlist tests were not run again. The receive gearbox's netlist test
ran on the script before the written harness and the memory models were
added, and it has its own harness, so its checks are the same. The
transmit gearbox has only three flops, all cleared by reset, but 642 pins
on 659 cells. At 40 % utilization its die had too little edge for the pins
(``PPL-0024``), so ``syn/config.mk`` gives it 25 %.

Shaper
~~~~~~

The gearboxes' reset nets need at most one buffer, so we also laid out a
block with a real reset tree: the credit-based shaper ``bj_tx_cbs`` (13,291
cells in synthesis, 976 of them flops that clear asynchronously), with
``make pnr UNIT=bj_tx_cbs`` at two cores. The flow took 22 minutes, peaked
at 4.2 GB and routed with no DRC error and no unrouted net. Its netlist test
passes (table below). An earlier run of the same RTL gave the same figures
to the last digit, and the step table comes from that run. Both runs were
before ``HOLD_SLACK_MARGIN`` was set. The run after it was stopped in
detailed routing, because the machine ran short of memory beside the
receive adapter's layout, so the shaper has not been laid out with the
present ``syn/config.mk``.

.. list-table::
   :header-rows: 1

   * - Corner
     - Cells
     - Area (um2)
     - Setup WNS
     - Hold WNS
     - Recovery WNS
     - Removal WNS
     - Skew
   * - WC
     - 15,841
     - 1,673.1
     - 1,446.2
     - 26.9
     - 2,016.3
     - 48.8
     - 18.0
   * - BC
     - 15,841
     - 1,673.1
     - 1,509.6
     - 58.6
     - 2,177.1
     - 91.4
     - 18.0

Placement buffered the reset net into a tree, and its deepest branch passes
the input buffer and three more buffers, so the worst recovery path reaches
its clear pin 1,283 ps after the edge. Hold repair at the clock tree step
treats removal like hold. The two buffers at the head of the reset tree
(``hold2333`` and ``hold2335``) come from it, and the removal figure depends
on them. ``PNR_STAGE=place`` and ``PNR_STAGE=cts`` runs of ``syn/pnr.sh``
gave, before routing:

.. list-table::
   :header-rows: 1

   * - Step
     - Recovery WNS, WC
     - Recovery WNS, BC
     - Removal WNS, WC
     - Removal WNS, BC
   * - Placement (ideal clock)
     - 1,910.4
     - 2,130.5
     - 179.6
     - 162.8
   * - Clock tree
     - 2,049.7
     - 2,222.5
     - 20.4
     - 62.3
   * - Routed (``make pnr``)
     - 2,016.3
     - 2,177.1
     - 48.8
     - 91.4

Netlist test
~~~~~~~~~~~~

``make netlist-test UNIT=<module>``, which ``make pnr`` runs after the
layout, checks the synthesized netlist of the layout run (``1_2_yosys.v``)
in two ways (``dv/netlist/run.sh``). The unit's line in
``dv/netlist/units.txt`` names the top-level test and the control outputs
that must leave reset known. A unit with a ``PORT`` parameter
(``bj_rx_adapter`` and ``bj_tx_port``) is tested at the port given by
``PORT`` in the environment, 0 by default, which also picks the flow's
variant folder.

1. Reset from X. Icarus simulates the netlist alone with the ASAP7 RVT cell
   models and our models of the memory macros, so every flop and macro
   output starts at X. The management gearboxes have harnesses of their own
   (``dv/netlist/tb_net_<unit>.sv``), which also send a frame. For every
   other unit ``run.sh`` writes a harness into the work folder from the
   netlist's port list. It holds every input but ``clk_i`` and ``rst_ni`` at
   0 and ``rst_ni`` at X for two cycles, with the clock stopped, and then
   requires at least one listed output to be X. It asserts ``rst_ni``,
   checks the outputs half a cycle later before any clock edge, starts the
   clock and runs 4 cycles in reset and 64 after the release. Every listed
   output must be 0 or 1 at each of these checks, and the harness prints
   ``PASS reset_<unit>``.
2. One top-level test. Yosys reads the cells' Liberty functions, flattens
   them into the unit across the hierarchy that synthesis kept and writes
   plain Verilog. The macros are read from their Liberty files as black
   boxes and stay as instances, and any other cell left after flattening
   fails the test. The gates take the place of the unit's RTL file in the
   top-level testbench's file list, and ``dv/netlist/bj_net_macros.sv`` is
   added. Verilator builds the testbench with the flags of ``make test``,
   and the unit's test runs at its seed and cycle budget from
   ``dv/tests/tests.txt``. It must print ``PASS``.

The clock is stopped while ``rst_ni`` is X because, with the inputs at 0,
some units load known values into every flop at the first edge. The shaper
clears its credit every cycle while it is disabled, so with a running clock
its outputs are known before reset and the check fails for lack of an X.
For the same reason its outputs are checked right after the reset edge and
not only at the falling clock edges, where a flop that missed the reset has
already been cleared through its data input.

For a unit with ``PORT`` the work folder holds the gates as module
``<unit>_net``, the RTL file with its module renamed ``<unit>_rtl``, and a
wrapper ``<unit>`` with the RTL's parameter and port header. The wrapper
instantiates the gates where ``PORT`` equals the laid-out port and the RTL
everywhere else, and it stops the simulation at time 0 when a port's width
differs from the netlist's. Files that bind an assertion module into the
unit (``bj_tx_assert_lag.sv`` and ``bj_tx_assert_express.sv`` for
``bj_tx_port``) are copied and bound to ``<unit>_rtl``. For any other unit
the gates serve every instance, so the shaper's gates run in all nine
transmit ports. A file that binds into such a unit cannot reach the gates'
internals, and it is left out of the build with a message that names it.

The memory models behave as the flop versions in ``bj_ram_sp.sv`` and
``bj_ram_tp.sv``. The single-port macros (``fakeram7_2048x39``,
``fakeram7_256x256``, ``fakeram7_64x256``) write when ``ce_in`` and
``we_in`` are high, read into the output register when ``ce_in`` alone is
high and hold the output otherwise. The register file
(``fakeregfile_128x64``) writes the bits of ``wmask_in`` on ``wen_in`` and
reads into its output register on ``ren_in``, returning the old word when
both hit one address. The pins are those of the macros' Liberty files. The
platform's Verilog models are not used. Its register file model has the
pins of a single-port RAM, and its RAM models OR a write into the stored
word, read on a write and drive X while ``ce_in`` is low.

With ``REDUCED=1`` the testbench is built with ``BJ_REDUCED`` and the test
is taken from ``dv/tests/tests_reduced.txt``. That file lists none of the
tests below, so every reduced netlist test fails today with a message that
names the missing test. The top-level testbench is rebuilt only when the
netlist, a source or the Verilator flags change. A build with a netlist in
it took 23 minutes (``bj_tx_cbs``, two jobs on a loaded machine) and 26 to
47 minutes with one job (the gearboxes and ``bj_rx_adapter``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Control outputs checked from X
     - Top-level test
     - Result
   * - ``bj_rx_gearbox``
     - ``mgmt_tready_o``, ``rx_valid_o`` (both sides)
     - ``unicast_all``
     - Both pass, the top-level test with 127,681 checks
   * - ``bj_tx_gearbox``
     - ``tx_ready_o`` (both sides), ``mgmt_tvalid_o``, ``mgmt_tlast_o``
     - ``unicast_all``
     - Both pass, the top-level test with 127,681 checks
   * - ``bj_tx_cbs``
     - ``credit_ok_o``, ``credit_o``
     - ``cbs``
     - Both pass. ``cbs`` gives 400,088 bits against 400,000 with 827,469
       checks, the same rate as on the RTL
   * - ``bj_rx_adapter``
     - ``rx_ready_o``, ``alloc_ready_o``, ``wr_valid_o``, ``hdr_valid_o``,
       ``end_valid_o``
     - ``ct_order``, with cut-through from port 0 through its ring
     - Both pass at port 0 with the three register file macros of the ring
       in the gates, ``ct_order`` with 195,651 checks (one frame cut
       through, 32 stored)
   * - ``bj_tx_port``
     - ``hold_req_o``, ``pop_o``, ``rd_valid_o``, ``tx_valid_o``,
       ``exp_eligible_o``, ``ct_idle_o``
     - ``unicast_all``
     - Not run
   * - ``bj_buffer_manager``
     - ``init_done_o``, ``alloc_valid_o``, ``alloc_dry_o``, ``adm_ok_o``,
       ``wr_ready_o``, ``rd_ready_o``, ``rd_rsp_valid_o``, ``disc_ready_o``
     - ``adm_thresholds``
     - Not run
   * - ``bj_fwd_pipeline``
     - ``init_done_o``, ``hdr_ready_o``, ``res_valid_o``, ``tbl_ready_o``,
       ``tbl_rsp_valid_o``, ``psfp_look_valid_o``
     - ``learn``
     - Not run
   * - ``bj_psfp``
     - ``init_done_o``, ``pol_hold_o``, ``pol_valid_o``,
       ``ct_filter_hold_o``, ``ct_gate_hold_o``, ``tbl_ready_o``,
       ``tbl_rsp_valid_o``
     - ``psfp_filter``
     - Not run
   * - ``bj_commit``
     - ``retire_o``, ``enq_valid_o``, ``disc_valid_o``, ``pol_valid_o``,
       ``learn_valid_o``, ``ct_late_o``
     - ``ct_order``
     - Not run
   * - ``bj_queue_manager``
     - ``init_done_o``, ``enq_ready_o``, ``enq_rsp_valid_o``,
       ``link_done_o``, ``head_valid_o``
     - ``queue_thresholds``
     - Not run
   * - ``bj_mgmt``
     - ``s_axil_awready_o``, ``s_axil_wready_o``, ``s_axil_bvalid_o``,
       ``s_axil_arready_o``, ``s_axil_rvalid_o``, ``irq_o``,
       ``tbl_valid_o``, ``psfp_gap_o``
     - ``regs``
     - Not run
   * - ``bj_time_gate``
     - ``init_done_o``, ``tbl_ready_o``, ``tbl_rsp_valid_o``,
       ``port_gate_o``, ``sgate_o``, ``evt_o``
     - ``gate_accuracy``
     - Not run

The four passes were run with ``dv/netlist/run.sh`` as it stands. The
gearbox and shaper netlists were synthesized for the test on their own and
are byte for byte those of the layouts above, and the receive adapter's
test read the netlist of its layout run. "Not run" means that the unit's
netlist has not been synthesized for this test yet, so its outputs and test
are chosen but unproven. The shaper's
``credit_ok_o`` is 1 whenever ``enable_i`` is 0, so the credit itself is
listed too. The gate states of ``bj_time_gate`` are checked whole, including
each class's time to close. Data, beat and record outputs are qualified by
their valids and are not checked, and neither are struct outputs with a
valid inside (``ct_claim_o`` of commit, ``look_o`` of stream filtering).

We checked by hand that the parts can fail on faulted copies of netlists.
With the clear pin of the shaper's credit sign flop (``credit_o[39]``)
tied high, the written harness reports ``credit_o`` unknown at the reset
edge, and with that of the receive adapter's ``end_valid_o`` flop tied high
it reports ``end_valid_o`` as ``0x``. In both cases the flop's data input is
0 with the inputs at 0, so the falling-edge checks alone pass and only the
check before the first clock edge fails. With the clear pin of the receive
gearbox's ``out_valid_q`` flop tied high, its own harness reports
``rx_valid_o`` unknown in every reset cycle, and with that of the transmit
gearbox's ``locked_q`` tied high, ``mgmt_tlast_o`` stays unknown and 18
halves leave instead of 2. With bit 5 of the receive gearbox's output beat
register inverted, ``unicast_all`` fails at its final check, with frames
that never left egress 0.

Receive adapter
~~~~~~~~~~~~~~~

``bj_rx_adapter`` (port 0, full size, 49,258 cells in synthesis, three
``fakeregfile_128x64`` tiles for the cut-through ring) is the largest unit
laid out so far. Earlier runs of it stopped in detailed routing: one was
stopped by hand at 10.5 GB, and two were stopped by the kernel for lack of
memory at 15 GB and at 16.4 GB, each while other builds ran beside them.
Detailed routing holds about 1.9 GB before its first pass and grows through
that pass to its peak, so the unit needs the machine nearly to itself.

The first complete run (``make pnr UNIT=bj_rx_adapter``, with detailed
routing resumed on four cores and nothing else large running) took
1 hour 57 minutes in detailed routing, peaked at 17.4 GB and routed
57,507 cells with no DRC error. It failed on hold at the fast corner:

.. list-table::
   :header-rows: 1

   * - Corner
     - Setup WNS
     - Hold WNS
     - Hold TNS
     - Recovery WNS
     - Removal WNS
     - Skew
   * - WC
     - 200.1
     - 66.1
     - 0
     - 2,038.2
     - 101.8
     - 47.2
   * - BC
     - 1,343.5
     - -25.2
     - -224.3
     - 2,224.9
     - 95.6
     - 47.2

The twelve worst failing paths, the only ones read, end at data pins
(``wdata_in``) of a ring tile, which needs 50 ps of hold. The worst comes
from a flop next to the tile through an inverter and a buffer. The tile's clock arrives 55 ps after the flop's, so at the fast
corner the data changes too soon. The clock tree step had repaired hold to
a worst slack of 0.017 ps (3,682 hold buffers) with wires estimated from
the placement, and the routed wires took these paths below zero. The
platform's incremental repair after global routing is off in
``syn/config.mk`` because it had stopped detailed routing (``DRT-9419``)
after a far-missed clock. We therefore set ``HOLD_SLACK_MARGIN`` to 50 ps,
so that the repair at the clock tree step leaves that much hold slack for
the routed wires. This is a target of the repair only, and the sign-off
report still checks hold against zero.

The second run, with the margin, was laid out again from the clock tree on
at eight cores. Hold repair placed 6,225 hold buffers instead of 3,682,
detailed routing took 58 minutes and peaked at 19.1 GB, and the unit routed
with no DRC error and no unrouted net. Hold now passes at both corners, but
setup fails at the slow corner:

.. list-table::
   :header-rows: 1

   * - Corner
     - Cells
     - Setup WNS
     - Setup TNS
     - Hold WNS
     - Recovery WNS
     - Removal WNS
     - Skew
   * - WC
     - 60,050
     - -89.5
     - -4,839.6
     - 95.1
     - 1,895.7
     - 223.1
     - 43.3
   * - BC
     - 60,050
     - 1,220.7
     - 0
     - 38.9
     - 2,145.7
     - 154.8
     - 43.3

The worst paths start at the beat input ``rx_beat_i`` (input delay
781 ps) and end in the pending slot register of the cut-through ring
(``u_pend.slot_q``). The worst one first passes 13 hold buffers on the input
net (about 480 ps), then about 35 cells of the express context's logic,
with six more hold buffers among them. The clock reaches the context's flops
some 200 to 260 ps after the edge, while the inputs' minimum delay is
156 ps, so every short path from an input needs hold buffers, and the
margin adds 50 ps to each. The same input also feeds this long path, which
had 200 ps of setup slack before the margin. A mend would take the beat into
a flop before the frame logic, or split the short paths from the long one
at the input, and both change the unit's RTL. Neither is done.

Both attempts are misses, so the receive adapter is listed in the README's
known issues with both figures: -25.2 ps of hold at the fast corner without
the margin and -89.5 ps of setup at the slow corner with it. The netlist
test passes on this unit's synthesized netlist, which the second run kept
from the first.

