# Schedar-TSN

Schedar-TSN is a store-and-forward time-sensitive Ethernet switch core in
SystemVerilog with a 512 KiB shared buffer of 8,192 cells and eight traffic
classes per port. It comes in two builds, fixed by the thin top modules
`sdr_switch_zone` (8 x 1 GbE, 2 x 10 GbE and a CPU port) and
`sdr_switch_backbone` (4 x 10 GbE and a CPU port). The target clock is
575 MHz on ASAP7.

```
             +-------------+   descriptors   +------------------+
 MAC RX ---->| sdr_ingress |---------------->| stream branch    |---+
 (express,   |  parse, pack|      +--------->| (FIFO for now)   |   |
  preempt-   +------+------+      |          +------------------+   v
  able, CPU)        | beats       |          +---------+        +----------+
                    v             +--------->| sdr_fdb |------->| sdr_join |
             +-------------+                 +---------+        +----+-----+
             |   sdr_buf   |<----------------------------------------+
             | cells, free |   verdicts: admission and queueing
             | list, queues|
             +--+-------+--+
      head of   |       ^ dequeue        +-----------+
      queue     v       |                | sdr_time  |  PTP, schedule and
             +-------------+             +-----------+  monotonic time
             |  sdr_sched  |             +-----------+
             +-------------+             | sdr_regs  |  AXI4-Lite, commits,
             +-------------+   read      +-----------+  counters, irq
 MAC TX <----| sdr_egress  |<-- beats from sdr_buf
             +-------------+
```

The specification of everything seen at the ports and registers is
`doc/interface.rst`. The microarchitecture is `doc/architecture.rst`, the
review of the plan is `doc/design_review.rst`, and what does not work yet is
listed in [doc/known_issues.rst](doc/known_issues.rst). Software uses
`sw/sdr_regs.h`.

## Features that work today

The list below holds what the top-level and unit tests exercise.

- Receive on the express and preemptable interface of every MAC port and on
  the CPU port, with tuser.sof framing, C-tag and R-TAG parsing, the PTP flag,
  CPU metadata, ingress timestamps and every ingress drop reason.
- Forwarding by an 8,192-entry FDB with learning at line rate, station moves,
  aging, flooding, and static and multicast entries written through commits.
- The 8,192-cell shared buffer with its free list, multicast reference counts,
  per-port and per-class admission thresholds and credit-based read engines.
- Strict-priority dispatch per port on an express and a preemptable side,
  tag editing (VLAN strip, R-TAG push, pop and rewrite), padding, and the CPU
  port's transmit metadata.
- The AXI4-Lite register file, commits of static FDB entries, 64-bit counters,
  interrupts and the PTP time base.

## Measured results

The table below lists the figures printed by the tests, with the make target
that measured them.

| Figure | zone | backbone | Target | Measured by |
|---|---|---|---|---|
| Latency, 64-byte express frame, last beat in to first beat out | TBD | TBD | at most 64 cycles | `make test` (latency) |
| Throughput, minimum frames on every port, no drops | TBD | TBD | no drops | `make test` (throughput) |
| Throughput, mixed 64 to 1,522-byte frames, no drops | TBD | TBD | no drops | `make test` (throughput) |

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make lint test elab mutants
```

It needs Verilator 5.052, slang, Yosys 0.69 with `read_slang`, and the ASAP7
platform of OpenROAD-flow-scripts in `$FLOW_HOME` for the RAM macro views.
`make test` ends with the line `N passed, N failed`.
