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
               |headers  |end records   ^ discards          ^ heads
               v         v              |                   |
        +-------------+  +--------+  +--------------+       |
        | forwarding  |->| commit |->| queue manager|-------+
        | VLAN, FDB,  |  +--------+  | 9 x 8 queues |
        | mcast, trap |              +--------------+
        +-------------+
  AXI4-Lite --> management (registers, tables, counters) --> time counter
```

## Features

To be filled in as units land.

## Running the checks

The test command, which CI runs through `.ci/run`, is:

```
make lint elab test
```

`make lint` runs Verilator `-Wall` and slang on the full-size and reduced
builds, `make elab` has Yosys read the whole design and check for latches,
loops and bad drivers, and `make test` builds and runs every unit testbench and
top-level test with assertions on and random initial state.

## Measured results

To be filled in from `make test`.

## Known issues

To be filled in.
