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
   * - make reconfig (zone 1, 1,000 commits)
     - Runs all 1,001 commits with 15,861 frames checked and drains, and
       fails on one counter: SDR_DROP_GATE_REALIGN of port 8 reads 9 where
       the model expects 10 (cycle 1,763,346). This stream gate count is
       not traced. The run was made with the port gate engine one fix
       before this tree (gcl hold_stretch) and without the stream gate
       takeover unit of sdr_psfp, and was not repeated on this tree. The
       earlier drain failure of port 8, a preemptable frame held to the end
       of the test, came from a hold that a new list without set-and-release
       entries kept after it took over, and is fixed (gcl hold_takeover).
   * - make reconfig (backbone 1 and 2, 1,000 commits), not run on this
       tree
     - Seed 1 passes all 1,001 commits with 20,213 frames checked, 13,737
       of them against the port gate model, on a tree with the port gate
       fixes of this tree but not the commit changes of sdr_streamid, sdr_fdb
       and sdr_frer. Its earlier gate_o errors (ff where the list gives 0a
       and 39) were in the port gate model, which files the exemption of a
       stretched boundary under the cycle in which the same schedule time
       occurred before a backward step. That model fault is not fixed. The
       earlier preemptable fragment 159 ns past a change time did not
       repeat and was not traced, and the express check of sdr_sched is
       the likely place. Seed 2 passes all 1,001 commits with 20,404 frames
       checked on a tree with the commit changes but not the port gate
       fixes. Its earlier failure, a 68-byte frame on port 2 outside its
       destination set, came from the random-commit model: after a backward
       step to before a stream gate's takeover, it used the list from
       before the takeover for a gate with another bank pending, where 6.3
       keeps the list in force (directed test stream_gate_step_back). The
       model is fixed. No unit corrupted the destination set.
   * - reconfig with +fixed_stream_gates (backbone, seed 3, 1,000 commits)
     - Runs all 1,001 commits with 18,519 frames checked and no mixed copy,
       and fails on one hold_req_o error of port 0 at cycle 1,389,147, where
       the output rises at schedule time 5,002,485,541 ns and the port gate
       model finds no entry that programs a hold. The list in force (base
       5,002,401,716 ns, cycle 14,028 ns, entry 0 set-and-hold, hold
       advance 343 ns) puts a hold exactly there, and a step of +11,099 ns
       was written in that cycle, so the model's handling of a step that
       meets a hold event is the likely cause. It was not confirmed, and
       the run was made without the port gate fixes of this tree. Seed 2
       passes all 1,001 commits with 18,973 frames checked.
   * - psfp mass_frames (1)
     - All 256 stream gates get 64-entry lists and are committed twice at
       one change time, with frames of gate 255 throughout. The test fails
       its check of the 2,048 cycles of 8.7 on the change times: the shared
       change-time unit gives the last of the 256 gates its change time
       38,303 cycles after commit done. The frames of this run all match
       the model. A change time that late can enter a record after the
       record's next edge has passed, and frames in the gap that follows
       are then dropped as GATE_REALIGN (section 5, sdr_psfp). psfp mass,
       the same test without the frames before each change and without
       this check, passes.
   * - gate_express_window (zone, 1 and 2)
     - Port 9 takes up to 73 cycles to the first express beat, against 55
       (the minimum fragment plus 16 cycles). Seed 1 fails on two openings
       (the first at 56 cycles) and seed 2 on one (59 cycles). The close
       search of sdr_gcl reports a class close only about one longest frame
       ahead, and the express guard of sdr_sched then waits for the
       preemptable frame in flight. The backbone build passes. The overrun
       hold that replaces the guard is not in this tree (section 3).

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
     - Up to 73 cycles against 55 on zone port 9 (gate_express_window,
       ``make test``). The backbone build waits at most 45 cycles.
   * - Reconfiguration under full traffic, 1,000 commits
     - Not shown: the 1,000-commit run of ``make reconfig`` fails in the
       zone build and was not repeated on this tree in either build
       (section 1). It runs one seed per build, not the three asked for.
       The short runs of ``make test`` (51 commits, two seeds) pass in both
       builds.
   * - Latency split of the stream branch (6 + 8 + 6 cycles)
     - sdr_psfp takes 8 cycles (psfp latency, ``make test``) and sdr_frer 6
       (checked by its assertion a_latency). sdr_streamid takes 6 to 9 and
       was not measured again. The total is 46 cycles in both builds
       against 64 (latency, ``make test``).
   * - Commit hold of 64 cycles in the descriptor age budget
     - sdr_fdb applies one staged entry every two cycles, because each
       write reads its set on one-port way RAMs to remove dynamic copies of
       its key. A full commit of 64 entries holds its lookup stage for 139
       to 141 cycles in both builds, depending on the lookups in flight
       and on host reads, each of which takes a read slot of the commit
       (commit_hold, ``make test``), and the
       fork in front of both branches stalls with it, so this hold takes
       the place of the 64 cycles that the budget gives stream
       identification, which now holds for 64. The age stays far below
       4,096 cycles. One entry per cycle would need the target way written
       in the cycle that reads the other three, with a second write only
       when a dynamic copy is found, which still costs two cycles per entry
       in the worst case, or two-port way RAMs, which ASAP7 offers only at
       small sizes.
   * - Register read within 64 cycles
     - Stream filter and meter reads wait for a commit in sdr_psfp, up to
       196 cycles for 64 staged meter entries, as section 11.1 of the
       specification states. Other table reads stay within the bound while
       a commit runs (commit_hold, ``make test``). A stream gate register
       read also waits behind a list word 0 write that waits for the copy
       of its admin list after a takeover, up to 542 cycles measured after
       256 gates took over at once (psfp mass, ``make test``).
   * - Area and clock, per unit
     - Each unit was synthesized alone as top with the zone configuration
       (``make synth SYN_TOP=<unit>``, before placement, slow corner). The
       results are listed in the table below.
   * - Area: the unit budgets of the architecture (zone configuration)
     - Missed by sdr_gcl (48,946 cells per engine against 15,000, ten
       engines), sdr_sched (about 30,600 per port against 15,000, 11,703 of
       it the shapers), sdr_ingress (166,863 against 120,000), sdr_psfp
       (209,767 against 160,000) and sdr_regs (69,469 against 60,000). The
       whole zone build of the tree this session started from has
       1,808,012 cells (section 2.1). In sdr_ingress a 1 GbE
       receive context takes about 5,200 cells and a 10 GbE one about
       9,570. Of the unit's 26,533 flops most carry an enable, which maps to
       an AND2 and an AO21 beside the flop. The unit's cells are listed by
       module in the table below.
       A gate engine, against its budget of 15,000, holds 6,548
       flops. Its close search takes 9,920 cells, the gate event slots
       7,889, the config change with its change-time unit 6,258, the two
       walkers 11,663 and the hold events 5,398. Most of it is 64-bit
       times that could be offsets within the cycle.
   * - Clock of 575 MHz
     - Not shown for the complete zone build. Its timing before placement
       (section 2.1) is dominated by the unbuffered net from the core reset
       synchronizer, which also reaches data pins, so its worst slack says
       nothing about the clock. Every unit synthesized alone meets it (table
       below), sdr_gcl_port since its outputs are registered.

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
     - 166,863
     - 0
     - 179.0
     - beat FIFO of a 1 GbE context (port 2) through the frame end to the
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
     - 209,767
     - 35
     - 143.4
     - realignment phase unit state to the address of the admin parameter
       RAM (through the launcher). sdr_psfp_gate takes 77,046 cells,
       sdr_psfp_meter 58,220 and the three staging FIFO slices about 17,200
       each. The unit grew by 15,777 cells with the takeover change (from
       193,990), so it is further over its budget of 160,000 cells. The
       takeover unit, the background list copy and their per-gate flags sit
       in sdr_psfp_gate, and no figure below the unit level was taken.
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
     - 48,946
     - 4
     - 31.2
     - sched_i (the schedule time of the next cycle) to the close cap
       register of the config change. Every output leaves from a register,
       and the worst hold slack at the fast corner is 28.3 ps.
   * - sdr_sched_port
     - 30,600
     - 0
     - 275.4
     - elapsed_ns_i to the hold count of a shaper (met), with the shapers
       at 11,703 cells and the express guard at 4,095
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

The cells of sdr_ingress in the same run (``make synth
SYN_TOP=sdr_ingress``) are listed below by module, summed over the
instances of the zone build. Each receive context is split into the three
modules of the first rows.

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
     - 16,282
     - write merge (11,365), release, link and count event merges
   * - sdr_ing_arb
     - 1
     - 15,358
     - descriptor arbiter
   * - sdr_ingress
     - 1
     - 4,261
     - cell counts against INGRESS_LIMIT, spare cell grants, start of
       reception
   * - total
     -
     - 166,863
     -

2.1 Whole zone build
--------------------

``make synth SYN_BUILD=zone`` was run once, on the tree this session started
from (before the changes of this tree to sdr_gcl, sdr_psfp, sdr_streamid,
sdr_fdb, sdr_frer and sdr_regs). It used hierarchical synthesis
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

The worst setup slack before placement at the slow corner is -490,564.8 ps,
on paths from the output of the core reset synchronizer (sdr_rst_ctrl) to
data pins of the host logic of sdr_gcl, whose net is not buffered before
placement. The paths behind it were not separated in this run, so the clock
of the whole build is not known. The backbone build was not synthesized.

3 Features and checks not complete
==================================

The items below are specified or required but not complete.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Top-level runs of the register shadow and the receive context split
     - On this tree the zone and backbone benches were built without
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
       was not run on this tree.
   * - Coverage
     - ``make coverage`` runs in CI over the 342 runs of the list that
       write coverage data (a known failure stopped by an assertion writes
       none). On this tree it reports 96.16% of the line points and 98.03%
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
   * - Overrun hold, park and replay of preemptable frames
     - Not in this tree. sdr_sched still holds an express frame back for the
       close of the preemptable frame in flight (the express guard), so the
       express wait target is missed (section 1), and a preemptable
       remainder held by a list hold resumes at the release whatever its
       class gate shows. A build of the overrun hold with park, abandon and
       replay in sdr_sched, sdr_buf and sdr_egress, and of the ABORTED port
       counter, passed its unit tests and the new preemption tests in the
       backbone build, but was not taken: with it the top-level tests
       egress_ts, reconfig and reconfig_streams (zone) abandoned frames
       while the MAC model still had a fragment open, an express frame at
       1 GbE waited 777 cycles behind a preemptable one, and
       gate_shared_close (zone, 1) showed a fragment ending 32.5 ns past its
       close under a close check with one cycle of slack.
   * - Close checks of the top-level testbench
     - A fragment may end up to 16 cycles plus 2 ns past its class close
       before the gate checks report it, because 8.5 lets a frame within 16
       cycles of the limit go either way, and fragments sent after a hold
       are not judged. The express wait is judged against its bound only in
       gate_express_window.
   * - Layout and gate-level test from X
     - Not run. ``make pnr`` is not written.
   * - Top-level stream tests
     - A frame whose meter colour or gate state changes within 16 ns of its
       last beat is allowed either gate state, but only the nominal colour,
       and the counters take the difference as slack. In stream_close_copies
       either copy of a pair may be the one that passes, and only that
       exactly one passes is checked.
   * - Random commits under full traffic
     - Every kind of configuration is committed. Stream gate lists hold
       several states per cycle, and port gate entries close any class and
       use set-and-hold. Three limits are kept. Meters are open, all red or
       wide enough for any port, because a frame within 16 ns of a meter
       edge may take either colour and so branches the bucket state of
       every later frame, which the model does not follow. Recovery remaps
       and match recovery are not changed while frames are in flight,
       because the model gives each frame one recovery result in its own
       order. Only the last port gate entry releases the hold, with no
       release advance, because a preempted frame resumes at the release
       whatever its class gate shows, so an earlier release overruns a
       close by the configuration and not by the core. Random stream gate
       entries carry no IPV.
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
   * - Mutant M39
     - Not run: no test catches it and it has no proof. M39 (the first
       stage of sdr_gcl_due set whenever no event loads) changes only the
       pace check of the hold walker, whose input never loads. That check
       is then known one cycle sooner with the same value, as its registers
       already hold the waiting event, so the walker takes an event a cycle
       sooner but never more than 8,192 ns ahead of it, and every hold still
       fires in its own cycle. Outputs can differ only in the end of a
       realignment, which 8.8 leaves free within 1,024 cycles, or where the
       unchanged engine would land a hold late. It is not equivalent even in
       sdr_gcl_due alone, where known_o rises one cycle sooner after
       valid_i rises without load_i (found by reasoning), so neither eqy nor
       a miter of the unit can prove it. The two waivers that the mutant
       rules allow are taken by M08 and M14. M30 and M32 are proved
       equivalent (test plan, section 5.2).

4 Regression time and CI
========================

The items below concern the time and the completeness of the CI run itself.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - CI within 30 minutes on 8 cores and well within 120 on 2
     - Missed. One run of .ci/run on a clean clone with an empty HOME took
       58 minutes 48 seconds of wall time on the 8-core development host,
       against 30, and used 17,945 s of CPU (user plus system), so a 2-core
       machine needs at least about 150 minutes, above the limit of 120.
       The builds of the ten benches take about 10 minutes, the 343 test
       runs about 23, elaboration and the proofs about 5, and the mutants
       about 20, whose long tail is the zone rows rebuilding the zone bench
       one after another in one copy.
   * - Tests that repeat
     - None was shortened. The longest tests timed (zone reset_core, 102 s
       of CPU, and lengths, 79 s) step through distinct cases rather than
       repeating one, and the test classes were left as they are.
   * - Proof time limits under load
     - The time limits of the proofs are wall time. With the host's load
       average near 40, the sdr_buf_alloc proof ran out of its 480 s and
       ``make formal`` failed (TIMEOUT), so a loaded CI host can fail the
       target without a fault in the design.
   * - Compiler cache in mutant copies
     - A mutant rebuilt in its bench's copy recompiled about half of the
       bench's C++ (24 to 115 s of CPU against 133 s for the whole sdr_buf
       bench), because a changed module moves code between the split
       output files.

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
       about 14 cycles then (not simulated). When a change time becomes
       known, the hold walker starts again at the entry in force and passes
       each entry up to the largest advance ahead in about ten cycles, so
       with short entries and a large advance a hold or release can land
       late for a few microseconds after the commit (found by reasoning,
       not simulated). From commit done until the takeover no close counts
       as a set-and-hold close, so preemptable frames near such a close
       must fit whole for that time.
   * - sdr_sched
     - A dispatch whose frame time is not known yet waits 11 cycles, others
       6. With two long preemptable frames in flight the express guard can
       hold an express frame past the minimum fragment plus 16 cycles. A
       shaped class can see its credit turn non-negative up to about 12
       cycles late, because one multiplier per port folds the growth of
       the eight classes in turn. Growth stays blocked until a charge lands
       (about 15 cycles after the dispatch), so with a time increment above
       about 4 ns a 60-byte frame at 10 GbE can end before its charge and
       the growth in between is lost. The transmission time unit scales ps
       to ns by 1049 / 2^20, so T(L_e) can come out up to 0.04 % plus 1 ns
       long, which lowers the fit limit by as much.
   * - sdr_psfp
     - Advancing one gate record costs about 22 cycles, so 256 gates at
       the 10,000 ns minimum interval nearly fill the walker, and during a
       realignment gates below about 15 us can run out of records (frames
       dropped as GATE_REALIGN). One shared change-time unit serves all
       stream gates at about 132 cycles each, so 256 gates committed
       together know their change times 35,603 to 38,303 cycles after
       commit done (psfp mass and mass_frames), against the 2,048 cycles
       of 8.7. A change time that enters a record after the record's next
       edge has passed cuts the record back to that edge until the advance
       that follows, about 25 cycles, and frames in the gap are dropped as
       GATE_REALIGN. The takeover unit reads one change time per cycle in
       the cycles the walker and the host leave the change time RAM free,
       so a round over 256 pending gates takes at least 256 cycles, and it
       takes over only gates whose change the walker has placed in the
       record. The background copy of the admin lists after a takeover
       takes about 260 cycles per 64-entry list, so a list word 0 write
       right after a mass takeover waited 542 cycles (psfp mass), and a
       stream gate register read behind it takes longer than the 64
       cycles of 11.1. The change was not put through a design review.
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
       buffering.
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
   * - sdr_ingress and the specification
     - The specification does not say when a frame refused as NO_CELL
       gives its cells back. The receive context keeps them counted against
       INGRESS_LIMIT until the frame's last beat, and preempt_rx_limit
       accepts either outcome for frames that arrive in that window.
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
       commits keeps the list from before a stream gate takeover after a
       time step when the gate has another bank pending, where the gate
       realigns with its oper list (section 6.3 of the specification). In
       backbone seed 2 of the tree before the commit hold changes, a step of
       -38,011 ns put a frame's schedule time before such a takeover, and
       the run stopped at cycle 1,232,226 on a frame that the switch passed
       and the model expected dropped. With that rule dropped in a local
       copy of the model, the same run passed all 1,001 commits with 20,456
       frames checked. The model is not changed here. stream_gate_step_back
       checks the switch in the same case against the stream model.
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
       with 4 sets, not by a miter of two copies.
   * - sdr_table_mode
     - A token that arrives in drain or commit is ignored, so its commit
       would be lost without a trace. The owners take tokens only in run
       (sdr_fdb and sdr_streamid in their token terms, sdr_psfp and
       sdr_frer through their input ready), which a_token_in_run now checks
       in simulation. Found by reasoning.
