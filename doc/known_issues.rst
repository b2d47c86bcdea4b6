============
Known issues
============

Each entry below names a failing test, a missed target or budget, a check
that is not run, or a weakness found by a review, a probe or by reasoning,
with its reason. Tests marked ``known`` in dv/tests/list.txt run in every
``make test`` and are reported, but do not fail the run.

1 Failing tests
===============

The tests below fail today. Each failure has been traced as far as the
table says.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test (build, seed)
     - Failure and state
   * - make reconfig (backbone, 1 and 2)
     - The 1,000-commit runs fail on gate state checks, and a trace puts
       every reported error in the testbench. On seed 1 (port 2) and seed 2
       (port 1) a step came a few cycles after a takeover at Tc. The engine
       kept the takeover and held its gates closed as 8.8 gives, but the
       change time recomputed after the step equalled the one already
       read, so sdr_tb_test_reconfig kept the change pending and its model
       ran the old list from then on. The gate_o, hold_req_o and time to
       close mismatches and the class 6 fragments counted past a close on
       seed 1 follow from that. Reading GATE_STATUS.PENDING in that case
       mends it. Seed 2 also has a gate_o sample of port 3 one ns early in
       the model, because the test records an increment change 2 cycles
       after the core takes it (649 such one-ns disagreements over the
       run), and two express wait errors at the end of the run, because
       the final check looks for the takeover before an opening in spans
       that a later step has deleted. With the three model mends, seeds 1
       to 3 passed in a trace build with probes. The mends were not made,
       because they change the gate model of every gate test and there was
       no time left for another whole run. The untraced zone seed 3 sample
       of section 4 has the same increment cause.
   * - gate_rest_two_classes (zone and backbone, 1 and 2)
     - The test fails its own reach check, "no rest of a class 2 frame was
       parked", with no gate overrun (zone and backbone, seed 1; seed 2
       not run). Its class 1 window closes 950 ns after class 2, so the
       rest check of 8.5 no longer lets the class 1 frame follow the class
       2 frame. The class 1 frame goes in its window from 10,000 ns, and
       the class 2 frame, preempted by the express frame, ends inside its
       window (4,547 to 4,549 ns into the cycle on port 8 of the zone run,
       against a close at 4,700). The mixed rest that the test was written
       for no longer forms. A class 1 window of 1,150 ns after class 2 (close at 5,850
       ns) and a 600-byte express frame give it back, as sched
       rest_two_class does. The stimulus was not changed here.
   * - gate_express_window (zone, 1 and 2)
     - Port 9 takes up to 66 cycles to the first express beat, against 55
       (the minimum fragment plus 16 cycles). Seed 1 fails on two openings
       (59 and 66 cycles) and seed 2 on one (62 cycles). On the tree before
       the descriptor queue the same openings took 57, 63 and 60 cycles,
       and before the buffer port's write turn 56 and 59 of them. The
       preemptable classes of this test never close, so the overrun hold of
       sdr_sched takes no part. A probe of seed 1 counted from the opening
       19 or 22 cycles of close search, fit check and dispatch, 13 to 16
       cycles waiting for the dequeue arbiter while eleven ports open in
       the same cycle, 10 or 11 cycles from the dequeue to the first beat,
       and up to 20 cycles of the MAC finishing the preemptable fragment.
       The first beat comes within the bound of section 8.1, but port 9 is
       served late in the dequeue round robin, so the minimum fragment
       plus 16 cycles does not leave room for it. Serving the express
       requests of the 10 Gb/s ports first would change E of section 8.1.
   * - gate_express_window (backbone, 2)
     - Port 3 takes 57 cycles to the first express beat, against 55. The
       test passed on the tree before the descriptor queue with 55 cycles
       on port 3, and the waits of ports 1 and 2 also rose by 2 cycles with
       it, while port 0 fell by 1. The queue adds one cycle in front of
       classification and changes the phase of every frame, and the
       express wait of this test had no margin left on port 3. Seed 1
       passes. Not traced further.

2 Targets and budgets missed
============================

The figures below miss a target of the requirements or a budget of the
architecture. Each names the make target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target or budget
     - Figure
   * - Express wait behind a preemptable frame
     - Up to 66 cycles against 55 on zone port 9 and 57 on backbone port 3
       (gate_express_window, ``make test``).
       With 1,500-byte class 0 frames running and class 0 closing 1,300 ns
       after class 7 opens, an express frame is dispatched at most 7 cycles
       after its opening (sched express_wait, ``make test``).
   * - Latency split of the stream branch (6 + 8 + 6 cycles)
     - sdr_psfp takes 8 cycles (psfp latency, ``make test``) and sdr_frer 6
       (checked by its assertion a_latency). sdr_streamid takes 6 to 9 and
       was not measured again. The descriptor queue adds one cycle to the
       ingress stage. The total is 47 cycles in both builds against 64
       (latency, ``make test``).
   * - Register read within 64 cycles
     - Stream filter and meter reads wait for a commit in sdr_psfp, up to
       196 cycles for 64 staged meter entries, as section 11.1 of the
       specification states. Other table reads stay within the bound while
       a commit runs (commit_hold, ``make test``). A stream gate register
       read also waits behind a list word 0 write that waits for the copy
       of its admin list after a takeover, up to 604 cycles measured after
       256 gates took over at once (psfp mass, mass_frames, ``make test``).
   * - Area and clock, per unit
     - Each unit was synthesized alone as top with the zone configuration
       (``make synth SYN_TOP=<unit>``, before placement, slow corner). The
       results are listed in the table below.
   * - Area: the unit budgets of the architecture (zone configuration)
     - Missed by sdr_gcl (80,884 cells and 13 macros per engine against
       15,000 cells, ten engines), sdr_sched (44,950 per port against
       15,000, 12,004 of it the shapers and 11,018 the overrun hold),
       sdr_ingress (168,310 against 120,000), sdr_psfp (170,285 against
       160,000 in its last unit synthesis, before the
       stream gate walk lanes added 93,900 cells to sdr_psfp_gate) and
       sdr_regs (69,469 against 60,000). The
       whole zone build of an earlier tree has 1,808,012 cells
       (section 2.1). In sdr_ingress a 1 GbE
       receive context takes about 5,200 cells and a 10 GbE one about
       9,570. Of the unit's 26,533 flops most carry an enable, which maps to
       an AND2 and an AO21 beside the flop. The unit's cells are listed by
       module in the table below.
       A gate engine, against its budget of 15,000, holds 10,937
       flops. Its hold events take 22,511 cells beside the nine register
       file macros of their queue (5,398 cells with two events in flight
       on an earlier tree), the longest-window unit 15,044, the close
       search 9,161, the gate event slots 7,985, the config change with
       its change-time unit 6,647 and the two walkers 11,424. Most of the
       hold unit is its four event slots with their compares, the keep
       checks of a truncation, the take stages and the queue head, and
       most of the engine is 64-bit times that could be offsets within
       the cycle.
   * - Clock of 575 MHz
     - Missed before placement, where ``make synth`` fails on negative
       slack of the data paths. The first zone synthesis (section 2.1)
       was dominated by the unbuffered net from the core reset
       synchronizer, which also reached data pins of sdr_gcl_host, so its
       worst slack said nothing about the clock. With the reset
       distribution excluded, the zone build misses it by 2,170.8 ps in
       sdr_gcl_host (section 2.1) and the backbone build by 111.5 ps in
       sdr_gcl (section 2.2), both synthesized before the change to
       sdr_gcl_host. Every unit synthesized alone meets it (table below),
       sdr_gcl_port since its outputs are registered.
       sdr_psfp missed it by 615.7 ps in its last unit synthesis; that
       path was cut by registers afterwards and the unit was not
       synthesized again, so its clock is not shown on this tree.
       sdr_psfp_gate synthesized alone on this tree (make synth
       SYN_TOP=sdr_psfp_gate) meets it by 23.4 ps, from the gate register
       of a walk lane to the cancel flag of the change time unit. Before
       the walk lanes it met it by 3.0 ps.

The unit syntheses gave the figures below (make synth SYN_TOP=<module>, zone
configuration, worst setup slack before placement at the slow corner). The
rows for sdr_gcl_port and sdr_sched_port are one engine or one port. Rows
marked with an earlier tree were not run again after the rework of this
unit.

.. list-table::
   :header-rows: 1
   :widths: 16 14 8 10 52

   * - Unit
     - Standard cells
     - Macros
     - WNS (ps)
     - Worst path
   * - sdr_ingress
     - 168,310
     - 2
     - 246.6
     - beat FIFO read pointer of the port 8 express context to the
       released-cell count of its port
   * - sdr_fdb
     - 42,157
     - 8
     - 267.3
     - aging period to the age counter (earlier tree, before the shared
       mode sequencer)
   * - sdr_streamid
     - 71,526
     - 4
     - 589.1
     - stage_drop_i to stage_ready_o (earlier tree)
   * - sdr_psfp
     - 170,285
     - 38
     - -615.7
     - the step flag of now_i through the takeover unit, the cancel of the
       host unit and the start of the change time unit to its busy flags.
       The change time choice and the cancel were registered after this
       run to cut that path, and the unit was not synthesized again.
       sdr_psfp_gate takes 93,843 cells, of which the change time unit
       takes 19,188 (six lanes of 1,935), sdr_psfp_meter 57,692, the
       descriptor FIFO 9,228 and the staging FIFO 936 beside its three
       register file macros. Before this tree the unit had 209,767 cells,
       35 macros and 143.4 ps, with 51,565 cells in the staging FIFO
       slices, 14,029 in a descriptor FIFO of six entries and 2,627 in the
       shared change time unit.
   * - sdr_psfp_gate
     - 198,583
     - 27
     - 23.4
     - the gate register of a walk lane to the cancel flag of the change
       time unit. The eight walk lanes take 169,248 cells.
   * - sdr_frer
     - 138,204
     - 7
     - 202.5
     - now_i to the scan compare (earlier tree, before the six-cycle
       pipeline)
   * - sdr_buf
     - 198,404
     - 96
     - 157.3
     - queue manager metadata valid to the metadata macro enables
   * - sdr_gcl_port
     - 80,884
     - 13
     - 96.2
     - sched_i (the schedule time of the next cycle) to the start check of
       a hold slot in the keep check of a truncation. The hold unit takes
       22,316 cells, the window measurement 14,971 and the close search
       8,988. Trees with only the unsigned time compares or only the final
       time to close gave 81,162 cells and 24.3 ps, and 81,129 cells and
       -20.4 ps, on paths of the same kind. An earlier tree with
       signed time compares gave 80,285 cells and 37.1 ps on the same
       path. The hold event queue
       added nine register file macros and about 17,000 cells to the hold
       unit. The run before it, on an earlier tree with two hold events in
       flight, gave 53,984 cells, 4 macros and 59.7 ps.
   * - sdr_sched_port
     - 44,950
     - 0
     - 273.7
     - elapsed_ns_i to the quiet count of a shaper, with the shapers at
       12,004 cells, the overrun hold unit (sdr_sched_guard) at 11,018 with
       the rest check and the takeover release (6,044 before them) and the
       window check at 3,755. The worst path of the overrun hold runs from
       the list hold to the parked rest (285.1 ps), and the path from the
       list hold to hold_o has 628.7 ps of slack.
   * - sdr_egress
     - 93,330
     - 1
     - 441.6
     - rd_i (edit decode) to the beat slots of a 10 GbE context
   * - sdr_regs
     - 69,469
     - 18
     - 386.0
     - sid_stage_ready_i to fdb_stage_valid_o. The counter banks of up to
       64 rows and the recovery event FIFO sit on 64 x 64 register file
       macros, and the register shadow on two 256 x 32 macros. The counters
       take 34,062 cells and the register file 19,834, which was 29,598
       before host reads moved to the shadow and the port and shaper flops
       were stored inverted (79,082 cells for the unit).

The cells of sdr_ingress (``make synth SYN_TOP=sdr_ingress``) are listed
below by module, summed over the instances of the zone build. Each receive
context is split into the three modules of the first rows, whose figures
are from the run before the descriptor queue. The last run, with the queue,
reports the 21 contexts together (130,900 cells) and gives the other rows
and the total.

.. list-table::
   :header-rows: 1
   :widths: 24 12 16 48

   * - Module
     - Instances
     - Standard cells
     - Contents
   * - sdr_ing_frame
     - 21
     - 63,230
     - frame slots, parser, descriptor, release and count event, 2,513
       cells in a 1 GbE context, 4,541 in a 10 GbE one and 4,959 in the
       CPU context
   * - sdr_ing_bank
     - 21
     - 34,487
     - write banks and link queue, 1,292 cells with one bank and 2,762
       with two
   * - sdr_ing_ctx
     - 21
     - 33,245
     - beat FIFO, frame tracking and spare cell, 1,411 cells in a 1 GbE
       context and 2,266 in a 10 GbE one
   * - sdr_ing_merge
     - 4
     - 16,312
     - write merge (11,821), release, link and count event merges
   * - sdr_ing_arb
     - 1
     - 15,020
     - descriptor arbiter
   * - sdr_ing_descq
     - 1
     - 1,831
     - descriptor queue control and output register, beside its two
       256 x 256 macros
   * - sdr_ingress
     - 1
     - 4,247
     - cell counts against INGRESS_LIMIT, spare cell grants, start of
       reception
   * - total
     -
     - 168,310
     -

2.1 Whole zone build
--------------------

``make synth SYN_BUILD=zone`` was first run on an earlier tree (before the
changes of this tree to sdr_gcl, sdr_psfp, sdr_streamid, sdr_fdb, sdr_frer
and sdr_regs). It used hierarchical synthesis
(SYNTH_HIERARCHICAL = 1) and took 3 hours 22 minutes of wall time on 4 cores
at a peak of 7.5 GB. The cells of each unit are listed below against the
budgets of the architecture.

.. list-table::
   :header-rows: 1
   :widths: 30 18 10 18 24

   * - Unit
     - Standard cells
     - Macros
     - Budget
     - State
   * - sdr_buf (port, queues, admission, allocator, references, read)
     - 197,683
     - 96
     - 200,000
     - met
   * - sdr_psfp
     - 194,164
     - 35
     - 160,000
     - missed
   * - sdr_gcl (ten engines)
     - 453,213
     - 40
     - 150,000
     - missed
   * - sdr_sched (eleven ports)
     - 327,814
     - 0
     - 165,000
     - missed
   * - sdr_ingress
     - 164,368
     - 0
     - 120,000
     - missed
   * - sdr_frer
     - 138,228
     - 7
     - 140,000
     - met
   * - sdr_regs
     - 110,373
     - 9
     - 60,000
     - missed
   * - sdr_egress
     - 95,596
     - 1
     - 100,000
     - met
   * - sdr_streamid
     - 71,997
     - 4
     - 80,000
     - met
   * - sdr_fdb
     - 42,333
     - 8
     - 80,000
     - met
   * - sdr_time
     - 9,101
     - 0
     - 15,000
     - met
   * - top level (sdr_switch)
     - 2,942
     - 0
     -
     -
   * - complete zone build
     - 1,807,812
     - 200
     - 1,300,000
     - missed

The worst setup slack before placement at the slow corner was -490,564.8
ps, on paths from the output of the core reset synchronizer (sdr_rst_ctrl) to
data pins of the host logic of sdr_gcl, whose net is not buffered before
placement. The paths behind it were not separated in that run, so the clock
of the whole build is not known.

The reset reached those data pins through a fault of sdr_gcl_host. Its list
access registers (word select, list address and entry) were written in the
process with the asynchronous reset but had no reset value, so each held its
value through a reset and synthesis put the reset into its enable, 52 data
pins per gate engine. They are now loaded in a process without reset. A
synthesis of sdr_rst_ctrl, sdr_time and sdr_gcl_host under one test top,
made outside the repository, gave 52 data pins reached from the reset
synchronizer before the change and none after it.

``make synth`` now prints, beside the full report, the flops of the reset
distribution, the data pins they reach, and the slow corner setup slack
overall and by unit with the paths from those flops excluded. The flops are
found from the netlist as those whose outputs reach asynchronous reset or
set pins through logic only, which are the flops of sdr_rst_ctrl and of any
reset synchronizer. The exclusion is made in syn/timing.tcl for that report
alone, not in the constraints, because the reset nets stay unbuffered until
the reset tree is built and a delay through them has no meaning before
placement. ``make synth-timing`` repeats the report on the netlist of an
earlier ``make synth`` with the same SYN_BUILD, SYN_TOP and BUILD, without
synthesizing again.

The zone build was synthesized again on the tree before the change to
sdr_gcl_host, with this report (``make synth SYN_BUILD=zone SYN_CORES=3``).
Yosys took 2 hours at a peak of 6.1 GB and the timing report 6 minutes, for
1,806,903 standard cells and 207 macros. The reset distribution reaches 520
data pins, the list access registers of the ten sdr_gcl_host instances and
no other. With all paths the worst setup slack is -493,979.9 ps. With the
reset distribution excluded it is -2,170.8 ps (TNS -13,399 ns), on a path
from the register access address of sdr_regs through the decode of
sdr_gcl_host to the enable of the same list entry registers, with a buffer
stage of 3,170 ps in it whose cause was not traced. That enable is the one
the change replaces, so the figure needs a synthesis of this tree. The next
worst units are sdr_time (-87.8 ps, the time of day into its delayed copy)
and sdr_ingress (-44.7 ps, the beat FIFO read pointer of context 16 to the
sub-beat register of port 8). Every other unit meets the clock, sdr_psfp by
100.4 ps, the sdr_sched ports by 108.0 ps and sdr_frer by 168.8 ps.

2.2 Whole backbone build
------------------------

``make synth SYN_BUILD=backbone SYN_CORES=2`` was run once, on the tree
before the change to sdr_gcl_host, with the report above. Yosys took 1 hour
21 minutes at a peak of 3.9 GB and the timing report 6 minutes. The build
has 1,178,152 standard cells and 184 macros. The reset distribution is the
power-on synchronizer and the two domain reset flops of sdr_rst_ctrl, and
the data pins it reaches are exactly the 208 list access register pins of
the four sdr_gcl_host instances, which the change removes.

With all paths the worst setup slack at the slow corner is -253,598.7 ps,
on those reset paths. With the reset distribution excluded it is -111.5 ps
(TNS -79.0 ns), so the backbone build misses 575 MHz before placement by a
path of sdr_gcl. That path starts at the time of day of sdr_time, whose net
reaches every engine unbuffered, so its delay before placement is also
pessimistic. The worst slack of each unit is listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - Unit
     - WNS (ps)
     - Worst path
   * - sdr_gcl (four engines)
     - -111.5
     - now_o of sdr_time to the change-time capture of sdr_gcl_change (engine 0)
   * - sdr_psfp
     - 22.4
     - realign phase state to the address of the oper list macro
   * - sdr_ingress
     - 80.8
     - beat FIFO read pointer of a context to the sub-beat register of its port
   * - sdr_frer
     - 167.8
     - sequence map macro read data to the expiry flags of sdr_frer_state
   * - sdr_buf queue manager
     - 263.5
     - frame stage valid to the metadata macro address
   * - sdr_buf admission
     - 431.4
     - -
   * - sdr_sched (per port)
     - 449.7 to 543.4
     - elapsed time to the CBS quiet flags
   * - sdr_fdb
     - 493.0
     - host fence of sdr_rst_ctrl to the staging FIFO
   * - sdr_streamid
     - 531.5
     - host fence of sdr_rst_ctrl to the staging FIFO
   * - sdr_time
     - 598.5
     - -
   * - outputs
     - 688.4
     - -
   * - sdr_regs
     - 805.9
     - -
   * - sdr_buf read
     - 818.2
     - -
   * - sdr_egress
     - 829.0
     - -
   * - sdr_buf allocator
     - 890.5
     - -
   * - sdr_buf port
     - 907.5
     - -
   * - sdr_buf reference count
     - 978.9
     - -
   * - sdr_switch local logic
     - 1,104.7
     - -

2.3 Layouts
-----------

``make pnr`` was written on this tree and run for one layout only
(``make pnr-rst_ctrl``), which passes. Its other layouts were run one at a
time through the same flow settings before the full target existed, several
at once on one host with 24 GiB, and most were stopped at the end of the
session or ended by the memory limit before the sign-off check. Runs marked
with the earlier constraints took the port delays from the ideal clock edge,
before the SDC gave them against the clock at the block's registers. The
table below lists the furthest stage and figure of each, so every layout
other than rst_ctrl counts as not run to sign-off and ``make pnr`` is
expected to fail until they are. Slack figures name their corner where one
was read alone, and are otherwise the worst over both corners from the flow
report of that stage.

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - Layout
     - Cells
     - Furthest stage and figure
   * - rst_ctrl
     - 111
     - Passes (make pnr-rst_ctrl): setup WC +993.4 ps, BC +1,113.2 ps, hold
       WC +24.4 ps, BC +30.5 ps, 0 DRC, 0 unrouted nets
   * - buf_ref
     - 7,144
     - Finished, earlier constraints: setup WC +397.0 ps, BC +779.0 ps,
       hold WC +68.7 ps, BC +6.0 ps, 0 DRC, 0 unrouted nets, 50 minutes
   * - gcl_change
     - 8,533
     - Finished, earlier constraints: setup +197.9 ps, hold +20.6 ps, 0
       DRC. Not read by the sign-off check
   * - buf_alloc
     - 12,083
     - Earlier constraints. Clock tree synthesis stopped at the buffer
       limit of hold repair (RSZ-0060) with input-to-register hold at -297
       ps at WC. A run with a 10 um macro halo and smaller clock clusters
       finished with setup +219.2 ps and hold -5.9 ps, 0 DRC
   * - time
     - 9,101
     - Earlier constraints. Global route: setup +409.7 ps, hold +10.9 ps.
       Detailed route ended by the memory limit (6.4 GB, 6 violations left)
   * - egress
     - 31,590
     - Constraints of the run not recorded. Global route: setup WC +287.1
       ps, hold BC +18.5 ps, no overflow.
       Detailed route ended by the memory limit at 10.4 GB after 31 minutes
   * - join
     - small
     - Pin placement fails: 5,274 pins against 1,888 positions on a 96 um
       die edge with pins on every track, where about 253 um is needed. The
       die is sized from the cells, and no setting sizes it from the pins
   * - psfp_meter
     - 42,890
     - Earlier constraints and the meter before its colour change. Setup
       -51.6 ps after clock tree synthesis (res_drop_o) and -5.7 ps after
       global route (res_q), hold +0.1 ps. Stopped in detailed route at
       10.6 GB. The colour change of this tree raised the slack of that
       path before placement from +31.3 ps to +137.1 ps, and the meter was
       not laid out again
   * - sched_port
     - 44,636
     - Earlier constraints. Global route: setup WC +16.4 ps (list hold to
       the parked rest), hold +24.4 ps, no overflow. Stopped in detailed
       route
   * - frer_state
     - 19,928
     - Earlier constraints. Clock tree synthesis: setup +93.6 ps, 1,411
       hold endpoints repaired with 4,562 buffers. Stopped in global route
   * - frer_scan
     - 7,149
     - Earlier constraints. Clock tree synthesis: setup +6.8 ps. Stopped
       in detailed route at 374 violations
   * - fdb
     - 18,012
     - Earlier constraints. Clock tree synthesis: setup +95.3 ps, hold
       repaired with 3,124 buffers. Stopped before routing
   * - streamid
     - 35,835
     - Earlier constraints. Clock tree synthesis stopped at the buffer limit
       of hold repair: 5,029 input-to-register endpoints at -328 ps. This
       run led to the change of the port delay reference, and it was not
       run again
   * - ingress
     - about 39,400
     - Earlier constraints. Global placement: setup +85.5 ps. Stopped in
       placement
   * - buf_port
     - 34,476
     - Earlier constraints. The power grid fails (PDN-0179) with the 2 um
       macro halo of the config, where the 64 macros leave 1.1 um channels
       with no strap. With a 10 um halo it passed the power grid and was
       stopped in clock tree synthesis
   * - buf_queue
     - 37,436
     - Macro placement fails with a 10 um halo (MPL-0003, no tiling of its
       24 macros). Not run with the halo of the config
   * - buf_adm
     - 22,405
     - Earlier constraints, 10 um halo. Stopped in detailed route
   * - gcl_window
     - 14,971
     - Constraints of the run not recorded. Stopped in detailed route
   * - every other row
     -
     - Not run: buf_rd, psfp_gengine, psfp_gchange, psfp_grealign,
       psfp_gflags, psfp_gtime, psfp_ghost, psfp_grec, psfp_gtake,
       frer_commit, frer_gen, frer_out, frer_host, frer_mode, gcl_hold,
       gcl_close, gcl_gate, gcl_walk, gcl_list, gcl_seek, gcl_host,
       regs_axil, regs_file, regs_commit, regs_ts, regs_cnt

Some sub-modules miss the clock before placement when they are synthesized
alone with the port delays of the SDC (``make synth SYN_TOP=<module>``, slow
corner), on paths that run from an input port to an output port and so get
40% of the period. Their layouts are expected to miss the same way.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Module
     - WNS (ps)
     - Path
   * - sdr_gcl_hold
     - -452.1
     - oper_cycle_i to resume_pos_o
   * - sdr_gcl_gate
     - -291.7
     - sched_i through the due compare to open_o, current_o and
       resume_pos_o
   * - sdr_gcl_close
     - -54.4
     - limit_i to ttc_final_o
   * - sdr_psfp_mcolour
     - -565.2
     - inputs from registers of the meter to its outputs. It has no layout
       of its own and lies inside psfp_meter

Further points found while running them:

- Detailed route of a layout of 30,000 to 43,000 cells took over 10 GB, so
  two layouts at once (PNR_JOBS = 2) can reach the memory of a 24 GiB host.
- The macro halo of the config (2 um) is too narrow for the power grid of
  buf_port and a 10 um halo too wide for the macro placement of buf_queue.
  One halo for both was not found.
- The glue logic of a split parent is not laid out: 1,154 cells in sdr_buf
  with sdr_buf_qm, 22,918 cells and 3 macros in sdr_psfp (its own logic,
  descriptor FIFO and filter RAM), 18,036 in sdr_psfp_gate (its own logic
  and two RAMs), about 3,200 in sdr_psfp_gwalk, 5,515 in sdr_frer, 3,967 in
  each sdr_gcl_port and 2,378 in sdr_gcl, 306 in sdr_sched and about 3,400
  in sdr_regs (cells at SDR_CFG_LAYOUT or full size, from the syntheses of
  the layout runs).
- The full backbone build of the tree before the split of sdr_frer
  (``make synth SYN_BUILD=backbone``, 57 minutes on 3 cores, 2.7 GB) has
  1,441,230 standard cells and 228 macros, and misses the clock before
  placement by 346.8 ps (TNS -686.9 ns) from now_o of sdr_time, unbuffered
  before placement, to the keep check of the hold unit of gate engine 0.
  Plain ``make synth`` therefore fails on this tree. The zone build was not
  synthesized on this tree.
- The gate-level targets were written on this tree. gate-reset passes on
  the backbone netlist of the tree before the split of sdr_frer
  (``make gate-reset-backbone``, 0 unknown control outputs in 4,412 cycles).
  gate-reset on the zone netlist and gate-test were not run.

3 Features and checks not complete
==================================

The items below are specified or required but not complete.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Top-level runs of the register shadow and the receive context split
     - On the tree that added them the zone and backbone benches were built without
       coverage, and smoke, lengths, limits, preempt_rx_limit, runt_flood,
       reset_cut, throughput, cpu, reset_host, commit_reset,
       reset_commit_access and commit_hold passed on seeds 1 and 2, and
       reset_core on seeds 1 and 3, in both builds. The same zone runs
       passed on the tree before sdr_ing_ctx was split and before the port
       and shaper flops were stored inverted. The split module was also
       compared with the one before it by Yosys equivalence (equiv_simple
       and equiv_induct) for a 1 GbE, a 10 GbE and the CPU context of the
       zone configuration, and every signal was proved equal. The register
       file with the inverted flops was compared in the same way with the
       one before it, with the shadow RAMs cut out, and every output was
       proved equal except the read data of those RAMs and the timestamp
       status of a port number past the build. The rest of the test list
       was not run on that tree.
   * - Coverage
     - ``make coverage`` runs in CI over the runs of the list that
       write coverage data (a known failure stopped by an assertion writes
       none). On this tree it reports 96.67% of the line points and 98.52%
       of the branch points of rtl/, against 90%, and every cover point bin
       of the test plan is hit except cg_drop NO_QENTRY in both builds, which
       no test reaches (the 8,192 queue entries outlast the cells).
   * - Formal proofs
     - ``make formal`` proves sdr_fifo, sdr_stage_fifo, the cell allocator,
       the free queue entries, the queue manager, the reference count
       engine, the recovery decision and the mode sequencer at small sizes
       (test plan, section 5). The release of a multicast frame within a
       bound of its last copy is not proved: its task did not finish within
       900 s under abc pdr, and k-induction to depth 40 failed from an
       unreachable state, so it is not in the target. The recovery proof holds the function state in its
       harness, so the banks, the forwarding and the take-any flags of
       sdr_frer_state are checked only in simulation.
   * - Close checks of the top-level testbench
     - A fragment may end up to 16 cycles plus 2 ns past its class close
       before the gate checks report it, because 8.5 lets a frame within 16
       cycles of the limit go either way. The express wait at an opening is
       judged in every gate test against the bound of 8.1 plus TX_LATENCY
       and the minimum fragment plus 16 cycles, which exceeds the wait on
       an idle port by the slack of the 8.1 bound. An express frame that
       would not fit its close with T(124) after the end of the preemptable
       frame in flight is not judged, because 8.5 leaves open whether the
       wire-free time of the express check contains that frame. A rest that
       is parked into the next window therefore takes its opening out of the
       check. Only gate_express_close compares the wait with that of the
       same frame on an idle port, at every opening. The
       MAC merge model takes beats ahead of its wire only in
       gate_preempt_push, line_rate_ready and the three gate_rest tests. The hold checks of the gate
       model accept a hold_req_o edge one cycle after its event, and only
       gate_hold_order, gate_short_takeover, gate_hold_change and
       gate_hold_run judge the exact cycle. gate_hold_run places the cycle
       in which its 4 ns increment takes effect where the events of the
       first cycle of its first list land exactly, searched over the 64
       cycles after the write, so a delay common to every hold event is not
       seen there. gate_hold_order judges single events at the reset
       increment.
   * - Layout and gate-level test from X
     - ``make pnr`` lays the design out unit by unit, at the sizes given in
       the README (Synthesis and layout), and depends on the gate-level
       targets ``gate-reset`` and ``gate-test``. On this tree only the
       sdr_rst_ctrl layout was run with it (``make pnr-rst_ctrl``), and it
       passes. The state of the other layouts is given in section 2.3, and
       make pnr is expected to fail. The logic of the top module outside
       its units and the glue of split units are not laid out.
   * - Top-level stream tests
     - A frame whose meter colour or gate state changes within 16 ns of its
       last beat is allowed either gate state, but only the nominal colour,
       and the counters take the difference as slack. In stream_close_copies
       either copy of a pair may be the one that passes, and only that
       exactly one passes is checked. stream_gate_min_interval and
       stream_gate_spread_change place every stream in way 0 of its stream
       identification set, so of two streams whose addresses hash to one
       set the first runs without a handle and its frames go unjudged (in
       one run of the same setup 141 of 1,464 frames went unjudged).
       stream_gate_near_change places its frames with frame_at, which
       takes 1 ns of schedule time per 1,000 ps, so at 4 ns per cycle its
       frames land 2.3 times further apart and later than asked. The
       stream gate tests added with stream_gate_common_base avoid both.
   * - Random commits under full traffic
     - Every kind of configuration is committed. Stream gate lists hold
       several states per cycle with IPV, port gate entries close any class
       and use set-and-hold, meters run near the stream rate, and listener
       handles move between recovery functions, lose them, and switch
       between vector and match recovery while their frames are in flight.
       One limit is kept: only the last port gate entry releases the hold,
       with no release advance. It was set while a preempted frame resumed
       at the release whatever its class gate showed, which the overrun
       hold of 8.5 now prevents, and it was not lifted. The
       checks are weaker in three places. A frame whose IPV class is left
       open, by a gate edge within its time band or by a list change, is
       not checked for order or against the port gates unless the side it
       leaves on settles the class (figure reconfig_open_class_frames). The
       meter model learns the fate of a frame that may pass or be dropped
       from its copies, and takes a frame unsent 30,000 cycles after its
       last beat as dropped. It does not read the YELLOW counters, so a
       frame that may be green or yellow keeps both states until they
       refill to the same one, and a meter with more than 32 states gives
       either verdict until a commit makes it valid from invalid again
       (figure reconfig_meters_lost). A listener frame may pass or be a
       duplicate, so the exactly-once rule is checked per number at the end
       of the test, and a second pass is accepted when a commit that moves
       the handle lies between the two copies or either copy may have met
       the function with MATCH or without a function, within the descriptor
       age of 4,096 cycles. ``make reconfig`` passes in the zone build and
       on backbone seed 3, and fails on backbone seeds 1 and 2 on faults of
       the testbench model (section 1). On an earlier tree its zone runs of seeds 1 and 2
       failed on an express fragment of 1 GbE port 2 that ended 354 ns past
       its class close and on one gate_o sample of port 0 (69 where the list
       gives fb). Neither was traced, and the stimulus of those seeds has
       changed since, so whether their causes remain is not known.
   * - Invariants as assertions
     - Free plus used cells equal 8,192 is an assertion in sdr_buf and a
       proof of ``make formal``. Free plus used queue entries, frame order
       within a queue, the release of a multicast frame after its last copy
       and "no sequence number passes recovery twice within its history"
       are proved at small sizes for the units that hold them and are RTL
       assertions besides the scoreboard checks. The exactly-once rule from
       ingress to every destination port as a whole is not proved. Its
       per-frame and per-function parts compare the units with models kept
       in simulation only. A copy that never leaves its queue is not an
       assertion failure, and only the drain check at the end of a test
       finds it. The drop events of ingress, the stream filters and the
       join are not tied to their drops by assertions in those units.
   * - Mutant waivers
     - Two rows of the mutant table are waived, as many as the mutant rules
       allow, each with its reason in the table. M14 sets the valid field
       of the ingress event to 0, a field that sdr_ingress replaces with the
       valid of its event merge, so it is never read. Its proof was tried
       with eqy on sdr_ingress and did not finish: with the memories mapped
       to flip-flops the partition step ran past 15 minutes in the zone
       build and past 20 in the backbone build, and without, it stopped on
       FIFO bits that ``opt`` had merged with the constant. M39 sets the first
       stage of sdr_gcl_due whenever no event loads. It changes only the
       pace and lead checks of the hold walker, because the gate and hold
       slots load only when empty and become valid only after a load (found
       by reasoning). Those checks compare the entry given last and reload
       when the walker takes the next one. Under the fault they are known
       one cycle sooner, still with the value of the entry before, in a
       cycle in which the walker has no entry to give, so every hold still
       fires in its own cycle. The walker may report settled a cycle
       sooner, so a realignment may end a cycle sooner, which 8.8 leaves
       free within its bound. It is not equivalent, so no proof can show
       it, and no test taken from the specification can see it. Every gcl
       test and seed of the list passed with it on this tree.

4 Regression time and CI
========================

The items below concern the time and the completeness of the CI run itself.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - CI within 30 minutes on 8 cores and well within 120 on 2
     - Missed. One run of .ci/run on a clean clone of this tree took 110
       minutes 18 seconds on 8 cores, against 30, with a gate-level
       simulation beside it at low priority, and 30,467 s of CPU, so a
       2-core machine needs at least about 250 minutes, far above the limit
       of 120 (README, CI time). The run of the tree before took 126
       minutes 37 seconds and 41,790 s beside a unit synthesis, and one two
       trees earlier 67 minutes and 20,016 s. Where the differences come
       from was not traced. Which unit costs the most was not
       measured. On an earlier tree the mutants took 4,308 s
       of CPU, where about 2,000 had been estimated: the seven zone rows rebuild the zone bench
       one after another in one copy and form the tail of the target, and
       M05 and M33 recompile almost the whole bench. The test runs take
       about half of the CPU time. Splitting the zone rows over several
       copies, catching more rows with unit benches and shortening the
       longest zone gate tests are the next steps; none was made after
       this run.
   * - Tests that repeat
     - None was shortened. The longest runs are the zone gate tests (57 to
       151 s of CPU each), which hold a few cycles of the 1 GbE gate lists
       per phase, and reset_core and lengths, which step through distinct
       cases. The sdr_sched unit tests took 80 to 124 s each with the bench
       at -O0 and take 1 to 8 s at -O1, so the bench is now built at -O1.
   * - Proof time limits under load
     - The time limits of the proofs are wall time. With the host's load
       average near 40, the sdr_buf_alloc proof ran out of its 480 s and
       ``make formal`` failed (TIMEOUT), so a loaded CI host can fail the
       target without a fault in the design.
   * - Compiler cache in mutant copies
     - ccache was missing on the development host until installed by hand,
       and .ci/run installs it only where it is missing, so mutant builds
       timed without it rebuilt the whole bench (50 to 95 s of CPU for a
       unit bench). With the cache, three sdr_buf rows recompiled one or two
       of the 60 C++ files, 8 to 10 s of CPU each. A zone row was not timed.

5 Weaknesses
============

The weaknesses below were found by probes of the units, by reviews
or by reasoning. None of them fails a test today.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
   * - sdr_gcl
     - After a takeover the admin refill takes RAM priority over the close
       search, so the time to close stays low for about 900 ns. The close
       search restarts every 8.6 s of continuous running and reports 0 for
       about 14 cycles then (not simulated). When neither a waiting hold
       event nor the last one fired is valid at a truncation (no event
       fired since a realignment, no event of the running list fired yet,
       or the last one fired lies in a cycle that the extension stretches
       over), the hold walker replays from the entry in force at about
       five cycles per entry, so with entries near
       the 32 ns minimum, a time increment near 4 ns and an advance near
       5,000 ns the next hold or release can land late (found by
       reasoning, not simulated). A truncation empties the hold event
       queue, and the walker gives its events again at three cycles an
       entry. A truncation at a known change time leaves the whole lead
       before Tc for that, but after a cancel a run of one list within
       about 600 cycles can find the queue short and take effect late,
       with the level repeated (found by reasoning, not simulated). Runs
       of hold events take effect one per cycle at time increments up to
       about 8 ns. Above that the walker is slower than a list of 32 ns
       entries, and a run at a list change can outgrow the queue of 192
       events (found by reasoning, not simulated). A realignment ends only
       once the hold walker is 5,000 ns ahead and no hold event is due.
       After a step into the last entry of a full list of 32 ns entries,
       the walker starts behind the time by what the cycle start (134
       cycles) and the seek (263 cycles) took. At an increment of I ns it
       gains at worst (32 - 4 x I) / 3 ns a cycle, when every gate event
       costs it a list RAM cycle. A run of 157 hold events that falls due
       as it settles adds its length. The bounds of 8.8 follow from this
       (derived, about 1,310 cycles at 2 ns and 1,840 at 4 ns).
       gcl hold_run_realign measured up to 891 cycles at 4 ns a cycle
       (seeds 1 and 2). A form of it that is not kept, with such a list
       and run (one set-and-hold entry with an advance of 0 followed by 156
       set-and-release entries with 5,000 ns), measured up to 1,216 cycles
       at the reset increment, 1,285 at 2 ns and 1,647 at 4 ns.
       Every opening of a class restarts the
       close search from the entry in force, so a class that stays open
       across short entries while other classes open at their boundaries
       gets no bound from the opening to its first beat (Interface
       Specification, section 8.1). On the 10 GbE ports of gate_dense_list
       (49 ns entries, a random class opening at most boundaries) a
       1,518-byte frame waited up to 311 and 395 cycles after its opening
       in the zone build and 423 and 254 in the backbone build (make test,
       seeds 1 and 2, opening_first_beat_restarted_cycles), against 63
       cycles on the 1 GbE ports with 488 ns entries. The backbone run of
       seed 1 has no opening without such a restart, so the bound of 8.1
       is not checked there. A frame
       waiting at an opening on the takeover itself waited 543 cycles for
       the refill (gate_random, zone seed 2). A run of make reconfig (zone,
       seed 3) on a merge of the tree before this one with the sdr_sched
       and sdr_psfp changes reported one gate_o sample of port 8 that
       showed the next entry (ab) in the cycle that the gate model puts
       less than 1 ns before that entry starts. Whether the engine changed
       a cycle early or the model's time, which takes a servo increment
       change from the cycle after both TIME_INCR writes, was off by a
       fraction of a ns at that boundary was not traced.
   * - sdr_sched
     - A dispatch whose frame time is not known yet waits 11 cycles, others
       6, and while a preemptable class is recorded a preemptable dispatch
       waits for the settled rest check, at least 9 cycles after the last
       dispatch or express push. The overrun hold works from estimated wire
       ends, which can lie up to 128 ns + TX_LATENCY after the true end. A
       class leaves the record only once that end is less than T(44)
       ahead, so the class of a frame that has gone can stay recorded for
       up to 128 ns + TX_LATENCY - T(44) after it. An express frame
       dispatched meanwhile still pushes that end, and a rest parked then
       also waits for a window of that class (sched rest_gone_class). At a
       switch to another preemptable class near a close, the rest check
       holds the next frame back until the frames before it have left the
       record, which costs up to about 2 x (128 ns + TX_LATENCY) - T(44) of
       wire time (sched rest_class_switch measured a first beat up to 129
       ns after the end of the frame before at 10 GbE, seeds 1 and 2). A
       rest released in a later cycle at the point
       of the last rest check gets no more room there than that check had.
       Where its first frame was dispatched at the fit limit with no other
       class recorded, the release needs exactly the room of that dispatch,
       so a time to close of a different age at the release can keep it
       waiting for another cycle (found by reasoning, not simulated).
       Express frames dispatched just ahead of that point in every cycle
       keep a rest parked. A TX_LATENCY raised while a rest is parked can
       leave it without room on a list that does not change, and it then
       waits until a takeover or until pmac_active_i falls (found by
       reasoning, not simulated). A rest that holds frames dispatched
       before a takeover is let go once the new list shows a class too long
       for its part or, for a rest of two or more classes, once one of its
       cycles starts. It then waits until every recorded class is open,
       but where the new list never opens them together it goes at the next
       cycle start whatever its gates show, and a part too long for its
       window runs past its close (sched rest_takeover_short and
       rest_takeover_apart). No release keeps every byte inside its window
       there, because the core does not know where the older part ends, and
       discarding the rest would need an abort that section 3.5 does not
       give. The top-level gate checks do not know this exception, so a run
       that parks a rest across a takeover, as make reconfig can, may
       report it as an overrun. The cycle start mark is taken from a gate
       event of entry 0, so a realignment that restarts the walkers there
       can give one that is not at a cycle boundary (found by reasoning,
       not simulated). The rest is released whole. Releasing the older part
       alone and raising the hold before the newest frame starts was not
       built, because the MAC merge sublayer would also stop the older part
       at its next legal point. Each rest is bounded by the transmission
       times of its frames, which exceed what a cut frame still has to send
       by the part already sent. After pmac_active_i falls, a parked rest
       may go on the wire with its class closed. sched hold_no_window
       leaves a rest without a window with no takeover, and there it waits
       until pmac_active_i falls. sched rest_short_overlap also passes on
       the tree before the rest check, because the egress context of the
       unit testbench frees only once 4 beats of the class 2 frame are
       left, so the class 1 frame is not dispatched before the express
       frame and the rest holds class 2 alone. The hang of the fault case
       is therefore not reproduced by a unit test (rest_class_switch and
       the three rest_takeover tests do fail on that tree). A
       shaped class can see its credit turn non-negative up to about 12
       cycles late, because one multiplier per port folds the growth of
       the eight classes in turn. Growth stays blocked until a charge lands
       (about 15 cycles after the dispatch), so with a time increment above
       about 4 ns a 60-byte frame at 10 GbE can end before its charge and
       the growth in between is lost. The transmission time unit scales ps
       to ns by 1049 / 2^20, so T(L_e) can come out up to 0.04 % plus 1 ns
       long, which lowers the fit limit by as much.
   * - sdr_psfp
     - The stream gate walker is eight copies of a sequential walk, one
       per lane of 32 gates, not one pipeline. Each lane holds its own
       record, list position and parameter registers and three 64-bit
       adders, so the walker takes 169,248 cells against 74,623 for the
       single walk before the lanes (sdr_psfp_gate synthesized alone,
       198,583 cells against 104,683). sdr_psfp was not synthesized
       again as a unit, and its area budget is missed by that much more.
       A lane spends about 11 cycles on an ordinary advance and about 30
       on a change placed in a record, and while it places new change
       times every other visit goes to them. A run of psfp spread_change
       with four lanes, before the rule of 6.3 for intervals cut short,
       left a record 2,053 cycles after its change, so eight are built.
       A record holds three intervals, so where an interval cut short at
       a change time and the one after it last less than 11,100 ns
       together, a frame older than the cut interval can be dropped as
       GATE_REALIGN (6.3). psfp spread_change (seed 2) meets such a
       pair, an old interval cut 369 ns after it began, and the bench
       counts those checks apart, because its frames are never that old.
       The change time unit holds the reference times of four commits. A
       commit that latched a stream gate bank while all four are taken by
       commits whose gates still wait for their change times (the slot of
       the last commit counts as taken) waits in the commit engine before
       its token is requested, up to about 1,600 cycles by reasoning.
       Frames flow meanwhile, and the commit is done that much later, up
       to 862 cycles after its request in commit_gate_burst (``make
       test``). A step or a cancel drops every change time in flight, and
       those gates start again. The unit starts a gate every 6 cycles when
       the host leaves the admin parameter RAM free,
       and a host access takes that RAM, or the change time RAM at the
       write, for one cycle, so with a host access against every gate the
       last of 256 change times is known about 1,840 cycles after commit
       done (by reasoning, against 1,578 measured without host accesses in
       psfp mass_frames). The staging FIFO sits on register file macros,
       whose platform model is not simulated, so simulation checks the
       flop array in their place and the capture of the head word that
       the macro needs (as for the counter banks of sdr_regs). The
       takeover unit reads one change time per cycle in the cycles that
       the host, the change time unit and the walker leave the change
       time RAM free, so a round over 256 pending gates takes at least 256
       cycles, and it takes over only gates whose change the walker has
       placed in the record. The background copy of the admin lists after
       a takeover takes about 260 cycles per 64-entry list, so a list
       word 0 write right after a mass takeover waited up to 604 cycles
       (psfp mass, mass_frames), and a stream gate register read behind it
       takes longer than the 64 cycles of 11.1. Neither the takeover
       change, the change time unit nor the staging on register file
       macros was put through a design review.
       A host filter read holds the descriptor input for one cycle.
       sdr_psfp.sv (684 lines, 606 of logic) and sdr_psfp_meter.sv (691
       lines, 610 of logic) are a little longer than the 600-line guide.
   * - sdr_frer
     - The recovery state is kept twice (two mirror banks). A map write
       costs up to 10 commit cycles. The scan pauses while more than eight
       counter events wait, which can stretch the 3.6 us scan bound after a
       commit hold (6.6 states it), and it skips a function that a frame is
       working on. The pipeline model leaves out the map, the generators,
       host reads and the event queue.
   * - sdr_streamid
     - Each 71-bit way takes a whole 256-bit macro. A host read of the way
       that a commit is writing goes first, so a full commit holds the
       lookup stage for 64 cycles plus one for each such read.
   * - sdr_buf
     - Free queue entries come back at one every two cycles. The cell
       allocator takes its size from the package constant, not from the
       configuration. Address and write data fan out to 64 macros without
       buffering. A release reaches the free list only in a link RAM cycle
       that no link write, successor read or cache refill takes, so the
       design gives no bound from a frame's last read to its cells on the
       free list (Interface Specification, section 7). Every port at line
       rate, the longest wait measured was 4 cycles with minimum frames
       in both builds, and 12 cycles (zone) and 16 cycles (backbone) with
       mixed sizes (make test, throughput, seeds 1 and 2,
       release_wait_cycles).
   * - Commit holds
     - A commit holds the descriptors behind its token in each unit that
       applies entries, and the holds of the stream branch follow one
       another. sdr_fdb applies one staged entry every two cycles, because
       each write reads its set on one-port way RAMs to remove dynamic
       copies of its key, and a FRER map entry that moves both recoveries
       of a mapped handle costs about 11 cycles. With every staging FIFO
       full and every port at its line rate with minimum frames, the fork
       stalled for up to 688 cycles in a row (zone) and 692 (backbone), the
       descriptor queue held up to 78 and 106 descriptors of its 256, and
       the commit was done 875 and 880 cycles after its request
       (commit_hold_worst, ``make test``). A commit that follows a long
       hold waits until the backlog has drained to 4 descriptors before its
       token goes in. The one-gate commit right after that full commit was
       done up to 1,330 cycles after its request in the backbone build, and
       a single-entry commit after commit_full_rate up to 609, against
       about 35 without a backlog. By reasoning the wait stays below about
       1,900 cycles and the request to done within 4,096 cycles. Frames offered faster than the line rate
       can fill the queue, and tready then falls as the specification
       allows. The queue has no assertion that it is never full at the
       line rate. The queue and the reference slot wait were not put
       through a design review.
   * - sdr_ingress
     - A 1 GbE context has one frame slot, so its next frame starts only
       when the ended one has left for the descriptor arbiter, which the
       gap and the beat FIFO cover at line rate but not for frames offered
       faster. With one cell of INGRESS_LIMIT left, the preemptable context
       waits a cycle while the express context asks for a cell. Every
       context keeps its beat FIFO, write bank and frame slots in flops, so
       the unit stays above its area budget.
   * - sdr_regs
     - The ingress counter lane back-pressure is a ready output of the counter
       bank wired straight to sdr_ingress. The unit is 9,469 cells over its
       budget, and the counters take 34,062 of its 69,469 cells. The register
       file keeps 5,111 flops of runtime configuration, which drive the
       datapath, and takes 19,834 cells, about four per flop with the enable
       gates. The egress counters would fit the spare 128 bits of the stream
       filter rows at their rate of 0.13, but the carry and tx_pair unit
       tests drive egress events faster than a one-port bank takes them. That
       change was not made.
   * - preempt_rx_limit
     - The test accepts delivery or a drop for an express frame that starts
       while the long preemptable frame of its port holds cells within two
       of INGRESS_LIMIT, up to 64 cycles after that frame's last beat. It
       does not predict the outcome from the rule of the Interface
       Specification, section 4.3, on when an ended frame's cells stop
       counting.
   * - sdr_egress
     - The eight 1 GbE preemptable contexts share one single-port slot RAM
       at one word per cycle, each at most one word every three cycles.
       Under heavy buffer writes and contention a gap of one word time (37
       cycles) inside a frame is possible in principle and was not seen by
       the throughput and speeds tests. Frames that remove bytes take one to
       three cycles longer to their first word on those contexts. The tag
       editor is combinational and carries no assertions.
   * - Reference model
     - Learning order between ports whose frames finish together is free by
       the specification, so tests keep such races out of the stimulus
       instead of modelling both orders. The stream model of the random
       commits takes a frame that ends inside a step window and has a
       schedule time before a stream gate's takeover as meeting either the
       list before the takeover or the realigned oper list (6.3), because
       its descriptor may reach the gate before or after the gate
       realigns. Before this rule the model allowed only the old list and
       GATE_REALIGN there, and a GATE_CLOSED drop by the new list would have
       been settled against the GATE_REALIGN count (found by reasoning; the
       zone failure of seed 1 with 10 GATE_REALIGN drops expected and 9
       counted, on a tree before the stream gate takeover unit, fits it but
       was not repeated on that tree). After a step the old list of a
       pending stream gate may end at either of the two change times that
       a landing at the start or the end of the step window gives, and the
       model allows the stretch of its last entry at both. A copy whose
       class is left open moves no class to the side of a requested class
       map, so until a copy of known class leaves on the new side, the side
       check accepts both sides for that class (found by reasoning).
   * - Tests after a core reset
     - reset_core and reset_commit_access resume the ports one at a time or
       withdraw frames not yet started, because learning order between
       ports that resume together is free and the model cannot predict it.
       mcast_pool reads the spare cells from FREE_CELLS and checks the pool
       rule to within two cells. speeds_full checks only loss and the drain
       bound in its multicast and preemption phases.
   * - Formal proofs
     - The proofs run far below the real sizes: 3 queue entries and one
       port with two queues, so the queue proof has no multicast copies, a
       free-entry cache of 2 and a return FIFO of 3 against 8 and 4, a done
       FIFO of 1 and a release FIFO of 2 with at most 3 copies against 8, 4
       and 11, and histories of 1 and 4. A queue manager of 4 entries with
       its cache inside did not finish within 240 s, and a reference count
       engine with a done FIFO of 2, a release FIFO of 3 and 4 copies not
       within 400 s. The queue proof takes the behaviour of the free-entry
       cache from the sdr_buf_qfree proof and replaces the cache by free
       outputs. The mode sequencer proof rests on a model of its owner,
       whose drain and commit times are assumed. Mutant M30 is proved by
       the agreement of its line in every reachable state of an sdr_fdb
       with 4 sets, not by a miter of two copies. The miter of M08 has two
       read contexts against 21, and that of M43 four recovery functions
       against 256. The M08 miter takes its input constraints from
       assertions of sdr_buf_rd on its own inputs, as the link responses
       are produced in sdr_buf_alloc, which does not track the contexts.
   * - sdr_table_mode
     - A token that arrives in drain or commit is ignored, so its commit
       would be lost without a trace. The owners take tokens only in run
       (sdr_fdb and sdr_streamid in their token terms, sdr_psfp and
       sdr_frer through their input ready), which a_token_in_run now checks
       in simulation. Found by reasoning.
   * - sdr_sched (class map)
     - A class changes side once none of its frames is in flight, which
       is when the MAC has taken its last beat. That can be up to 264
       bytes before the frame leaves the wire, or while its rest is
       parked, so the next frame of the class, sent on the other side, can
       be preempted into or go ahead of it and a stream is reordered at a
       class map change. Waiting until the class has left the record of
       the overrun hold would mend it (found by reasoning, not simulated).
   * - sdr_sched (wire ends)
     - The estimated wire ends drift later on a busy port. Every express
       frame dispatched while a preemptable frame is recorded adds T(0),
       also when it goes between preemptable frames or behind a frame of
       fewer than 120 bytes, and every T(L_e) is rounded up, and nothing
       brings the ends back while the wire stays busy. The drift lengthens
       waits and can leave wire gaps at a class switch of long frames
       once it passes about 370 ns at 10 GbE (worked by reasoning for
       120-byte and 1,522-byte frames with one express frame per
       microsecond, not simulated). It never lets a byte pass a close.
   * - Gate model
     - cycle_of_sched can settle on the wrong pass of a schedule time that
       a backward step makes occur twice when its hint lies far from the
       answer. gate_hold_step uses a search of its own for that reason.
       The model keeps times as signed 64-bit values, so gate_base_far
       keeps its far lists out of the model and does not check the
       takeover at B. Section 8.8 does not say which level hold_req_o
       takes when a realignment ends, and gate_hold_step accepts either.
