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
   * - reconfig, reconfig_streams (zone 1, backbone 1)
     - Every failure left is a stream gate that reads PENDING 380 to 2,600
       cycles after a time step moved the schedule time past its pending
       change time. Section 8.8 recomputes such a change from the time
       after the step, and the RTL does so, but the testbench takes the new
       change time only after the realignment has ended and checks the old
       one meanwhile. No frame is lost, duplicated or mixed between two
       sets in these runs.
   * - make reconfig (zone 1, backbone 2, 1,000 commits)
     - Both runs complete all 1,001 commits with no assertion and no mixed
       copy, and fail on the PENDING checks after steps above. The backbone
       run also counts 40 gate change errors, 8 close overruns, 5 early
       first beats and 115 time-to-close errors against the port gate
       model, and the zone run 1 gate change error, not traced (the model
       does not apply the rule of 8.8 for a backward step before the base).
       The last change, which realigns gates with a pending change first,
       was run in the psfp unit tests only.
   * - psfp pending_commits (unit, 2)
     - Frame 52 is dropped as METER where the model passes it green. Meter
       2 was made valid by a commit of 24 writes, and its last update time
       is the time at which the write was applied (section 6.4), 50 ns
       after the time the model takes when the commit token is sent. The
       model therefore credits 50 ns more of CIR (174,678,050 units) when
       the first frame newer than that time arrives, and frame 52 falls
       inside that margin. The model needs the time range of the write,
       which it does not keep yet.
   * - gate_step (both, 1)
     - All gate checks pass. After a step that borrows a second (-300,531 ns
       at 2 s + 131,886 ns), every ingress timestamp reaching the CPU is
       1,709,551,614 ns ahead of the model (modulo 4 s), while SCHED_LO
       reads right. sdr_time run alone with the same two steps gives the
       right PTP time (1 s + 999,700,520 ns), so the fault is in the stamp
       path or in the testbench. Not traced further.
   * - reset_core (backbone, 3)
     - Frame 218 (port 2 to a station on port 3) leaves port 1 after the
       core reset, so the switch flooded it while the model expected its
       learned port. The failure first appears with the six-cycle sdr_frer
       pipeline (found by building the merges before and after it), which
       does not touch the destination of a frame without a stream. A
       timing edge of the reference model around the core reset is
       suspected and not traced.
   * - gate_dense_list (zone, 1)
     - One 1,518-byte class 0 frame of 120 never leaves port 8 (port 10 to
       port 8). The backbone build passes.
   * - gate_express_window (zone, 1)
     - Port 9 takes 56 to 73 cycles to the first express beat in 5 of 10
       openings, against 55 (the minimum fragment plus 16 cycles). The
       close search of sdr_gcl reports a class close only about one
       longest frame ahead, and the express guard of sdr_sched then waits
       for the preemptable frame in flight. The backbone build passes.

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
   * - Reconfiguration of stream gates under traffic
     - The unit tests pending_commits, pending_step and long_step see
       PENDING fall 66 to 188 ns after the change time. The random-commit
       tests still fail on the checks after steps (section 1).
   * - Latency split of the stream branch (6 + 8 + 6 cycles)
     - sdr_psfp takes 8 cycles (psfp latency, ``make test``) and sdr_frer 6
       (checked by its assertion a_latency). sdr_streamid takes 6 to 9 and
       was not measured again. The total is 47 cycles in both builds
       against 64 (latency, ``make test``).
   * - Register read within 64 cycles
     - List words of sdr_gcl wait for the 512-write clear after a core
       reset, and sdr_frer and sdr_fdb hold host reads while a commit
       applies its entries, so such reads can take longer.
   * - Area and clock, per unit
     - Each unit was synthesized alone as top with the zone configuration
       (``make synth SYN_TOP=<unit>``, before placement, slow corner). The
       results are listed in the table below.
   * - Area: the zone build below 600,000 cells, sdr_ingress and sdr_egress
       below 100,000, sdr_regs below 40,000
     - Missed. The units alone add up to about 1.9 million standard cells.
       sdr_gcl (about 43,000 cells per engine, ten engines), sdr_sched
       (about 38,500 per MAC port, half of it the shapers with a multiplier
       per class) and sdr_ingress (178,559) are the largest.
   * - Clock of 575 MHz
     - Missed in sdr_gcl (-601 ps per engine before the last timing fix,
       which was not synthesized), sdr_ingress (-332 ps before its last
       timing fix, not synthesized) and sdr_sched (-256 ps per port, the
       idle slope input through the growth multiplier). The complete zone
       build has not been timed: a run of an earlier tree was still in
       technology mapping after two hours.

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
     - 178,559
     - 0
     - -331.9
     - max_len_q (fanout of 101) through the express and preemptable cell
       decisions to the port slack. The two-stage port count that followed
       was not synthesized.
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
     - 193,990
     - 35
     - 86.8
     - meter commit index to the staging FIFO write pointer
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
     - 42,829
     - 4
     - -601
     - oper bank register to the hold borrow register, fixed afterwards
       and not synthesized again
   * - sdr_sched_port
     - 38,524
     - 0
     - -256
     - port_cfg_i (idle slope, under the unit run's input delay) through
       the 24 x 8 growth multiply to the shaper increment
   * - sdr_egress
     - 172,955
     - 0
     - 587.3
     - now_i to the timestamp register (earlier tree)
   * - sdr_regs
     - 105,516
     - 9
     - 337.7
     - psfp_stage_ready_i to fdb_stage_valid_o (earlier tree)

3 Features and checks not complete
==================================

The items below are specified or required but not complete.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Coverage
     - ``make coverage`` has not run to its end: its zone testbench build,
       compiled with coverage, took longer than the time available. The unit
       testbenches alone reach 91.0% of the lines and 95.6% of the branches
       of the files they cover, and 13 files are reached only by the zone
       testbench, so the 90% target of the requirements is not shown. The
       target is not part of CI.
   * - Formal proofs
     - ``make formal`` proves sdr_fifo, sdr_stage_fifo and the cell
       allocator at small sizes. No proof covers the queue manager, the
       frame order of a port or the recovery history, and the bound on a
       commit of sdr_table_mode depends on its environment, so it is not
       proved.
   * - Layout and gate-level test from X
     - Not run. ``make pnr`` is not written.
   * - Top-level stream tests
     - The cancel of a stream gate change is not exercised at the top level.
       A frame whose meter colour or gate state changes within 16 ns of its
       last beat is allowed either gate state, but only the nominal colour,
       and the counters take the difference as slack. Numbered frames are
       spaced 300 cycles apart, so no test lets copies of one number arrive
       on two ports in the same few cycles.
   * - Random commits under full traffic
     - Every kind of configuration is committed. Meters are always open,
       all red or wide enough for any port, stream gate lists hold one
       state over a cycle, port gate entries close at most four classes
       and use no hold, and recovery remaps and match recovery are not
       changed while frames are in flight.
   * - Invariants as concurrent assertions
     - Free plus used cells equal 8,192 is an assertion in sdr_buf and a
       proof of ``make formal``. The exactly-once rule and "no sequence
       number passes recovery twice" are checked by the scoreboard and the
       sdr_frer unit testbench, not by RTL assertions.
   * - Mutant M30
     - Not run. It turns a range guard on the source port number of
       sdr_fdb (port below 11) into port at most 11. No build produces port
       11, so no test can catch it, and it is equivalent only in context,
       which an equivalence check of the module alone cannot show. The two
       waivers that the mutant rules allow are taken by M08 and M14.
   * - Mutants M32, M39 and M40
     - Not run: no test catches them and no equivalence proof was made. M32
       (a walker flag of sdr_gcl reset to 1) is equivalent in context,
       because every path from reset to its only reader passes a restart
       that clears it. M39 (a hold event of sdr_gcl known one cycle early)
       survives every gcl unit test and the top-level gate tests. M40 (the
       credit clip of a shaper above about 2^32 units) delays a dispatch by
       less than one byte time and needs a unit check of the credit value.

4 Weaknesses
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
       about 14 cycles then (not simulated). sdr_gcl_port.sv is about 1,250
       lines, over the 600-line guide.
   * - sdr_sched
     - A dispatch whose frame time is not known yet waits 11 cycles, others
       6. Shaper growth is applied two cycles late, so about one cycle of
       growth is lost per dispatch. With two long preemptable frames in
       flight the express guard can hold an express frame past the
       minimum fragment plus 16 cycles.
   * - sdr_psfp
     - Advancing one gate record costs about 22 cycles, so 256 gates at
       the 10,000 ns minimum interval nearly fill the walker, and during a
       realignment gates below about 15 us can run out of records (frames
       dropped as GATE_REALIGN). One shared change-time unit serves all
       stream gates at about 132 cycles each. Takeovers and admin refills
       run one gate at a time, a refill taking about 4 cycles per written
       entry, so by a count of cycles (not simulated) only about three
       gates with 64-entry lists, or some 20 with short lists, that change
       at the same time all leave PENDING within the 1,024 cycles of 8.7.
       A host filter read holds the descriptor input for one cycle.
       sdr_psfp_gwalk.sv (1,431 lines), sdr_psfp_meter.sv (839) and
       sdr_psfp.sv (684) are longer than the 600-line guide.
   * - sdr_frer
     - The recovery state is kept twice (two mirror banks). A map write
       costs up to 10 commit cycles. The scan pauses while more than eight
       counter events wait, which can stretch the 3.6 us scan bound after a
       commit hold (6.6 states it), and it skips a function that a frame is
       working on. The pipeline model leaves out the map, the generators,
       host reads and the event queue.
   * - sdr_streamid
     - Each 71-bit way takes a whole 256-bit macro. A commit always passes
       a drain state, so a full 64-entry commit holds descriptors for
       about 69 cycles, a little over the 64 of the descriptor age budget.
   * - sdr_buf
     - Free queue entries come back at one every two cycles. The cell
       allocator takes its size from the package constant, not from the
       configuration. Address and write data fan out to 64 macros without
       buffering.
   * - sdr_fdb
     - A commit applies one staged entry every two cycles, so 64 entries
       hold descriptors for about 136 cycles.
   * - sdr_ingress
     - A 1 GbE context starts its next frame only when the ended one has
       left for the descriptor arbiter, which the gap and the beat FIFO
       cover at line rate but not for frames offered faster. With one cell
       of INGRESS_LIMIT left, the preemptable context waits a cycle while
       the express context asks for a cell.
   * - sdr_regs
     - The ingress counter lane back-pressure is a ready output of the
       counter bank wired straight to sdr_ingress.
   * - Reference model
     - Learning order between ports whose frames finish together is free by
       the specification, so tests keep such races out of the stimulus
       instead of modelling both orders.
