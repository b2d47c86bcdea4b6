# Schedar-TSN

Schedar-TSN is a store-and-forward time-sensitive Ethernet switch core in
SystemVerilog with a 512 KiB shared buffer of 8,192 cells and eight traffic
classes per port. It comes in two builds, fixed by the thin top modules
`sdr_switch_zone` (8 x 1 GbE, 2 x 10 GbE and a CPU port) and
`sdr_switch_backbone` (4 x 10 GbE and a CPU port). The target clock is
575 MHz on ASAP7.

```
                                  +--------------+  +----------+  +-----------+
                 descriptors  +-->| sdr_streamid |->| sdr_psfp |->| sdr_frer  |---+
             +-------------+  |   +--------------+  +----------+  +-----------+   |
 MAC RX ---->| sdr_ingress |--+                                                   v
 (express,   |  parse, pack|  |   +---------+                               +----------+
  preempt-   +------+------+  +-->| sdr_fdb |------------------------------>| sdr_join |
  able, CPU)        | beats       +---------+                               +----+-----+
                    v                                                            |
             +-------------+<-------------------------------------------------------+
             |   sdr_buf   |   verdicts: admission and queueing
             | cells, free |
             | list, queues|             +-----------+
             +--+-------+--+             | sdr_time  |  PTP, schedule and
      head of   |       ^ dequeue        +-----------+  monotonic time
      queue     v       |                +-----------+
             +-------------+  gates      | sdr_regs  |  AXI4-Lite, commits,
             |  sdr_sched  |<------------+ sdr_gcl   |  counters, timestamps, irq
             +-------------+             +-----------+
             +-------------+   read
 MAC TX <----| sdr_egress  |<-- beats from sdr_buf
             +-------------+
```

The specification of everything seen at the ports and registers is
`doc/interface.rst`. The microarchitecture is `doc/architecture.rst`, the
reviews of the plan are `doc/design_review.rst`, the tests are listed in
`doc/test_plan.rst`, and what does not work yet is listed in
[doc/known_issues.rst](doc/known_issues.rst). Software uses `sw/sdr_regs.h`.

## Features

The list below holds what the top-level and unit tests exercise. Where a
feature has failing tests or missed figures, the known issues name them.

- Receive on the express and preemptable interface of every MAC port and on
  the CPU port, with tuser.sof framing, C-tag and R-TAG parsing, the PTP flag,
  CPU metadata, ingress timestamps and every ingress drop reason.
- Forwarding by an 8,192-entry FDB with learning at line rate, station moves,
  aging, flooding, and static and multicast entries written through commits.
- Stream identification (1,024 hashed entries and a 32-entry overflow CAM,
  null and source identification), stream filters with maximum SDU and the
  blocked state, 256 stream gates with admin and oper lists and config
  change, and 512 two-rate three-colour meters.
- FRER: 256 sequence generators and 256 recovery functions with vector and
  match recovery, individual recovery, the reset timeout, latent error
  detection, splitting and R-TAG push, pop and rewrite.
- The 8,192-cell shared buffer with its free list, multicast reference counts,
  per-port and per-class admission thresholds and credit-based read engines.
- One gate engine per MAC port (sdr_gcl) with 256-entry admin and oper lists,
  config change with the cycle-time extension, hold and release, time to
  close, and realignment after a time step.
- Dispatch per port on an express and a preemptable side by strict priority
  and credit-based shapers within open gates, with transmission-overrun
  prevention, preemption and resumption, tag editing and padding. Express
  frames never wait for a preemptable close, and an overrun hold keeps a
  preemptable rest in the MAC until its classes are open with room for it.
  A frame of a second preemptable class is dispatched only where such a rest
  could be released, so on an unchanged list a rest goes within one cycle
  of the list unless express frames take its room, and a rest parked
  across a list change goes within two cycles of the new list. Classes of
  one side that open together are served by priority. A head frame that
  fits no window of its class is discarded and counted.
- The AXI4-Lite register file, versioned commits of every table and admin
  bank, 64-bit counters in RAM banks (port, stream filter and recovery
  function counters), egress timestamp FIFOs, interrupts and the PTP time
  base.

## Measured results

The table below lists the figures printed by the tests, with the make target
that measured them.

| Figure | zone | backbone | Target | Measured by |
|---|---|---|---|---|
| Latency, 64-byte express frame, last beat in to first beat out | 47 cycles | 47 cycles | at most 64 cycles | `make test` (latency) |
| Throughput, back-to-back minimum frames on every port | 37.81 Gb/s, no drop | 49.93 Gb/s, no drop | no drops | `make test` (throughput) |
| Throughput, mixed 64 to 1,522-byte frames on every port | 31.78 Gb/s, no drop | 49.05 Gb/s, no drop | no drops | `make test` (throughput) |
| Mixed port speeds, carried of offered, 60 to 1,518-byte frames | 34.26 of 35.41 Gb/s, no drop | 38.05 of 38.37 Gb/s, no drop | no drops | `make test` (speeds) |
| Every port at full rate, no egress oversubscribed, carried of offered, mixed 60 to 1,518-byte and minimum frames | 36.89 of 37.34 and 37.96 of 38.02 Gb/s, no drop | 50.10 of 50.06 and 49.97 of 50.03 Gb/s, no drop | no drops | `make test` (speeds_full) |
| Gate changes off their programmed cycle, transmissions past a close, early first beats | 0, 0, 0 | 0, 0, 0 | 0 | `make test` (gate tests) |
| Express wait behind a preemptable frame, beyond the wait of the same frame on an idle port | 30 cycles | 31 cycles | 55 cycles at 10 GbE | `make test` (gate_express_close) |
| Express wait behind a preemptable frame, worst port | 66 cycles (port 9) | 57 cycles (port 3) | 55 cycles at 10 GbE | `make test` (gate_express_window) |
| Hold and release events off their cycle, events in list order on every port, seeds 1 and 2 | 0 of 263,820 and 263,770 cycles checked (gate_hold_order), 0 of 227,960 (gate_short_takeover) | 0 of 104,596 and 104,616 cycles checked (gate_hold_order), 0 of 91,184 (gate_short_takeover) | 0 | `make test` (gate_hold_order, gate_short_takeover) |
| Hold and release events off their cycle across three list changes with unequal advances, seeds 1 and 2 | 0 of 1,910,620 and 1,898,790 cycles checked | 0 of 345,656 and 329,540 cycles checked | 0 | `make test` (gate_hold_change) |
| Hold and release events off their cycle around a change that puts a run of events in consecutive cycles, seeds 1 and 2 | 0 of 300,030 cycles checked on each seed | 0 of 120,012 cycles checked on each seed | 0 | `make test` (gate_hold_run) |
| Receive tready low at exactly the line rate, equal frames in phase on every port | never | never | never | `make test` (line_rate_ready) |
| Receive tready low at the line rate of minimum frames while commits run | never | never | never | `make test` (commit_fdb_rate, commit_gate_burst, commit_full_rate, commit_hold_worst) |
| Commit request to done under minimum frames at the line rate, worst | 875 cycles | 1,330 cycles | 4,096 cycles | `make test` (commit_gate_burst, commit_hold_worst) |
| Descriptor queue peak and longest fork stall, every staging FIFO full at the line rate of minimum frames | 78 of 256, 688 cycles | 106 of 256, 692 cycles | below the queue depth of 256 | `make test` (commit_hold_worst) |
| First beat after the gate opening of a waiting frame, worst checked | 64 cycles | 56 cycles | the bound of section 8.1 | `make test` (gate_random, gate_dense_list) |
| Last read of a frame to its cells back on the free list, worst | 13 cycles | 16 cycles | no bound given (known issues) | `make test` (throughput) |
| Port gate realignment after a step, 256-entry lists | unit testbench, backbone configuration | 621 cycles | 1,350 cycles up to 2 ns a cycle (section 8.8) | `make test` (gcl realign) |
| Stream gate realignment, 256 gates of 64 entries | 15,530 and 15,604 cycles | unit testbench, zone configuration | 32,768 cycles | `make test` (psfp realign) |
| Stream gate change times of 256 gates committed together, commit done to the last one known | 1,578 cycles, 1,613 with one gate cancelled in flight | unit testbench, zone configuration | 2,048 cycles | `make test` (psfp mass, mass_frames, mass_cancel) |
| Stream gate takeover of 256 gates of 64 entries at one change time, to the last PENDING clear | 318 to 469 cycles | unit testbench, zone configuration | 1,024 cycles | `make test` (psfp mass, mass_frames) |
| Stream gate record refresh, 256 gates at the 10,000 ns minimum interval changing in one cycle, change to the last record moved on | 638 cycles, 916 and 904 with frames, 1,029 and 968 across one change time of all | unit testbench, zone configuration | 2,048 cycles | `make test` (psfp min_interval, min_steady) |
| Stream gate takeover of 256 gates at one change time committed at the lead, to the last PENDING clear, and records without the new list 1,024 cycles after Tc | 354 and 286 cycles, no record | unit testbench, zone configuration | 1,024 cycles and every record | `make test` (psfp min_interval) |
| Stream gate takeover of 128 gates at change times spread over about 20 us, worst after its own change time, and the record refresh meanwhile | 97 and 110 cycles, refresh within 1,569 and 1,680 cycles | unit testbench, zone configuration | 1,024 cycles, 2,048 cycles | `make test` (psfp spread_change) |
| sdr_psfp latency and issue interval | 8 cycles, one per 4 cycles | unit testbench, zone configuration | 8 cycles | `make test` (psfp latency) |
| Random commits under full traffic, short run, seeds 1 and 2 | 51 commits each, 941 and 980 frames, passes | 51 commits each, 1,158 and 1,201 frames, passes | no loss, duplicate, corruption, reorder or mixed set | `make test` (reconfig) |

The throughput figures are the offered load of the test window, which runs
every port at line rate to a permutation of ports of the same speed. The
random-commit test rewrites FDB entries, class maps, stream identification
entries, stream filters, meters, stream gate lists, FRER maps, generators,
recovery functions and port gate lists. The express wait misses on zone
port 9 and backbone port 3 in gate_express_window (known issues).

`make reconfig` runs the random-commit test with 1,000 commits on seeds 1
to 3 in each build. Each run commits 1,001 times (the first configuration
and the 1,000 random commits). The six runs below were made with
`make reconfig JOBS=6` on this tree and took 7 minutes 23 seconds of wall
time together. Backbone seeds 1 and 2 fail on gate state checks, which a
trace put in the testbench model: a change kept pending after a step that
followed its takeover, an increment change recorded 2 cycles late, and an
express wait check that loses a takeover deleted by a later step (known
issues). They also fail on the tree before the descriptor queue, the hold
event queue and the parked rest rework.

| Build | Seed | Commits | Frames checked | Copies checked | Wall time | Result |
|---|---|---|---|---|---|---|
| zone | 1 | 1,001 | 15,705 | 15,354 | 406 s | passes |
| zone | 2 | 1,001 | 15,905 | 15,565 | 408 s | passes |
| zone | 3 | 1,001 | 15,498 | 15,168 | 399 s | passes |
| backbone | 1 | 1,001 | 20,288 | 21,504 | 228 s | fails, gate model after a step (port 2) |
| backbone | 2 | 1,001 | 20,050 | 21,293 | 221 s | fails, gate model after a step (port 1), increment change (port 3) |
| backbone | 3 | 1,001 | 20,823 | 21,906 | 223 s | passes |

Synthesis figures (`make synth`, outside CI) are in the known issues, with
the units that miss the area budget or the clock.

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make -k lint test elab formal mutants coverage
```

With `-k` every target runs to its end after another one fails, and the
command still fails. It needs Verilator 5.052, slang, Yosys 0.69 with
`read_slang`, SymbiYosys, ccache, and the ASAP7 platform of
OpenROAD-flow-scripts in `$FLOW_HOME` for the RAM macro views. `JOBS` sets the parallel jobs and defaults to the number
of cores. The targets are listed below.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` with the waivers of `lint/verilator.vlt`, and slang, on each build |
| `make test` | builds the top-level testbench of each build and the unit testbenches (sdr_buf, sdr_sched, sdr_egress, sdr_gcl, sdr_psfp, sdr_frer, counter banks, register file) once, with coverage, runs every seed of every line of `dv/tests/list.txt` from random initial state with assertions on, and ends with the line `N passed, N failed` |
| `make elab` | Yosys reads each whole build with `read_slang` and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make formal` | SymbiYosys proofs at small sizes, JOBS at a time (listed in `doc/test_plan.rst`); an undecided or timed-out proof fails |
| `make mutants` | builds each mutant of `dv/mutants/table.tsv` on a copy of the sources, one copy per testbench, and runs the test that must catch it, or its equivalence proof; prints the rows killed, proved equivalent, waived, not killed and not run, and fails on a survivor, a row not run or more than two waivers; the rows are deliberate test bugs, never part of the product |
| `make coverage` | merges the coverage files of the test runs, and reports line and branch coverage of the RTL per file and in total against 90%, and the hits of the cover points of `doc/test_plan.rst` |
| `make reconfig` | outside CI: 1,000 random commits under full traffic on seeds 1 to 3 in each build, JOBS runs at a time |
| `make model` | outside CI: the Murphi models of FRER recovery and of the sdr_frer pipeline (Debian package rumur) |
| `make synth` | outside CI: OpenROAD-flow-scripts synthesis of both builds at full size, or of one build (`SYN_BUILD=zone` or `backbone`) or one unit (`SYN_TOP=<module>`) when either is given, and a timing report before placement, given in full and by unit without the paths from the reset distribution, whose nets are unbuffered before placement |
| `make synth-timing` | outside CI: the timing report alone, on the netlist of an earlier `make synth` with the same settings |
| `make pnr` | outside CI: every layout of `syn/layouts.txt` through the flow to `finish`, PNR_JOBS at a time, the sign-off check of each, the gate-level targets `gate-reset` and `gate-test`, and the table of all layouts; fails if any layout misses or lacks a figure |
| `make pnr-<name>` | outside CI: one layout of `syn/layouts.txt`, its check and its table row |
| `make gate-reset` | outside CI: Icarus Verilog simulates the netlist of each build from X through a reset and fails on any control output that is X or Z |
| `make gate-test` | outside CI: the top-level test smoke, seed 1, on the backbone netlist in the top-level testbench built by Verilator |

A line of `dv/tests/list.txt` names a bench, a test and one or more seeds,
and each seed is one run. A line marked `known` is a listed known issue: it
runs and is reported, but does not fail the run, and a run of it that passes
is reported as `KNOWN PASSED` and counted in the summary. `make coverage`
treats a coverage figure or a cover point listed in the known issues in the
same way, and fails on any other miss.

### Synthesis and layout

Plain `make synth` synthesizes the zone build and then the backbone build at
full size in `$(BUILD)/syn`, where the flow keeps one folder per top module,
and prints the unit table and the slow-corner timing before placement of
each. A run fails when a figure cannot be read or when the slow-corner
setup slack of the data paths is negative. Paths from the reset
distribution are reported but do not fail it, because their nets are
unbuffered before placement, and the layouts time them. The second build
runs even when the first fails. `SYN_BUILD` or `SYN_TOP` on the command line
selects one run instead.

Both builds are far past 40,000 cells, so `make pnr` lays the design out unit
by unit. `syn/layouts.txt` lists the layouts, one a line, as a name, the top
module and the build configuration constant (`-` for a module without one).
Units that take the configuration struct are laid out at the reduced sizes of
`syn/sdr_layout_pkg.sv`: `SDR_CFG_LAYOUT` has one 1 GbE port, one 10 GbE port
and the CPU port, 1,024 buffer cells and smaller tables, and
`SDR_CFG_LAYOUT_ONE` has the 10 GbE port and the CPU port only. Hash sets,
handles, sequence generators and recovery functions keep their full counts,
which their units require. A unit that stays past about 40,000 cells at that
size (sdr_buf, sdr_psfp, sdr_frer, sdr_gcl, sdr_sched, sdr_regs) is laid out
by sub-module, each at the reduced size where it takes the configuration and
at full size where it does not. One gate engine and one scheduler port with
preemption stand for their copies, and walk lane 0 of the stream gates for
its seven copies. The glue logic local to a parent that is split, and the
logic of the top module outside its units, is not laid out on its own. Every
layout uses the one `syn/config.mk` and `syn/constraint.sdc`, at 1.739 ns
with the minimum and maximum port delays of the SDC, which are given against
the clock edge at the block's clock port.

Each layout starts from synthesis in `$(BUILD)/pnr`, with the earlier run of
the same name removed, and runs to `finish`. `syn/pnr_check.tcl` then loads
the final database with the OpenRCX parasitics (`6_final.spef`) and
propagated clocks, and prints the worst setup and hold slack, the TNS and the
violating endpoints at the WC and BC corners, the signal nets left without
wire, the unconstrained endpoints and unclocked registers, and every port
that lacks a minimum or a maximum delay. `scripts/pnr_report` prints one row
per layout, with the router DRC count from the detailed route metrics
(`5_2_route.json`) and the cell counts and core area from the final report
(`6_report.json`). It fails on negative slack at either corner, a DRC
violation, an unrouted net, an unconstrained endpoint or port, a flow stage
that failed, or a figure that is missing. PNR_JOBS layouts (default 2) run
at once, with JOBS / PNR_JOBS cores each, and every layout runs even when
another one fails. The flow logs are in `$(BUILD)/pnr/<name>.log` and under
`$(BUILD)/pnr/logs/asap7/<name>/base`, where `6_check.log` holds the check.

### Gate-level checks

Both targets read the netlist that `make synth` writes for each build
(`results/asap7/<top>/base/1_2_yosys.v` under the synthesis work folder) and
fail when it is missing. `make gate-reset` simulates it in Icarus Verilog with
the ASAP7 RVT cell models and `empty.v` of the platform and the RAM models of
`dv/models`, with every flop and RAM at X. The bench `dv/gate/sdr_gate_reset_tb.sv`
holds both resets low for 16 cycles with every input idle, releases them
together on a falling edge and runs 4,400 more cycles. From the fifth cycle
on it checks every receive tready, transmit tvalid, hold_req_o, irq_o and
the AXI4-Lite ready and valid outputs in every cycle, and tkeep, tlast,
tuser and the responses in cycles where their valid is 1. It also fails when
receive tready has not risen by the end. `make gate-test` builds the
top-level testbench with Verilator on the backbone netlist and the
platform's cell models in place of `rtl/`, and runs smoke on seed 1. The
probes bound into sdr_gcl, sdr_buf and sdr_switch read RTL signals that
synthesis removes, so that build leaves them out. Smoke reads none of them.

`make gate-reset-backbone` was run once, on the backbone netlist of the
tree before the split of sdr_frer and the change to the meter colour logic
(`make synth SYN_BUILD=backbone`, 57 minutes on 3 cores): it passes, with
4,412 cycles checked, 0 unknown control outputs and receive tready high 2,053
cycles after the release, at the end of the table initialization sweep. The
compile took 7 minutes and the simulation 93 minutes at 6 GB, at low
priority beside a CI run. The zone build was not synthesized on this tree, so
`gate-reset-zone` was not run, and `make gate-test` was not run.

### CI time

One run of `.ci/run` on a clean clone of this tree (before its last
documentation changes and a rewrite of the meter colour logic that Yosys
proved equal at every output) with an empty HOME took 110 minutes 18 seconds of
wall time on the 8-core development host and 30,467 s of CPU time (28,169 s
user, 1,298 s system), with the Icarus run of `make gate-reset-backbone`
beside it at low priority for most of it. `make test` gave 531 passed, 0
failed and 7 listed known failures, `make coverage` 96.84% of the line and
98.60% of the branch points of rtl/, and `make mutants` 44 killed, 4
proved equivalent, 2 waived, 0 not killed. The run passed. It misses both
targets, 30 minutes on 8 cores and a finish well within 120 minutes on 2
(known issues). The run of the tree before took 126 minutes 37 seconds and
41,790 s of CPU time beside a unit synthesis, and the landing run of that
tree 8,027 s. Where the difference between them comes from was not traced.

The CPU time of each stage was also measured one piece at a time on a tree
earlier than this one, under the load of other jobs:

| Stage | CPU (s) | Measured with |
|---|---:|---|
| lint | 31 | `make lint` |
| bench builds | 2,312 | each bench alone with an empty compiler cache: zone 725, backbone 637, the eight unit benches 950 |
| test runs | 7,109 | every test of `dv/tests/list.txt` once on seed 1, counted once per seed of its line: zone 5,065, backbone 1,794, unit benches 250 |
| elab | 61 | `make elab` |
| formal | 329 | `make formal JOBS=2` |
| coverage | about 30 | the merge of the coverage files (not timed as a target) |

The mutants, estimated there at 840 to 2,550 s, took 4,308 s in the run
above.

`dv/tests/times.txt` holds the CPU time of each test, written by
`scripts/run_tests times <build> dv/tests/list.txt` from the logs of a run,
and the runs start longest first from it. A test not in it yet counts as
60 s at top level and 10 s in a unit bench.

