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
- Buffer manager with 16,384 cells in eight single-port banks. Each bank
  alternates write and read slots, so a write or discard waits at most 49
  cycles and a read at most 35, urgent transmit reads go first with at most
  9 cycles of wait, and one slot serves every reader of the same cell. Each
  transmit side keeps two reads waiting at the banks at once. Read
  counts with same-address forwarding for multicast, and admission against
  per-context reserves, per-port and per-class thresholds and a headroom in
  the shared pool, so frames are refused whole under overload.
- Header arbiter that serves express contexts first and a waiting
  preemptable header after at most two express grants (waits of at most 13
  and 27 cycles, proved), and a forwarding pipeline at one header per cycle
  and a fixed 8 cycles: VLAN table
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
  multicast by reference and tail drop.
- Time and gate engine: time counter with set and atomic step, gate control
  lists of 256 entries per port and 32 per stream gate with admin and
  operational copies, swaps at cycle boundaries with roll-forward of a past
  base time, hold and release a programmable advance ahead, exact time to
  close per class, and offset steps applied to every list in one cycle. Each
  list keeps its running entry and two slots with comparators, the list
  parameters sit in shared RAMs behind one list controller, and the
  next-change arithmetic runs in five calculators shared by all lists.
- Transmission selection per port and side with strict priority, per-class
  express or preemptable status changed at frame boundaries, gates, hold of
  the preemptable side, length-aware gating, the credit-based shaper, transmit
  records and egress timestamp capture. The transmit adapter stages express
  heads, pushes, pops and rewrites C-tags, pads popped frames to 64 octets and
  recomputes the FCS.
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
planted faults of `dv/mutants`. `make synth` synthesizes the whole switch and
`make pnr UNIT=<module>` lays out one unit (`doc/timing.rst`). `make coverage`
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
| Cut-through latency, 1 to 1 Gb/s | 64 cycles | 64 cycles worst (62 with every express header at once and a broadcast being linked) | `ct_ring_free` (`ct_latency_worst`) |
| Express egress rate under a preemptable storm of 1.18 copies per cycle | 100 %, no express drops | 100.000 % on ports 0 to 3 over 52,000 cycles, no express drops | `storm_isolation` |
| Truncated frames under a 2-to-1 overload, 64 to 1,518 octets | none | 0 truncated, 615 refused whole | `overload_whole` |
| Gate accuracy, engine | first cycle at or after the time | every change exact: 20,590 port gate changes, 6,507 hold edges, 173,830 stream gate changes, 10.9 M time-to-close checks over lists of 1, 2, 256 and random lengths with 32-cycle intervals, 77 swaps and 2 steps | `tb_time_gate` (`make build/unit/tb_time_gate/Vtb_time_gate`) |
| Gate accuracy, top level | first cycle at or after the time | 1,524 hold edges, every cycle of `hold_req_o` and 988 first starts exact over lists of 1, 2, 256 and random lengths (`gate_accuracy`); 101 hold edges and 47 first starts exact across swaps (`gate_swap_past`) | `gate_accuracy`, `gate_swap_past` |

The throughput window is 200,000 cycles after warm-up, with every egress
behind a standing queue so that store-and-forward latency does not show as
idle wire (`doc/verification.rst`).

Timing after synthesis is in `doc/timing.rst`. After buffering, forwarding
(1,353 ps), commit (889 ps) and the transmit port (592 ps) meet timing on
their own after their rework, as do the queue manager (825 ps),
management (1,000 ps), stream filtering (1,277 ps) and the buffer manager
(385 ps) on the current RTL, and the receive adapter (991 ps)
did on earlier RTL (`make synth-unit`). The queue manager now takes an
accepted copy into its counts one cycle late, which took it from 712 ps short
to 825 ps of slack. The whole switch was linked by `make synth` but not
timed.

## Layout

`rtl/` holds one module per file with a `.f` list per unit and
`rtl/bj_tsn_switch.f` for the whole core. `dv/unit/` has the unit testbenches,
`dv/tb/` the top-level testbench and reference model, `dv/tests/` the tests and
the scapy-made frame files, and `dv/mutants/` the planted-fault table. The C
register header is `sw/bj_regs.h`. The documents are in `doc/`, starting with
`interface.rst` (the specification) and `design.rst`.

## Known issues

- One test fails and stays in the suite, listed with its reason in
  `dv/tests/known_failures.txt`: `start_align`, where with every port's gate
  opening at once the preemptable side of port 3 runs dry 12 cycles after its
  first beat. A trace shows all sixteen sides of the eight ports urgent at one
  bank in the same cycles, so a preemptable side waits behind every express
  read for 13 cycles against the 9-cycle bound, which holds only with one
  urgent side per port at a bank (RV2). Serving first the side whose frame
  started first moved the failure to octet 176. There the side's cell 3 read,
  which waits in the second request register on the express side's read
  stream, stays behind the express side's own urgent read. Letting that read
  take the stream moved the failure back to octet 112, on port 2, whose
  cell 2 read was granted inside its bound. By the count now in
  `doc/interface.rst` ("At a frame start"), the 13-cycle turnaround of the
  cell 2 read leaves no margin, because a row takes 5 cycles to reach the
  MAC, so the read bounds themselves are too loose at a frame start. Neither
  change is in this tree.
- `start_align` at seed 7 (not a suite seed) fails the `LagFitExact`
  assertion on port 2: the checker looks at a front entry that holds no
  frame, whose descriptor (`desc_q` in `bj_tx_stage`, not reset) holds random
  start-up values, and its 14-bit length wraps. The design is not affected,
  because only a staged entry is selected, but the checker can fail a test
  on other seeds too. It is not fixed.
- Transmit read bounds: each side keeps two reads waiting at the banks at
  once (the second on the other side's read stream), and `tb_tx_port_net`
  shows no side running dry with every urgent read granted at its 9-cycle
  bound. The bound needs the two reads of a side at different banks, which
  fails when banks run out of free cells and a frame collects several cells
  in one bank. Both read streams of a port can now be urgent at once, which
  the harness of the `bank_arbiter_urgent` proof still rules out, so the
  proof does not cover a port whose two urgent reads meet at one bank.
- Cut-through latency: the specification's stage-by-stage worst case from
  1 Gb/s in to 1 Gb/s out, with every express header arriving at once, adds
  up to 71 cycles, 7 over the target, although the worst measured case is
  62 (`ct_latency_worst`). The header arbiter now lets two express grants
  pass a waiting preemptable header before it serves one, which brings the
  proved express wait from 17 to 13 cycles and the preemptable wait from 18
  to 27 (`fwd_arbiter`). No arbiter can do much better, because the express
  headers of eight ports arriving together need eight cycles of a pipeline
  that takes one header a cycle, so the target needs a shorter path after
  the handshake.
- Express isolation at commit is strict: express contexts always go first,
  so a sustained express overload can hold preemptable frames at commit
  without bound. Express isolation under a preemptable storm also relies on
  the preemptable queues' frame thresholds, because nothing reserves
  descriptors for express copies (`storm_isolation` caps them at 256).
- Area against the plan's budget (`make synth-unit`, or `make synth` where
  marked, cells of the Yosys netlist):

  | Unit | Cells | Budget | RTL measured |
  |---|---|---|---|
  | Forwarding | 71,715 | 200,000 | after its rework |
  | Commit | 77,595 | 100,000 | after its rework |
  | Receive adapter, network port | 48,979 | 60,000 | current |
  | Queue manager | 100,070 | 120,000 | current |
  | Transmit port, network port | 135,775 | 100,000 | current, a miss after two reworks |
  | Buffer manager | 325,982 | 300,000 | current, after the row select change |
  | Stream filtering | 400,596 | 300,000 | current, after the identification rework |
  | Management | 262,234 | 200,000 | current, after the statistics rework |
  | Gate engine | 1,075,112 | 150,000 | current, a miss after two reworks |

  After one rework each, the buffer manager is 25,982 cells over its budget,
  with 161,606 cells in its own top level, which holds the row select of
  the 18 readers, and about 13,700 in each of its eight banks;
  stream filtering is 100,596 over, with 332,035 cells in stream
  identification; and management is 62,234 over, with 194,214 cells in its
  statistics block (`doc/timing.rst`). The gate engine is seven times over its budget
  after two reworks, and its Yosys run took 2,721 s of processor time against
  a target of 30 minutes: every list still holds two 64-bit slot times with
  their comparators, and every port list its eight time-to-close
  countdowns. The buffer manager's two crossbars are expected to keep it
  over its budget until writers or readers share select lanes.
- Timing: `make synth` linked the whole switch for the first time
  (5,310,233 cells), but its timing report was stopped unfinished, so no
  whole-switch WNS exists. Per-unit figures are in `doc/timing.rst`. No unit
  has been routed. `make pnr UNIT=bj_rx_adapter` went through placement,
  clock tree and global routing with 205.7 ps of setup slack at the slow
  corner, and detailed routing was stopped at 20 % for memory.
- Proofs: `make formal` proves the queue manager's answers, tail drops and
  frame counts, selection across sides, length-aware gating, the header
  arbiter's two bounds, cell ownership in the buffer manager at the formal
  size (`cell_alloc`, `cell_free` and `cell_discard`, which meet at the free
  lists) and the express bound at the transmit port for stored frames, at 4
  cycles against the required 8 (`tx_express_select`, `tx_stage` and
  `tx_express`, which meet at the express side's frame start), besides the
  earlier single-unit proofs. The express harnesses copy the few adapter
  lines that form the eligibility instead of instantiating the adapter, and
  a cut-through frame is left out because it also waits for its ingress
  lead. Queue order and no loss, multicast copies included, are proved at
  the formal size with frame thresholds of 6 or below (`queue_free` and
  `queue_order`, which meet at the free list), comparing the low 2 bits of
  each copy's tag with its other fields, and checked at full size in
  simulation (`bj_cq_assert`). Cell ownership in the receive contexts,
  commit and the queues is checked in simulation only. The gate engine's cycle-boundary rule is not proved: it
  is checked in simulation by `bj_gate_assert_cycle` in every list's walkers,
  bound into the gate testbenches and the top-level testbench, and its formal
  harness (`dv/formal/bj_fv_gate_cycle.sv`, no job yet) holds for 22 cycles
  in a bounded run without deciding. That harness found a race between a step
  and a swap in the gate list, which is fixed. Hold is proved at selection
  only.
- Coverage: `make coverage` was run in part. Its top-level build now takes
  about 10 minutes, and 45 of the 70 top-level tests and `tb_time_gate` were
  run with coverage: every unit is at 91.8 % of lines or more over those
  runs, and 124 of the 158 covergroup bins were hit (`doc/verification.rst`
  lists the empty ones). The other 25 top-level tests, among them the
  throughput tests, and 14 of the 16 unit testbenches were not run with
  coverage. A full run would take well over an hour, so CI does not run
  `make coverage`.
- Planted faults: 122 rows, none waived. Eight rows dropped earlier when
  their lines changed are back on the lines that now do their jobs, and the
  fault that M12 once ran on (the reset value of the time step request) is
  back as M130; `doc/verification.rst` lists what was moved, rewritten and
  restored. M58, waived before, is killed since the statistics pipeline's
  stale-bit fix. M47 is proved equivalent.
- Stream filtering: an identified frame whose own filter is disabled is not
  passed to a wildcard filter. A filter write takes 5 cycles. A flood on one
  meter commits at least 14 frames in 16 cycles.
- `tb_commit` passes seeds 1 to 8 with its reworked stimulus; its seed 6
  failed before on its end-of-run cut-through thresholds, which were not
  changed. `tb_mgmt`'s failure under a shifted random stream was in its
  model, which left out the first command's `TBL_ERR` when two table
  commands came back to back. It now passes `+seed=1` to `15` and `18`.
- `tb_fwd_learn` fails its check "learn fields of a new SA" with `+seed=2`,
  `8` and `9`, with and without its new aging checks. The suite's default
  stream passes, and the failure is not traced.
- The testbench's receive MAC model keeps one FIFO per side; if the
  specification's FIFO size per port means one FIFO for both sides, the
  model's check is looser than that.
- Time to close can read low in a cycle that a pending change cuts short or
  stretches, and an entry shorter than 32 cycles (after truncation by the
  cycle time) can delay the next change. Both limits are stated in
  `doc/interface.rst`. The stream gate copy-back times given there are
  worked out, not measured.
- The FDB copies on single-port macros take 162,600 um2 against 67,400 um2
  for the register-file tiles they replace (`doc/timing.rst`).
- Multicast is limited to one queued copy per cycle for the whole switch.
  Longer bursts are dropped at receive as `RX_DROP_COMMIT_FULL`.
- At 65-octet frames a transmit side needs 8 cycles a frame against a wire time
  of 8.7 at 25 Gb/s, so one more cycle in that path would break line rate.
