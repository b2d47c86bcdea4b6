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
   * - gate_random (both, 1)
     - Frames on the wire past their class close: whole express frames
       that started too late and resumed preemptable fragments, 5 in the
       backbone build and 7 in the zone build, and time-to-close values
       above the real close. Not yet traced to sdr_sched, sdr_gcl or the
       set-and-hold partial fit.
   * - gate_shared_close (both, 1)
     - With preemption active, an express frame checked against its own
       later close preempts a preemptable frame that fitted its own close,
       and the preemptable remainder runs past that close (zone port 6,
       close at 341,227 ns, fragment until 344,810 ns). The specification
       does not cover this case yet. A fix is to check an express frame
       also against the close of a preemptable frame in flight.
   * - gate_express_window (both, 1)
     - The first express frame after a window opening waits up to 1,967
       cycles (zone port 9) and 1,091 cycles (backbone port 1) against the
       bound of the minimum fragment plus 16 cycles (55 cycles at 10 GbE).
       Most openings are within the bound. Not traced yet.
   * - gate_dense_list (both, 1)
     - Under 64 slots of 488 ns with class 0 open across 56, frames of
       class 0 stop leaving (240 left open on zone port 8, 515 in the
       backbone build), so the time to close reported over many entries
       falls short of the real close. The close search walks one entry in
       3 to 4 cycles, not one per cycle.
   * - gate_pending (both, 1)
     - A write of word 1 (INTERVAL) of an admin list entry returns OKAY
       while the bank is latched. Word 1 goes to the shared holding
       register (11.8), and the test expects SLVERR (BANK_LATCHED) for any
       write into a latched bank. The specification must say which.
   * - gate_step (both, 1)
     - Time-to-close values far above the close after a backward step (zone,
       135 samples), besides the errors of the gate_o timing.
   * - gate_past_base, gate_change_lead, gate_cycle_ext (both, 1)
     - Gate changes on gate_o were seen 5 to 6 cycles after the programmed
       time, against the one-cycle target. The testbench placed the start of
       the times 5 cycles early. Section 9.1 now states the cycle in which
       the times start counting, and the testbench follows it. With that
       change the tests still fail on gate_o around change times (for
       example gate_past_base, zone: gate_o reads 0xFF at 71,107 ns where the
       list gives 0xB4), which is not traced yet.
   * - gcl lists (unit, 2)
     - A time to close of 836 ns with the close 211 ns ahead (port 0,
       class 1), so the reported value is not a lower bound in that case.
   * - frer random (unit, 1 and 2)
     - The testbench model applies entries staged after the commit marker at
       that commit. 10.2 gives them to the next commit. The model must keep
       the marker position.
   * - frer stage_drop (unit, 1)
     - The testbench drives stage_drop_i with a blocking assignment after
       the clock edge, which races the sampled value, so sdr_stage_fifo's
       output stability assertion fires.

2 Targets and budgets missed
============================

The figures below miss a target of the requirements or a budget of the
architecture. Each names the make target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target or budget
     - Figure
   * - Gate timing (every change within one cycle, no transmission past a
       close)
     - Missed in the gate tests of section 1 (``make test``).
   * - Express wait behind a preemptable frame
     - Up to 1,967 cycles against 55 (gate_express_window, ``make test``).
   * - Latency split of the stream branch (6 + 8 + 6 cycles)
     - sdr_streamid 6 to 9, sdr_psfp 16 to 19 (the meter path takes 15),
       sdr_frer 10 to 13 cycles. The total latency target still holds:
       61 cycles (zone) and 60 cycles (backbone) against 64
       (latency, ``make test``).
   * - Port gate realignment within 1,024 cycles
     - 251 to 284 cycles measured with 30-entry lists; about 1,170 cycles
       estimated for 256 entries, not measured.
   * - Stream gate realignment within 32,768 cycles
     - About 132 cycles per enabled gate plus 9 per list entry walked, so
       many enabled gates with long lists exceed the bound. Not measured.
   * - Close search of one entry per cycle
     - 3 cycles per entry, 4 after a cycle wrap.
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
     - Missed. The units alone add up to about 1.94 million standard cells.
       sdr_gcl (463,777, ten engines), sdr_sched (363,999) and sdr_ingress
       (210,502) are the largest. Flop-based RAM wrappers (sdr_ram_1r1w)
       and FIFOs make up most of sdr_frer, sdr_streamid and sdr_fdb.
   * - Clock of 575 MHz
     - Missed in sdr_gcl (-833 ps), sdr_ingress (-509 ps), sdr_buf
       (-445 ps, one inverter driving the write enable of all 64 data
       macros), sdr_sched (-427 ps) and sdr_psfp (-15 ps, a path to its
       stat_o output under the unit run's output delay of 30% of the
       period). The complete zone build was not timed in this session: a
       run of an earlier tree was still in technology mapping after two
       hours. The host reset as data in the AXI4-Lite slave and the counter
       pending sums of the first attempt are gone; the ingress port cell
       count path was shortened but the unit still misses.

The unit syntheses gave the figures below (make synth SYN_TOP=<unit>, zone
configuration, worst setup slack before placement at the slow corner).

.. list-table::
   :header-rows: 1
   :widths: 16 14 8 10 52

   * - Unit
     - Standard cells
     - Macros
     - WNS (ps)
     - Worst path
   * - sdr_ingress
     - 210,502
     - 0
     - -509.1
     - max_len_q to the port cell slack (oversize check, cell decision and
       slack update in one cycle)
   * - sdr_fdb
     - 42,157
     - 8
     - 267.3
     - aging period to the age counter
   * - sdr_streamid
     - 71,526
     - 4
     - 589.1
     - stage_drop_i to stage_ready_o
   * - sdr_psfp
     - 173,069
     - 35
     - -15.1
     - stream gate walker address to stat_o
   * - sdr_frer
     - 138,204
     - 7
     - 202.5
     - now_i to the scan compare
   * - sdr_buf
     - 197,378
     - 96
     - -445.0
     - write enable register to the 64 data macros
   * - sdr_gcl
     - 463,777
     - 40
     - -833.5
     - oper bank register to the hold walker
   * - sdr_sched
     - 363,999
     - 0
     - -427.0
     - elapsed time to the shaper increment
   * - sdr_egress
     - 172,955
     - 0
     - 587.3
     - now_i to the timestamp register
   * - sdr_regs
     - 105,516
     - 9
     - 337.7
     - psfp_stage_ready_i to fdb_stage_valid_o

3 Features and checks not complete
==================================

The items below are specified or required but not complete.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Random commits under full traffic
     - The reconfig test (50 commits in ``make test``, 1,000 per build in
       ``make reconfig``) commits static FDB entries, preemptable class maps
       and stream identification entries. It does not yet commit port gate
       lists, stream gate lists, meters, or FRER functions and maps.
   * - Top-level stream tests
     - stream_psfp does not step the time, so GATE_REALIGN at the top level
       is not tested, and COUPLING, the cycle-time extension of a stream gate
       and its cancel are not exercised at the top level. A backward step
       with meters running is not tested.
   * - Recovery statistics after a commit hold
     - The independent review of the counter banks found that the catch-up
       after a commit hold can queue up to 41 recovery events. sdr_regs
       takes 64; sdr_frer still sends them through its own shorter queue and
       does not pace its scan or merge RESETS with LATENT_ERRORS.
   * - Model-checking counterexamples as tests
     - The recovery model's counterexample (a change of MATCH after a
       commit) became a rule in 6.6. It and the other directed cases drawn
       from the two models are not yet tests of the sdr_frer unit
       testbench.
   * - Coverage, formal proofs, layout, gate-level test from X
     - Not run. ``make pnr`` and the SymbiYosys proofs of the invariants are
       not written.
   * - Invariants as concurrent assertions
     - Free plus used cells equal 8,192 is an assertion in sdr_buf. The
       exactly-once rule and "no sequence number passes recovery twice" are
       checked by the scoreboard and the sdr_frer unit testbench, not by RTL
       assertions.
   * - Mutant M30
     - Not run. It turns a range guard on the source port number of
       sdr_fdb (port below 11) into port at most 11. No build produces port
       11, so no test can catch it, and it is equivalent only in context,
       which an equivalence check of the module alone cannot show. The two
       waivers that the mutant rules allow are taken by M08 and M14.
   * - Mutants M32, M36, M39, M40, M41, M43 and M45
     - Not run: no test catches them yet and no equivalence proof was made.
       M32 (a walker flag of sdr_gcl reset to 1) and M43 (a scan request of
       sdr_frer on the upper half of its initialization sweep) look
       equivalent in context. M36 and M41 (stream gate walker visits), M45
       (the stretch test of a stream gate at exactly OPER_CYCLE_EXT), M39
       (an event of sdr_gcl known one cycle early) and M40 (the credit clip
       of a shaper for very long frames at high idle slopes) need directed
       tests.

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
     - A third gate event within about 3 cycles of two others (a cut near
       both a cycle end and the change time) can land 1 to 2 cycles late. A
       cancel after the change time is known may fire an old-list event a
       few cycles late, and a hold of the new list that already fired is not
       undone. The time to close reads 0 for 12 cycles after a class opens.
       About 6,000 flops per port by count of the declarations.
   * - sdr_sched
     - A port waits 12 cycles between dispatches. The shapers and the
       partial fit add about 1,500 flops per port.
   * - sdr_psfp
     - One shared change-time unit serves all stream gates at about 140
       cycles each, so a commit that latches many gates can finish their
       change times after the lead has run out. GATE_STATUS.OPEN, IPV and
       ENTRY come from the gate record and can be one interval off.
       sdr_psfp_gwalk.sv, sdr_psfp_meter.sv and sdr_psfp_gate.sv are longer
       than the 600-line guide.
   * - sdr_frer
     - The recovery state is kept twice (two mirror banks) so that two
       read-modify-writes and the scan fit, which doubles its RAM. A map
       write costs up to 10 commit cycles, so 64 map writes hold the
       pipeline about 650 cycles. sdr_frer.sv is longer than the 600-line
       guide. The recovery model allows one commit or timeout per run and
       copies trailing by at most 2 numbers; the pipeline model runs
       individual recovery on one function and rewrites one function per
       commit.
   * - sdr_streamid
     - Each 71-bit way takes a whole 256-bit macro. A full 64-entry commit
       holds descriptors for about 68 cycles, a little over the 64 of the
       descriptor age budget.
   * - sdr_buf queue manager
     - Free queue entries come back from the free list at one every two
       cycles, because each pop reads the one-port next RAM. A verdict takes
       6 cycles to a valid queue head.
   * - sdr_fdb
     - A commit applies one staged entry every two cycles, so 64 entries
       hold descriptors for about 136 cycles.
   * - sdr_ingress
     - A frame shorter than the beat FIFO can take the first-beat time and
       CPU metadata of the frame behind it. Such a frame is always a runt
       and is dropped. Two frame ends inside the beat FIFO (frames of one or
       two beats) make the context wait with tready low.
   * - Reference model
     - Learning order between ports whose frames finish together is free by
       the specification, so tests keep such races out of the stimulus
       instead of modelling both orders.
