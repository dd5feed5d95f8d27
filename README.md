# Bojnice-TSN

Bojnice-TSN is a TSN Ethernet switch core in SystemVerilog for fronthaul and
industrial aggregation. It has eight network ports (ports 0 to 3 at up to
25 Gb/s, ports 4 to 7 at up to 10 Gb/s) and a management port, runs on one
320 MHz clock, and keeps frames in a 1 MiB shared cell buffer. Each port has
express and preemptable MAC service interfaces in both directions, as the
802.1Qbu bridge side of frame preemption needs.

```
             +-------------+     +------------------+     +------------+
 rx x8 ----->| rx adapter  |---->|  buffer manager  |<----|  tx port   |-----> tx x8
 mgmt rx --->|  (x9, gear- |cells| 8 banks x 2,048  |reads| (x9, gear- |---> mgmt tx
             |  box on p8) |     |  cells of 64 B   |     |  box on p8)|
             +-------------+     +------------------+     +------------+
               |headers  |end records   ^ discards         ^ heads  ^ gates,
               v         v              |                  |        | hold
        +-------------+  +--------+  +--------------+      |  +-----------+
        | forwarding  |->| commit |->| queue manager|------+  | time and  |
        | VLAN, FDB,  |  +--------+  | 9 x 8 queues |         | gate      |
        | learning    |     ^  |     +--------------+         | engine    |
        +-------------+     |  v learn requests               +-----------+
               ^  stream    +--- PSFP: stream ID, filters,        |
               +----------------  gates, meters <------------------+ stream gates
  AXI4-Lite --> management (registers, tables, statistics RAMs, IRQ, timestamp FIFOs)
```

## Features

What the RTL does today:

- Receive adapters with independent express and preemptable contexts per port,
  so a suspended preemptable frame waits while express frames pass. Start of
  frame timestamps, 64-octet cells with two-ahead pointers, an FCS check on
  every frame, and discard of errored, runt and oversize frames.
- Buffer manager with 16,384 cells in eight single-port banks, scheduled by
  a fixed bank wheel of 22 positions instead of arbitration. Each port owns
  a write lane and a read lane and the discard engine four lanes, every lane
  visits the banks in order once per turn, and a visit its owner leaves
  unused goes round-robin to another access waiting at that bank. One bank
  read serves every reader of the same cell. Read counts with same-address
  forwarding for multicast, and admission against per-context reserves,
  per-port and per-class thresholds and a headroom in the shared pool, so
  frames are refused whole under overload.
- Header arbiter that serves express contexts first and a waiting
  preemptable header after at most two express grants (waits of at most 13
  and 27 cycles by the `fwd_arbiter` proof, see the known issues), and a
  forwarding pipeline at one header per cycle and a fixed 8 cycles: VLAN table
  of 4,096 entries with ingress rules, a 4-way hashed FDB of 8,192 entries with
  hardware learning at commit, aging with hit bits, flush by port, FID or all,
  512 multicast groups, flooding, link-local traps and directed host frames.
- Per-stream filtering and policing: 256 stream identification entries (DA plus
  VID or a masked tuple), 256 stream filters with maximum SDU, 64 stream gates
  with IPV and the invalid-receive and octets-exceeded closures, 256
  two-rate meters applied at commit, wildcard filters by priority for
  unidentified frames, and DEI set on yellow frames that leave tagged.
- Commit stage that serves express contexts before preemptable ones and keeps
  its results in RAM, and a
  queue manager with 9 x 8 class queues over a shared descriptor pool,
  multicast by reference, tail drop and a programmable reserve of
  descriptors that only express copies may take (`DESC_RESERVE`).
- Time and gate engine: time counter with set and atomic step, gate control
  lists of 256 entries per port and 32 per stream gate with admin and
  operational copies, swaps at cycle boundaries with roll-forward of a past
  base time, hold and release a programmable advance ahead, exact time to
  close per class, and offset steps applied to every list in one cycle. Each
  list keeps its running entry and two slots with comparators, walker rows
  hold only gate states, operation and interval while the close offsets are
  read from the list RAM with the next entry, walker times are 35 bits
  compared modulo that width, the list parameters sit in shared RAMs behind
  one list controller, and the next-change arithmetic runs in five
  calculators shared by all lists.
- Transmission selection per port and side with strict priority, per-class
  express or preemptable status changed at frame boundaries, gates, hold of
  the preemptable side, length-aware gating, the credit-based shaper, transmit
  records and egress timestamp capture. Each transmit side reads its cells in
  bursts at its port's wheel visits, stages a turn's worth of cells (five at
  25 Gb/s) before it starts a frame or an express head becomes eligible,
  and the adapter pushes, pops and rewrites C-tags, pads popped frames to
  64 octets and recomputes the FCS.
- Management port at 64 bits with its sidebands, AXI4-Lite registers and table
  commands, 64-bit statistics counters in per-group RAMs with read-modify-write
  pipelines, interrupts, and one egress timestamp FIFO per network port.

Express cut-through is built. Each express receive context keeps its last
64 beats in a ring RAM and replays a claimed frame on one stream, commit
decides at the forwarding result and writes every copy straight into its
empty queue's head cache, and each network port's reader takes the stream
into a 64-beat window RAM and falls back to the banks for what the window
can't hold. Every cell of a cut-through copy is released once. The rules are
in `doc/interface.rst`, section "Cut-through".

## Running the checks

The test command, which CI runs through `.ci/run`, is:

```
make lint elab formal test mutants
```

`make lint` runs Verilator `-Wall` and slang on the full-size and reduced
builds, `make elab` has Yosys read the whole design and check for latches,
loops and bad drivers, `make formal` runs the SymbiYosys proofs of
`dv/formal`, `make test` builds and runs every unit testbench and top-level
test with assertions on and random initial state, and `make mutants` runs the
planted faults of `dv/mutants`. `make synth` synthesizes the whole switch.
`make pnr` lays out the switch unit by unit: each unit of the switch top at
full size on its own (the receive adapter and transmit port for port 0 and
for the management port 8), each followed by the netlist test on its
synthesized netlist, with a table of results at the end. `make pnr
UNIT=<module> [PORT=<n>]` does the same for one module (`doc/timing.rst`,
"Layout"), and
`make boundary` checks that every signal between units leaves or enters a
flop. `make coverage`
builds the suite again with line coverage and the testbench's covergroups,
runs the test list of `make test` and reports both per unit
(`doc/verification.rst`).

## Measured results

Measured by `make test` (Verilator, assertions on, random initial state).

| Figure | Target | Measured | Test |
|---|---|---|---|
| Egress rate, 64-octet frames, 140 Gb/s permuted unicast | 100 %, no drops | 100.000 % on every port, 0 idle octets, no drops | `tput_64` |
| Egress rate, 65-octet frames | 100 %, no drops | 100.000 % on every port, 0 idle octets, no drops | `tput_65` |
| Egress rate, IMIX | 100 %, no drops | 100.000 % on every port, 0 idle octets, no drops | `tput_imix` |
| Express delay, eligible to first beat | 8 cycles | 4 cycles worst over 240 frames | `express_delay` |
| Express staging wait, 16 cycles after the last beat in to eligible | (stated apart from the delay) | 8 to 19 cycles over 240 frames | `express_delay` |
| Egress rate, 64 and 65-octet unicast and 2-port multicast from two ingresses per egress | 100 %, no drops | 100.000 % on every port, 0 idle octets | `wheel_spare` |
| Mid-frame transmit gaps with all 16 sides starting within 8 cycles | none | 0 over 24 rounds at each of 20 seeds | `start_align` and `start_align_seed1` to `_seed19` |
| Mid-frame transmit gaps, 9,216-octet frames started together on all ports | none | 0 | `jumbo_start_all` |
| MAC receive FIFO peak at line rate | 512 octets at 25 Gb/s, 256 below | 65 octets at 25 Gb/s, 23 at 10 Gb/s | `tput_64`, `tput_65`, `tput_imix`, `wheel_spare` |
| First beats past their gate's close, length-aware gating behind a MAC at line rate, 1 and 2.5 Gb/s | none | 0 of 495 at 1 Gb/s, 0 of 1,420 at 2.5 Gb/s | `lag_close_1g`, `lag_close_2g5` |
| First beats kept back past their selection's check and offered past their close (hold, software hold, preemption going inactive, time set) | none | 0 of 32 kept-back frames at 10 Gb/s, 0 of 104 first beats over three routes | `lag_hold_release`, `lag_late_offer` |
| Preemptable frames started ahead of a staged express frame, preemption inactive | none beyond the frame on the wire | 0 in 8 rounds | `inactive_express_first` |
| Express frames behind a kept-back preemptable frame, preemption inactive, 147 to 200 octets sent in 100 ns into a 1,500 ns Set-And-Hold window | each inside the window | 12 of 12 per seed at 4 seeds, last beats by 530 ns | `inactive_blocked_express` |
| First beats beside the other side's frame on the wire, preemption inactive | none | 0 of 1,277 first beats | testbench MAC check in `preempt_churn`, `lag`, `inactive_express_first`, `preempt_inactive_hold`, `lag_late_offer`, `lag_hold_release`, `inactive_blocked_express` |
| Express blocking on the modeled wire | | 35 cycles worst | `preempt_suspend` |
| Shaped rate, 2 Gb/s idle slope on a 10 Gb/s port, 64,000 cycles | within the idle slope | 400,088 bits against 400,000 (100.022 %) | `cbs` |
| Shaped class beside a lower class that can't be preempted | every selection follows the credit | 632 selections as the replayed credit gives, 79 bursts after a lower frame | `cbs_blocked` |
| Transmit underruns under broadcast and multicast storms | none | 0 | `storm` |
| MAC receive FIFO peak under storms | 512 octets at 25 Gb/s | 35 octets | `storm` |
| Initialization after reset | 16,384 cycles | 4,096 cycles | `regs` |
| First register access after reset | first cycle | handshake in the first cycle | `regs`, `reset_traffic` |
| Statistics counter read | 8 cycles | 6 cycles | `stats_lines` |
| Cut-through latency, 25 to 25 Gb/s | 64 cycles | 50 cycles worst | `ct_back_to_back`, `ct_latency` and the other `ct_*` tests |
| Cut-through latency, 25 to 10, 25 to 2.5, 25 to 1 Gb/s | 64 cycles | 25, 23, 22 cycles worst | `ct_back_to_back`, `ct_latency` |
| Cut-through latency, 10 to 10, 10 to 2.5, 10 to 1 Gb/s | 64 cycles | 48, 25, 24 cycles worst | `ct_cond_faster`, `ct_latency` |
| Cut-through latency, 2.5 to 2.5, 2.5 to 1 Gb/s | 64 cycles | 40, 37 cycles worst | `ct_latency`, `ct_slow` |
| Cut-through latency, 1 to 1 Gb/s | 64 cycles | 64 cycles worst, up to 68 with every express header at once (see the known issues) | `ct_ring_free`, `ct_latency_worst` |
| Express egress rate under a preemptable storm of 1.18 copies per cycle | 100 %, no express drops | 100.000 % on ports 0 to 3 over 52,000 cycles, no express drops | `storm_isolation` |
| Truncated frames under a 2-to-1 overload, 64 to 1,518 octets | none | 0 truncated, 615 refused whole | `overload_whole` |
| Gate accuracy, engine | first cycle at or after the time | every change exact: 20,590 port gate changes, 6,507 hold edges, 173,830 stream gate changes, 10.9 M time-to-close checks over lists of 1, 2, 256 and random lengths with 32-cycle intervals, 77 swaps and 2 steps | `tb_time_gate` (`make build/unit/tb_time_gate/Vtb_time_gate`) |
| Gate accuracy, top level | first cycle at or after the time | 1,524 hold edges, every cycle of `hold_req_o` and 988 first starts exact over lists of 1, 2, 256 and random lengths (`gate_accuracy`); 101 hold edges and 47 first starts exact across swaps (`gate_swap_past`) | `gate_accuracy`, `gate_swap_past` |

The throughput window is 200,000 cycles after warm-up, with every egress
behind a standing queue so that store-and-forward latency does not show as
idle wire (`doc/verification.rst`).

Timing after synthesis is in `doc/timing.rst`. After buffering, forwarding
(1,353 ps), commit (889 ps), the queue manager (825 ps), management (1,000 ps)
and stream filtering (1,277 ps) meet timing on their own, as do the buffer
manager with the bank wheel (339 ps, commit a003497) and the transmit port
with burst reads (140 ps, commit 994e03d), and the receive adapter (991 ps)
did on earlier RTL (`make synth-unit`). The queue manager now takes an
accepted copy into its counts one cycle late, which took it from 712 ps short
to 825 ps of slack. The whole switch was linked by `make synth` but not timed.
`make pnr` (`doc/timing.rst`, "Layout") has routed the two management
gearboxes and, outside its list and before the hold margin was set, the
shaper, each with no DRC error, no unrouted net and no negative setup,
hold, recovery or removal slack at either corner, and their netlists pass
the netlist test. The receive adapter of port 0 routed with no DRC error
but misses timing (see the known issues).

## Layout

`rtl/` holds one module per file with a `.f` list per unit and
`rtl/bj_tsn_switch.f` for the whole core. `dv/unit/` has the unit testbenches,
`dv/tb/` the top-level testbench and reference model, `dv/tests/` the tests and
the scapy-made frame files, `dv/netlist/` the netlist test, and `dv/mutants/`
the planted-fault table. The C
register header is `sw/bj_regs.h`. The documents are in `doc/`, starting with
`interface.rst` (the specification) and `design.rst`.

## Known issues

- Tests that fail and stay in the suite, each listed with its reason in
  `dv/tests/known_failures.txt`:
  - `tb_gate_far_step`: `tb_gate_dense` with a 34.4 s step that brings far
    change times within reach. After the second step port 7 holds about
    3.5 us past its restart where the model releases. The engine before the
    lap counts fails in the same cycle, and the cause is not found.
  - `bank_full_order`: admission stops filling the buffer with 1,314 cells
    free, against at most 810 by the specification's headroom, margin and
    reserves, so the test never reaches its full-buffer start.
  - `ct_latency_worst`: with the express headers of all eight 1 Gb/s ports
    at once, copies take up to 68 cycles against 64. The specification's
    stage count is 71, because the header waits up to 13 cycles in the
    arbiter and a cut-through copy still passes through the head cache, the
    pop and selection instead of being written straight into the staged
    entry. A header arbiter that serves the network express contexts first
    and owes the others one grant after eight (plan revision RV7) brings the
    count to 66. It was built again and both its bounds (8 cycles for a
    network express header, 90 for the others) were proved by induction,
    but it is not in this tree, because with it `ct_claim_late` no longer
    reaches a late decision: its long frame is stored with no late count.
    With the linked pending count alone (below) `ct_claim_late` passes.
- Bank wheel: strict bank-order placement (the head cell from the bank
  with the most free cells, cells left over at a frame's end back to their
  free FIFOs, truncation when the next bank is empty) and the receive
  contexts' multi-cell write bursts are not in this tree. They were built,
  and with them `tput_65`, `tput_imix` and `storm_isolation` failed, so a
  frame's cells still follow the allocator's rotation over the banks, which
  skips an empty bank. The unbounded `tx_no_underrun` proof did not decide
  in 45 minutes, so `make formal` runs it bounded to 24 cycles. The staging
  of a frame's later cells waits for the pointer in the row two before it,
  so five staged cells at 25 Gb/s can take about three wheel turns (some 75
  cycles) instead of one. The planted fault in the staging start rule
  (M265) survives and is waived. A preemptable access waits behind its
  port's express accesses without a bound (178 cycles seen in
  `tb_bm_wheel`). The discard engine's four lanes free long frames at
  every visit, but a short frame first waits for its lane to reach its
  first bank. For 2-cell frames that gives about 0.57 cells per cycle
  against the 1.45 of the whole ingress rate. This is worked out, not
  measured, and `discard_rate` passes.
- Header arbiter: reading the `fwd_arbiter` harness showed that its proof
  of the 27-cycle preemptable bound takes the tracked context through an
  asynchronously loaded flop that keeps the wait counter from ever seeing a
  long wait, so that bound is not really proved. Whether the 13-cycle
  express bound leans on the same flop was not checked. The harness is not
  changed in this tree.
- A context's count of frames awaiting commit now falls only when the
  frame's last accepted copy is linked (plan revision RV8), and
  `ct_order_linker` and `tb_commit` (with a slow stand-in linker) check
  that no cut-through frame is taken while a frame of its context is still
  in the linker. The receive credit still returns at the retire pulse, so
  the count can run two above the commit depth.
- The express bound is proved on `bj_tx_adapter` as built (`tx_express`)
  for stored frames of up to 1,024 octets, the most a class can name at the
  formal size, with settings held from reset. Longer frames are proved only
  on the express side's fetcher and editor with the adapter lines that form
  `exp_eligible_o` modelled (`tx_express_path`), and cut-through frames are
  left out of the bound.
- Express isolation at commit is strict: express contexts always go first,
  so a sustained express overload can hold preemptable frames at commit
  without bound.
- Area against the plan's budget (`make synth-unit`, or `make synth` where
  marked, cells of the Yosys netlist):

  | Unit | Cells | Budget | RTL measured |
  |---|---|---|---|
  | Forwarding | 71,715 | 200,000 | current |
  | Commit | 77,595 | 100,000 | current |
  | Receive adapter, network port | 48,979 | 60,000 | current |
  | Queue manager | 100,070 | 120,000 | before the descriptor reserve |
  | Transmit port, network port | 131,764 | 100,000 | one transmitter by the wire (commit 231de24; +183 ps synthesized, +140 ps buffered), a miss |
  | Buffer manager | 349,965 | 300,000 | bank wheel, a miss |
  | Stream filtering | 282,351 | 300,000 | current |
  | Management | 262,234 | 200,000 | before the statistics adder change |
  | Gate engine | 959,131 | 150,000 | before next-close times, a miss after three reworks |

  The transmit port's length-aware gating (`bj_tx_lag`), with the side
  lanes of the late first-beat check, is 15,234 of its cells.

  Stream identification now keeps each entry in its compared form and
  loads it through one gate per bit, which took stream filtering from
  400,596 to 282,351 cells (`make synth-unit UNIT=bj_psfp`, commit
  6e57e61). The gate engine's walker rows no longer carry the close
  offsets and its walker times are 35 bits, which took it from 1,075,112
  to 959,131 cells (1,030,850 buffered, WNS +141 ps buffered, 45 minutes
  for `make synth-unit UNIT=bj_time_gate`, commit f88e706). Its worst
  path ends in a port's time-to-close block. Since then each class keeps
  the time of its next close instead of a running countdown, and a list
  keeps a far change time as 35 bits and a count of laps with a wake-up
  that re-arms itself. That RTL has no synthesis figure: its run was
  stopped before Yosys finished. The calculators are still five, because
  with four `tb_gate_dense` failed `CycleStartOnBoundary` and the cause was
  not found. The
  queue manager with the reserve, management after its adder change and
  the buffer manager were not synthesized after their latest changes.
- Timing: the whole switch is untimed. `make synth` linked it once
  (5,310,233 cells) but its timing report did not finish on this machine.
  Each unit is timed alone (`doc/timing.rst`, "Hierarchical timing").
  `make boundary`, which checks that every signal between units leaves or
  enters a flop, stops on a buffer manager output that it finds without a
  driver after its pruning, so it has no finding yet. The unit reports show
  input to output paths without a flop in commit (`ct_idle_i` to
  `enq_req_o`), forwarding (`tbl_req_i` to `tbl_ready_o`) and stream
  filtering (`pol_req_i` to `pol_hold_o`), and the top level holds the
  management gearboxes, the AND of the units' init flags and the OR of the
  table responses.
- Layout: `make pnr` does not pass. It lays out every unit of the switch
  top on its own at full size (`doc/timing.rst`, "Layout"), and of its 13
  layouts only the two management gearboxes have been run to a pass
  (`bj_rx_gearbox`, 3,439 cells, least slack 44.8 ps of hold at the fast
  corner; `bj_tx_gearbox`, 1,360 cells). The receive adapter of port 0
  (`make pnr UNIT=bj_rx_adapter`, 60,050 cells) routes with no DRC error
  and no unrouted net and passes its netlist test, but misses timing after
  two attempts. Without a hold margin it failed hold at the fast corner by
  25.2 ps (TNS -224.3) at the data pins of its cut-through ring's register
  file. With `HOLD_SLACK_MARGIN` at 50 ps hold passes, and setup fails at
  the slow corner by 89.5 ps (TNS -4,839.6) on paths from the beat input
  through 13 hold buffers and the express context's logic into the
  cut-through ring's pending slots (`doc/timing.rst`, "Receive adapter").
  The shaper (`bj_tx_cbs`, not in the list) passed before that margin was
  set and has not been laid out since. The receive adapter of port 8
  (47,150 cells in synthesis) was not laid out for lack of time. The other
  ten layouts (forwarding, commit, queue manager, transmit port for ports 0
  and 8, management, stream filtering, buffer manager and gate engine,
  about 72,000 to 960,000 cells in synthesis) have not been run. Detailed
  routing of the receive adapter peaked at 17.4 GB on four threads and
  19.1 GB on eight, so on a machine of 24 GB these units are expected to
  run out of memory whole, and laying them out would need sub-units or a
  larger machine. The top's own logic outside the units (the AND of the
  init flags and the OR of the table responses) has no layout of its own.
- Netlist test: every unit of `make pnr` has one (`dv/netlist/units.txt`),
  with a reset harness written from the netlist's ports for units without
  one of their own and models of the memory macros. It has passed on the
  two gearboxes, the shaper and the receive adapter of port 0, and the
  other units' lines (outputs and test) are chosen but unproven. A
  `REDUCED=1` netlist test fails, because `dv/tests/tests_reduced.txt`
  holds none of the listed tests. Assertion modules bound into a unit
  whose RTL the gates replace are left out of that build.
- Proofs: `make formal` proves the queue manager's answers, tail drops and
  frame counts, selection across sides, length-aware gating, the header
  arbiter's express bound of 13 cycles, the bank wheel (`bank_wheel`: every
  bank serves one lane in every cycle, every lane visits every bank once per
  turn, and a lane's access wins its visit), cell ownership in the buffer
  manager at the formal size (`cell_alloc`, `cell_free` and `cell_discard`,
  which meet at the free lists), queue order and no loss with the express descriptor
  reserve (`queue_free` and `queue_order`, frame thresholds of 6 or below,
  the low 2 tag bits compared), no transmit gap inside a frame for one side
  fed at its own lane's visits (`tx_no_underrun`, bounded to 24 cycles,
  because the unbounded proof did not decide), no preemptable first beat under hold and no
  first beat on a closed gate at the transmit adapter's stream outputs
  (`tx_hold` and `tx_gate`, on `bj_tx_adapter` as built with its
  selection), the express bound of 8 cycles at the express stream output
  for stored frames of up to 1,024 octets (`tx_express`, on the same units)
  and at the editor's output for longer ones (`tx_express_path`), and the
  staging rule of both sides (`tx_stage`). `bj_tx_assert_express` checks
  all three rules at the outputs in simulation. The gate engine's cycle-boundary rule is
  checked in simulation by `bj_gate_assert_cycle` in every walker; its
  harness (`dv/formal/bj_fv_gate_cycle.sv`, no job) on the narrowed walker
  fails an assertion at frame 6 in PDR, which is not analysed. Cell
  ownership in the receive contexts, commit and the queues is checked in
  simulation only.
- Coverage: `make coverage` was run in part, before the latest changes:
  45 of the top-level tests and `tb_time_gate`, every unit at 91.8 % of
  lines or more over those runs, 124 of 158 covergroup bins hit
  (`doc/verification.rst`). A full run takes well over an hour, so CI does
  not run `make coverage`.
- Planted faults: 184 rows in `dv/mutants/mutants.tsv`, two waived.
  `make mutants` fails on a survivor, a row that does not build or a time-out.
  In the last full run, in `.ci/run` on commit 70c1bb7 (86 minutes in all
  on 8 cores), 181 rows were killed,
  M47 is proved equivalent, and M256 and M265 survived and are waived with
  their reasons in `dv/mutants/waivers.txt`. M256 stops the count-down of a
  far change time's laps, which `tb_gate_dense` does not see. M265 starts a
  frame on one staged row, which the staging order almost never lets happen.
  M26 survived on `tb_tx_port`, whose bank model now hands rows back early.
  It was killed by `tb_tx_port_net` on the same faulted copy, and the row
  now names that test. The wheel's rows (M260 to M264) and the transmit
  rows (M265 to M267) are in the table, and the arbiter's rows M80 and M81
  and the urgency rows M82 and M83 left it with their lines. M268 to M273
  are newer: the transmit side's opening and the preemptable side's yield
  (M268 to M270), the host stamp (M271), the list length width (M272) and
  a first-beat block that breaks the express bound (M273, caught by the
  bounded base case `dv/formal/bounded/tx_express_fault.sby` in about
  4 minutes). M274 lets staging move an entry's reads to the other side
  while some are in flight, and `tb_tx_port_net` started 15 cycles later
  catches it with `StageEntryOneSide`. Each was killed when run alone with
  `dv/mutants/run.sh`, and again in that full run. M275 to M277 plant
  faults in the side lanes of the late first-beat check (caught by
  `tx_lag`) and M278 to M280 in the age of the selection (caught by
  `tx_gate`), and the rows on the lines that check rewrote in `bj_tx_lag`
  and `bj_tx_select` plant their faults on the new lines.
- Every top-level test, the 88 of `dv/tests/tests.txt` on the full build
  and the 3 of `dv/tests/tests_reduced.txt` on the reduced one, was run at
  seeds 303 and 404, outside the suite's, on the RTL before the staging
  hand-over mend. At both seeds 89 passed and only two known failures
  failed, each the way it fails in the suite: `bank_full_order` with admission stopping above its bound of
  810 free cells (1,362 at cycle 64,114 at both seeds) and
  `ct_latency_worst` with cut-through copies up to 68 cycles against 64.
  `bank_full_order` fails at the same cycle at both seeds, so its stimulus
  varies little with the seed.
- Stream filtering: an identified frame whose own filter is disabled is not
  passed to a wildcard filter. A filter write takes 5 cycles, and a stream
  identification entry reaches lookups from the second cycle after its
  write. A flood on one meter commits at least 14 frames in 16 cycles.
- `tb_commit` passes seeds 1 to 8 with its reworked stimulus. `tb_mgmt`
  passes `+seed=1` to `15` and `18`.
- The testbench's receive MAC model keeps one FIFO per side; if the
  specification's FIFO size per port means one FIFO for both sides, the
  model's check is looser than that.
- Time to close can read low in a cycle that a pending change cuts short or
  stretches, and an entry shorter than 32 cycles (after truncation by the
  cycle time) can delay the next change. Both limits are stated in
  `doc/interface.rst`. The stream gate copy-back times given there are
  worked out, not measured. A change time more than 2^33 ns ahead is held in
  64 bits in its list and shown to the walkers only once it comes within
  range; no test reaches that hand-over by the passing of time.
- The FDB copies on single-port macros take 162,600 um2 against 67,400 um2
  for the register-file tiles they replace (`doc/timing.rst`).
- Multicast is limited to one queued copy per cycle for the whole switch.
  Longer bursts are dropped at receive as `RX_DROP_COMMIT_FULL`.
- At 65-octet frames a transmit side needs 8 cycles a frame against a wire time
  of 8.7 at 25 Gb/s, so one more cycle in that path would break line rate.
- No simulation test changes the preemption status in the 4 cycles between
  a selection and its first beat. Planted fault M279 (the age of the
  selection not restarted) passes `tb_tx_port_net` and is caught by the
  `tx_gate` proof only.
- With preemption inactive, an express frame selected before the status
  fell waits for a preemptable frame already on the wire, and the 8-cycle
  express bound leaves such a wait out. The testbench's check of first beats
  beside the other side's frame judges them on the status of two cycles
  before, as the switch samples it, but no test offers a first beat within
  two cycles of a status change, so a check on the wrong cycle would pass
  the suite. Port 8 has one stream at its interface, so only the RTL
  assertions and `tb_tx_port` check it as one transmitter.
- In the cycles of a `PORT_CTRL` write before its handshake, the testbench
  checks only the schedule's part of `hold_req_o`, and the software hold is
  checked from the handshake on.
- Length-aware gating works on the time to close of 3 cycles before. A
  list swap or a time step that moves a close forward in the last 3 cycles
  before a first beat, or between a selection and a first beat offered at
  once 4 cycles later, is not seen by that beat's check.
- The specification leaves open how long an express head may take to stage
  while the preemptable side's reads use the same banks
  (`inactive_express_first` allows 117 cycles after the last beat in, its
  reading of the staging figures), whether port 8 selects and offers a
  frame while the host is stopped, and which octets a C-tagged runt of 18
  or 19 octets uses as its VID and body.
- `lag_reduced_init` reaches `LagNeverFitsClosed` only from the initial
  states of seeds 15 and 217 on the RTL they were found on. Any change to
  the design moves them, so after the mend a scan of seeds 1 to 240 passed
  as the better sign. The reduced build runs `smoke`, `gate_list_length`
  and `lag_reduced_init` only, and `make coverage` does not run it.
