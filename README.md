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
  with preemption and resumption, tag editing (VLAN strip, R-TAG push, pop
  and rewrite), padding, and the CPU port's transmit metadata. The R-TAG
  edits and the fit check against a closing gate are exercised by the unit
  testbenches of sdr_egress and sdr_sched, because the units that would
  request them at the top level are not built yet.
- The AXI4-Lite register file, commits of static FDB entries, 64-bit counters,
  interrupts and the PTP time base.

## Measured results

The table below lists the figures printed by the tests, with the make target
that measured them.

| Figure | zone | backbone | Target | Measured by |
|---|---|---|---|---|
| Latency, 64-byte express frame, last beat in to first beat out | 39 cycles | 39 cycles | at most 64 cycles | `make test` (latency) |
| Throughput, back-to-back minimum frames on every port | 37.81 Gb/s, no drop | 49.93 Gb/s, no drop | no drops | `make test` (throughput) |
| Throughput, mixed 64 to 1,522-byte frames on every port | 31.78 Gb/s, no drop | 49.05 Gb/s, no drop | no drops | `make test` (throughput) |

The throughput figures are the offered load of the test window, which runs
every port at line rate to a permutation of ports of the same speed. The
mixed-size zone figure is lower because the window ends on the tail of
maximum-length frames at 1 GbE.

Synthesis of the zone build (`make synth`, outside CI, with the memory limit
raised as the known issues say) gives a worst setup slack of -1,225 ps at
the slow corner before placement against the 575 MHz target, so the clock
target is missed today. The failing paths are listed in the known issues.

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make lint test elab mutants
```

It needs Verilator 5.052, slang, Yosys 0.69 with `read_slang`, ccache, and
the ASAP7 platform of OpenROAD-flow-scripts in `$FLOW_HOME` for the RAM macro
views. The targets are:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` with the waivers of `lint/verilator.vlt`, and slang, on each build |
| `make test` | builds the top-level testbench of each build and the unit testbenches of sdr_buf, sdr_sched and sdr_egress, runs `dv/tests/list.txt` from random initial state with assertions on, and ends with the line `N passed, N failed` |
| `make elab` | Yosys reads each whole build with `read_slang` and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make mutants` | builds each mutant of `dv/mutants/table.tsv` on a copy of the sources and runs the test that must catch it; the rows are deliberate test bugs, never part of the product |
| `make synth` | outside CI: OpenROAD-flow-scripts synthesis of one build (`SYN_BUILD=zone` or `backbone`) and a timing report before placement |

Of the 30 mutants, 27 are caught by the test named in their row, two are
waived as equivalent with their reasons, and one waits for an equivalence
proof (see the known issues). On an 8-core machine `.ci/run` took 14
minutes in a clean clone, most of it in the mutant builds.
