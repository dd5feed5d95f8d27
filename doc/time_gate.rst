Time and gate engine
====================

The engine holds the time counter and runs every gate control list of the
switch: one list for each network port (eight gates, hold and release) and
one for each of the 64 stream gates. Each list is a ``bj_gate_list`` with its
own walkers. A port list has its own two RAM banks, and the stream gate lists
keep theirs in four RAMs shared by 16 lists each. The parameters of every
list sit in shared RAMs behind one list controller (``bj_gate_params``). The
lists share one sequential calculator for the change times and the
roll-forward, five pipelined next-change calculators for the walkers, and one
step controller that moves the counter and every schedule together. The rules seen from
outside are in the "Scheduled traffic" section of ``doc/interface.rst``.

.. code-block:: text

   ctl_i --> bj_gate_step --> bj_time_counter --> time_o, lin, inc
                 |   \
                 |    bj_gate_math (shared)
                 v
   reg/tbl --> bj_time_gate --> bj_gate_list x 8 (port) --> port_gate_o
                   |          \-> bj_gate_list x 64 (stream) --> sgate_o
                   |                   |
                   |               bj_gate_bank x 4 (16 lists each)
                   \-> bj_gate_calc x 5 (ports, then 16 stream gates each)

Linear time
-----------

Schedules are kept in nanoseconds, modulo 2^64, and two times are compared
through the sign of their difference. The counter keeps a linear copy
(``lin``) next to the seconds and nanoseconds and adds the same increment to
both. The linear copy is rebuilt by a 48-step shift-and-add after a ``SET``,
a step that no list sees, or a roll-over of the 48-bit seconds. During the
rebuild (51 cycles) ``lin_valid`` is low and no change time is computed.

The lists do not use ``lin`` directly. ``bj_time_gate`` keeps a schedule
time (``sched``) that adds the same increment every cycle but skips armed
steps. Every list time is held in schedule time, so an armed step moves no
list register at all. The step controller converts each change time from
``lin`` when it hands it to a list, using the difference ``lin - sched``,
and takes the step itself off a restart that was found in the new time base.

Every walker compares its slot times with ``sched + inc``, that is the
schedule time of the next cycle, and loads the new entry at the clock edge.
The entry is therefore on the outputs in the first cycle whose time is at or
after its start, with no extra register stage to compensate.

The walkers and the next-change calculators keep their times modulo 2^35 ns
(``SLOT_W``, about 34 s) and compare them through the sign of a 35-bit
difference. Every event a walker arms lies within one interval, one cycle
time or one extension ahead of it (each under 2^32 ns), so the sign is
exact. Only the change time can be further out, since a base time can lie
anywhere in the future. The list keeps its low 35 bits and the number of
whole 2^33 ns laps (``NEAR_W``) between the schedule time and it, which
``bj_time_gate`` works out once from the 64-bit time as it hands the change
time over. The walkers see the change time only once the lap count is zero.
Until then they run as if no change were pending. A far change time has a
wake-up at the start of its last lap, at the change time less the remaining
laps, and each time the schedule time passes it the count goes down by one
and the wake-up moves one lap on. When the count reaches zero, the list wakes
its walkers with the same reschedule that a new change time gives, and they
arm it then. For example, a change time 2^35 + 40,000 ns ahead has the same
low 35 bits as a time 40,000 ns ahead, so a walker that saw it would swap
there. It is loaded with four laps and stays hidden for about 26 s, and a
step of the counter that brings it closer shows it at once, because the step
loads the list's new change time with its own lap count.

Lists and banks
---------------

Each list has two banks of ``ENTRIES`` rows. One bank is operational and the
other is the admin copy. A config change commits the
admin bank in place, and at the change time the operational select flips.
We then copy the new operational bank back into the other one, so both banks
hold the new list and the admin copy reads as written. The copy takes one row
a cycle when the read port is free. ``bj_gate_store`` holds the banks' read
arbitration, the table access and the copy-back, ``bj_gate_hold`` the
advance walker and the hold counts described below, and ``bj_gate_regs`` the
fields of the list's register window that it keeps in flops and the checks of a
``CONFIG_CHANGE`` write. ``ADMIN_LIST_LENGTH`` keeps its whole field (9 bits
for a port, 6 for a stream gate) whatever ``ENTRIES`` is, so the reduced
build reads back what was written and refuses a length above its 16 entries
instead of wrapping it.

A port list keeps its banks in two ``bj_ram_tp`` of its own, one read a
cycle each. A stream gate list has only 32 rows of 37 bits per bank, so 16
lists share one ``bj_gate_bank``: a ``bj_ram_tp`` of 1,024 rows (list, bank,
entry) with one read and one write a cycle, each granted round robin. A
shared list offers one read at a time. Its walker reads are marked urgent and
go ahead of the swap entry reads, copy-back and table reads of the group. We
keep the swap entry read out of the urgent class because a step or a new
change time makes all 16 lists ask for it in the same cycle, and it is not
needed before the change, which is at least the setup lead away. A shared
list's copy-back reads a row, then waits for the write of that row, so it
takes about 3 cycles a row, and a table write completes when the write is
granted. After reset each group clears its 1,024 rows before the engine
reports ``init_done``.

A port row is 306 bits: interval, gate states and operation, then eight
32-bit close offsets and a never mask (``bj_port_row_t``). The close offsets
stay in the RAM. The main walker keeps only the first 42 bits
(``bj_port_entry_t``), the advance walker only the operation and the interval
(``bj_advance_row_t``, 34 bits), and the time-to-close unit takes the offsets
of the next entry from the same read as the main walker. A stream gate row is 37
bits. The readers of a bank are served in fixed priority: main walker,
advance walker, swap entry read, close offset pass, copy-back, then table
reads. Table writes, the pass and the copy-back never overlap, because the
admin bank is locked for the latter two.

Parameters
----------

The parameters of all 72 lists sit in four ``bj_ram_tp`` RAMs in
``bj_gate_params``, which is their only user.

.. list-table::
   :header-rows: 1

   * - RAM
     - Rows
     - Contents
   * - Admin
     - 72, one a list
     - Cycle time, extension, base time and hold advance as written
   * - Bank
     - 144, one for each bank of a list
     - The same fields as latched by a config change
   * - Linear base
     - 144
     - Base time in linear nanoseconds, as found by the calculator
   * - Change time
     - 144, two a list
     - Change time in seconds and nanoseconds, the row shown and the other one

A list keeps in flops only what its walkers and gates read every cycle: the
enable, admin gate states and length, the length, cycle time and extension of
both banks, the bank select, the change time in schedule time, a step's staged
restart and, for a port, the hold advance of both banks. Every RAM row has a
valid flag that reset clears, and a row reads as zero until it is first
written, as the registers did, so the RAMs need no clearing pass.

A register access reads its list's admin row, operational bank row and shown
change time row in its first cycle. In the second cycle the unit answers a
read, or merges the written bytes into the admin row and writes the row back,
which is also where a base time of 1e9 ns or more is refused. In that same
cycle an accepted ``CONFIG_CHANGE`` copies the admin row into the pending
bank's row, and the list latches the cycle time, extension and hold advance
and starts its pass. The answer still comes two cycles after the request.
Accesses are at least three cycles apart, so a read never meets the write of
the access before it.

The controller also serves the config change jobs, one list at a time in
round robin. It reads the pending bank row when no register access needs the
port and offers the job to the calculator. The next job is read while the one
before runs, so the calculator starts it in the cycle after the last one ends,
as it did when every list offered its own job. The answer's linear base goes to
the bank's linear row and its change time to the change row not shown, and
the list then shows that row. The step scan reads each active list's bank row
(the pending one when a change is pending) in the same way, and it looks
for the next active list and reads its row while the list before is on the
calculator. Its new change time also goes to the row not shown, and a list with a pending change shows
it from the cycle that the counter moves.

Config change
-------------

A config change runs through these phases:

.. list-table::
   :header-rows: 1

   * - Phase
     - Work
     - Cycles
   * - Copy
     - Admin parameters into the pending bank
     - 1
   * - Pass
     - Close offsets, forward then backward over the admin list (ports only)
     - 4 per entry
   * - Math request
     - Wait for the list controller, round-robin over the 72 lists, and the
       read of the bank row
     - up to 71 jobs and 3
   * - Math run
     - Base time to linear, roll-forward divide, change time back to seconds
     - 186
   * - Pending
     - Walkers know the change time and schedule the swap
     - until the CCT

The calculator has no divide operator. The roll-forward is a 64-step
restoring divide of (target - base) by the cycle time, and only the remainder
is used: the change time is target + (cycle - remainder), or the target when
the remainder is 0. The change time in seconds comes from a second pass of
the same divider by 1e9 over (CCT - base). The worst case from request to
known change time is the pass (about 1,100 cycles for 256 entries), 71 other
jobs of 186 cycles and one step of up to 10,500 cycles, under 25,000 cycles.

Walker
------

``bj_gate_walker`` keeps in flops only what it needs to land the next two
changes of its list exactly:

.. list-table::
   :header-rows: 1

   * - Slot
     - Contents
   * - Running entry
     - Index, interval, bank and entry 0 of the running bank (gate states,
       operation and interval)
   * - Next slot
     - Start time (35 bits) and entry of the following entry of the running
       cycle, with a comparator
   * - Cycle slot
     - Time of the next cycle start with a comparator, and whether it loads
       entry 0 of the running bank (end of its own cycle) or the pending
       bank's entry 0 that the list keeps (swap or restart)

The two slots fire on their own, so a cycle start that falls two clocks after
an entry boundary, or a last entry cut to a few nanoseconds by the cycle
time, lands exactly. When both are due in one clock the cycle slot wins and
the next entry is passed over.

After every change, and whenever the list sets or moves its change time,
the walker sends its running entry to a ``bj_gate_calc``. The walkers are
numbered port main walkers first, then the advance walkers, then the stream
gates, and each calculator serves ``GATE_CALC_CLIENTS`` (16) of them in that
order. So the port lists share one calculator for their 16 main and advance
walkers, and each group of 16 stream gates has its own. A calculator takes one job a cycle, round robin,
with the jobs that follow a change ahead of those that follow a new change
time, and answers four cycles later with the natural end of the running cycle, the
cycle end after a pending change, and the start of the following entry if it
falls inside the cycle. The walker then reads that entry. With 16 clients a
job waits at most 15 cycles, so the next entry is ready about 22 cycles after
a change, inside the 32-cycle minimum interval, also when every list changes
in the same clock. Four calculators of 20 walkers each were tried. With
them ``tb_gate_dense`` failed at seed 1 in its dense run, where the main
walker of port 0 started a cycle 19 ns after the one before
(``CycleStartOnBoundary``). The cause was not found, so the engine keeps
five calculators of 16.

The cycle end is the cycle start plus the cycle time, unless a change is
pending and the change time is earlier than that plus the extension, or
equal to it. Then the cycle slot is armed with the change time. Two cases
cannot wait for the calculator, and the walker arms the cycle slot itself:

* At the end of its own cycle, a pending change time goes straight into the
  slot. The calculator's answer moves the slot back to the cycle end when
  the change comes later.
* A change time that follows the cycle end by less than one increment falls
  in the same clock as the wrap. The calculator flags it (``follow``), and
  the walker loads the new list instead of the wrap when it is already due.

When the change time is set or moved while a job is in flight, the walker
keeps the entry part of the answer, arms its own cycle end in the meantime,
and asks again for the cycle part. After a step all 16 clients of a
calculator ask in the same cycle. Those jobs only place a change that is at
least the setup lead away, so they wait behind the jobs after a change, and
a list whose entry changes during the burst still has its next entry ready
in time.

Hold and release
----------------

A port has a second walker (advance walker) that runs the same schedule with
every time less the hold advance, including its change time, so its bank
flips at CCT less the advance. When it enters a Set-And-Hold entry, hold is
raised and the count of its bank goes up by one. When the main walker enters
a Set-And-Hold entry, that count goes down again. A Set-And-Release entry of
the main walker drops hold only when both counts are zero, which is exactly
the case where no later Set-And-Hold entry has been passed ahead. At the swap
the count of the old bank is cleared and hold is loaded from the new entry 0
and the new bank's count. For example, with a 200 ns advance, a release at
300 ns and a hold entry at 450 ns, the advance walker enters the hold entry at
250 ns, the count is 1 at 300 ns and the release is ignored.

A swap or restart can fall due in the same cycle as the next entry of the
old list, when that entry starts less than one clock period before the swap.
The walker then loads entry 0 of the new list and passes over the old entry.
If the passed entry is a Set-And-Hold entry of the advance walker, hold is
still raised and the old bank's count goes up, because that entry started
before the look-ahead swap. If the main walker passes one over, the old
bank's count goes down as if the entry had been reached.

Time to close
-------------

The forward pass finds where each entry starts inside the cycle (truncated by
the cycle time, the last entry stretched to it) and the first close of each
class. It parks the start in the row. The backward pass carries the next close
of each class from the end of the list to entry 0, starting from the first
close in the next cycle, and writes each entry's offset to it. A class that is
never closed gets its never bit.

``bj_gate_ttc`` keeps, for each class, the schedule time of its next close
(35 bits, compared modulo that width like the walker's slots). When an entry
starts it sets that time to the entry start plus the entry's close offset,
and the figure shown is the close time less the schedule time of the cycle.
There is no countdown, so a class costs one adder for the close, one compare
and one subtract for the figure. It takes the offsets
of the next entry from the RAM in the cycle the main walker fetches that
entry. The walker has it about 22 cycles after the change before it, so with
32-cycle entries the offsets are in place about 10 cycles early and the new
figure shows in the first cycle of the entry. It also
keeps the offsets of entry 0 of the running list, which it takes from the
pending list's entry 0 at each swap, for the starts of the running list's
own cycles. A restart after a step loads those as well, because it restarts
the running list. While a change is
pending it also keeps a second close time per class, the change time plus
the new list's close offset at entry 0, and shows the earlier of the two.
While the change time is still more than 2^33 ns out, that second figure
reads as 0xFFFFFFFE. Both are schedule times, and schedule time skips an
armed step, so a step moves neither. A figure that does not fit in 32 bits
shows as 0xFFFFFFFE.

Steps
-----

With no list active, ``TIME_CTRL`` passes straight to the counter as before.
Otherwise ``bj_gate_step`` holds the step back, converts its seconds to
nanoseconds on the calculator and computes, for every active list in turn,
the first cycle start at or after the time at arming plus the step plus
65,536 ns plus the setup lead and hold advance. It then sends the step to the
counter with the linear amount. Schedule time does not move with it, so all comparisons keep their outcome
and no change is lost or repeated. Each list gets its new cycle
start as a pending restart on its own bank (or as the new change time of a
pending change), which the walkers treat like a swap without an event. No
list time moves with the step, because the lists keep schedule time.

Verification
------------

``dv/unit/time/tb_time_gate.sv`` first runs the counter checks against a cycle
model for 400,000 cycles with random increments, sets and steps. It then
loads eight port lists (lengths 1, 2, 256, a crafted release-cancels-hold
list and random lengths) and 64 random stream gate lists with intervals down
to 100 ns, starts them, swaps four of them mid-cycle with base times in the
past, swaps a port in its hold window to a list without hold entries, and
applies a step forward and one back while all lists run. A schedule model in
the testbench, built from the lists and the rules alone, is compared every
cycle with every gate state, hold, time to close and stream gate tick. The
change times read from the registers are checked against the model's
roll-forward. With the parameters in the shared RAMs the full run (seed 1)
passes with 18,750,137 checks, 6,507 hold edges, 77 swaps and two steps, the
same figures as before.

The time moves by 3 or 4 ns a cycle, so a step can land exactly on a change
time. The swap check therefore samples hold in the last cycle before the
change time and in the first at or after it. With ``+start_delay=N`` the
testbench idles N cycles before it loads the lists, which moves every
schedule against the cycle phase, and the suite also runs it with N = 6
(``tb_time_gate_delay6``), where the step lands on the change time.

With ``+dense`` the testbench goes on to a second run after a reset.
``tb_gate_dense`` is the same testbench without the counter run and with the
dense run always on. Every list gets 100 ns entries (32 cycles) and one base
time, so all 72 lists change in the same clock every 32 cycles and swap in the
same clock, which gives one ``change_done`` pulse. Port 2 cuts its last entry
to 6 ns by the cycle time, and port 5 cuts one entry and skips the next. Port
3 and stream gate 20 then swap to lists whose change time rolls forward to
6 ns after an old entry boundary, and a step forward and one back restart
every list. The same model checks every cycle.

The dense run then loads port 4 and stream gate 30 with change times beyond
the slot width. Port 4's lies 2^35 + 40,000 ns ahead, so its low 35 bits
match a time 40,000 ns ahead, and stream gate 30's lies one lap and
20,000 ns ahead. Neither may swap in the next 80,000 ns, and the testbench
checks that port 4's change time is still hidden from its walkers at the end
while stream gate 30's has passed its wake-up. With ``+far_step`` a step of
34.4 s then brings each within reach, and it must swap on its rolled change
time. That run (``tb_gate_far_step``) fails at seed 1 after the second step,
where port 7 holds about 3.5 us after its restart and the model has
released. The engine with 64-bit change times fails in the same cycle, so
the lap count is not the cause. It is listed as a known failure. With the
far case, ``tb_gate_dense`` passes at seed 1 with 36,248,821 checks.

``tb_gate_dense`` ends with an edge run aimed at change times that meet an
entry start. All 8 ports and eight stream gates run 125 ns entries with a
Set-And-Hold entry, and each list swaps twice with its change time on that
entry's start, 1, 3 or 4 ns before it, 1 or 3 ns after it, 60 ns into it or
1 ns before the cycle end. In the second swap the hold entry is last and cut
short by the cycle time by 1 or 2 ns. Port 1 and stream gate 1 use a base
time 1,000 cycles in the past, port 7 changes its hold advance so that only
the look-ahead lands on the entry start, and two steps restart every list on
or next to its hold entry. At seed 1, 16 changes land exactly on an entry
start. ``+edge_only`` runs this part alone.

The dense run found two faults. A walker whose calculator job was granted in
the cycle that a new change time reached it (``resched``) dropped the whole
answer instead of keeping its entry part, asked again behind the other 15
lists and missed its next entry, at seed 1 on stream gate 11 just after the
forward step. It now treats the job granted in that cycle as in flight. The
testbench also counted one ``change_done`` pulse for each of the 72 lists that
swap in the same clock, where the interface gives one pulse for all of them.

``tb_gate_regs`` checks one register window for each of the list sizes of
the builds (port lists of 256 and 16 entries, stream gate lists of 32 and 4).
It writes ``ADMIN_LIST_LENGTH`` with 0, the sizes and one above them, 272,
280, 0x1FF, all ones and 200 random values with random byte strobes, reads
each back in its field and checks that a request is refused exactly when the
length is 0 or above the list's size.

From reset until its first request that must fail, the testbench also
requires ``config_err`` and the table error to stay low in every cycle, and
after initialization it reads ``GATE_STATUS`` of all 72 lists, which must be
0. A write of all ones to ``GATE_SETUP_LEAD`` must read back 0x7FFFFFFF.
``bj_gate_store`` asserts that a table error is raised only with its answer.
A reset value of 1 on either error flag fails the run.

Known limits
------------

* When a cycle time extension lengthens the last cycle of the old list,
  ``ttc`` can be smaller than the true figure for that cycle.
* If a change time becomes known only a few cycles before the old list wraps
  into a cycle that the change would extend, the old list can start that
  cycle and then be cut at the change time instead.
* An entry that lasts less than about 24 cycles (after truncation by the
  cycle time) delays the next change until the walker has it ready. A cycle
  start is not affected, since it has its own slot.
* A step of the counter that takes the 48-bit seconds across their
  roll-over while lists run leaves the linear time inconsistent.
* Only the last lap of a far change time is reached in simulation. Each lap
  is 2^33 ns (2.7 billion cycles), so the swap of a change time further out
  than that is reached only through a step, which loads the new change time
  with its own lap count.
* While a change is pending on a running list, the unit testbenches do not
  compare ``ttc`` with the model, because the model gives the true next
  close and the rule gives the smaller of two figures. The choice between
  the two figures is checked only on a port with no list running.
