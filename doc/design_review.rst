=============================
Schedar-TSN Design Review
=============================

1 Review of the plan
====================

The architecture plan was reviewed against the requirements by reviewers
who had no part in it. Each finding below is a concrete case that failed
under the plan as first written, and the plan was changed to fix it. The
findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 32 16

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A frame of 65 to 96 bytes fills three beats in two cells. The head
       cell's link was written with the second beat of the next cell, which
       a one-beat tail cell never has, so the link stayed stale. The tail was
       read from another frame's cell, and the free list ran through live
       cells. Dropped frames had no release path, so the pool drained.
     - high
     - The link RAM gets its own per-cycle arbiter. Opening any non-head cell
       writes the link of its predecessor. Every release, including drops,
       goes through a release FIFO drained in idle link cycles.
     - Top-level test lengths (every length 60 to 2,048 with every ingress drop reason, both builds); sdr_buf unit tests lengths and tail_cell; the free-plus-used invariant is a concurrent assertion in sdr_buf_alloc checked in every test.
   * - 2
     - A 60-byte broadcast from a 1 GbE port to ten ports makes ten
       decrements of one reference count word in ten cycles on a one-port
       RAM. Stale reads leaked the frame. An enqueue needed two writes to one
       RAM, and counter banks were assumed to update once per cycle.
     - high
     - Unicast frames skip the count. Multicast count updates merge in one
       read-modify-write engine with a bypass. Queue entries are split into
       next and frame RAMs with a free-entry cache. Counter banks take one
       event every two cycles behind merging FIFOs.
     - Top-level test burst (broadcast and multicast bursts of minimum frames at full rate, both builds, counters checked); sdr_buf unit test mcast_burst.
   * - 3
     - With preemption not active, the express and preemptable dispatchers
       of one port each fitted a frame before the same close and started
       together, so the second ran past the close. With preemption active,
       the express frame also waited for the preemptable fragment.
     - high
     - Both dispatchers share a wire-free time per port. Without active
       preemption one frame starts at a time. With it, the express check
       adds the preemptable side's non-preemptable remainder.
     - Top-level test gate_shared_close (express and preemptable classes closing together, preemption active on even and then odd ports, no byte on the wire past a close, both builds); preempt and backpressure; sdr_sched unit tests fit and fit_pmac.
   * - 4
     - A 1 GbE list of 64 slots of 488 ns keeps class 0 open across 56 of
       them. A 16-entry lookahead capped its time to close at 7.8 us, so a
       1,000-byte frame never fitted and its queue overflowed.
     - high
     - A close search per class walks the list one entry per cycle up to the
       longest frame time and reports the span covered as a lower bound
       until it finds the close.
     - Top-level test gate_dense_list (64 slots of 488 ns, class 0 open across 56, 1,518-byte frames at 70% of line rate, no drop, both builds); sdr_gcl unit test dense.
   * - 5
     - A commit with 300 staged entries held descriptors for about 520 ns.
       A frame received inside its stream gate window met the gate closed,
       although both configurations pass it, and meters at exactly CIR
       turned frames red after the hold.
     - high
     - Stream gates and meters are evaluated at the frame's own reception
       time. Gate records keep the previous state, and the descriptor age
       at the gate is bounded below the minimum stream gate interval.
     - sdr_psfp unit testbench (psfp all, seeds 1 to 3: meters at rx_mono and gate records at rx_sched across commits); top-level tests stream_psfp and stream_commit_edges (commits of 64 staged entries in stream identification and PSFP every few microseconds, frames 300 ns inside and outside every stream gate edge, and a stream at exactly CIR, both builds).
   * - 6
     - A new list closes an always-open class at the first boundary after a
       short lead. A 1,522-byte frame dispatched under the old list ran about
       10 us past the new close, and the hold for the new express window
       came late.
     - high
     - The config-change lead covers the longest frame at the slowest port,
       the dispatch latency, the hold advance and the computation. From the
       commit on, the time to close on a changing port is capped at the
       change time.
     - Top-level tests gate_change_lead (1,518-byte frames in flight when a new list closes their class at the change time) and gate_past_base (a past base whose boundary falls on the commit), both builds; sdr_gcl unit test change.
   * - 7
     - The host stages new entries while a commit drains unit by unit. The
       FRER unit took a map entry meant for the next commit after stream
       identification had finished, so frames saw a mix of two commits. A
       half-written admin list went live.
     - high
     - Every commit pushes a marker into each staging FIFO and latches the
       written admin banks. A write to a latched bank returns SLVERR.
     - Top-level tests commit_drain (host writes to the FDB while a commit drains under traffic) and reconfig (random commits under full traffic), both builds; gate_pending (SLVERR on a latched admin bank and cancel); sdr_gcl unit test cancel; sdr_frer unit test commit.
   * - 8
     - A host reset cleared the staged entries of a commit halfway through
       stream identification, while the version still incremented, so a
       half-applied commit stayed live. A core reset left other units'
       staged entries for a later, unrelated commit.
     - high
     - A requested commit owns its entries in the core domain and completes
       or aborts whole. A host reset clears only entries behind the last
       marker. A core reset flushes all staging and reports the abort.
     - Top-level tests commit_reset, reset_host and reset_core (each reset alone in mid-commit and mid-traffic, then a commit and an access in the first cycle after it, both builds).
   * - 9
     - A commit maps a new stream numbered from 0 onto a recovery function
       at sequence 40,000. With the history kept, every frame of the new
       stream was rogue until the reset timeout.
     - medium
     - The plan reset functions whose mapped handles change. The second
       review (case 1 below) replaced that rule: only a function that had no
       mapped handle before the commit starts with take-any, and software
       moves a stream to a fresh function by unmapping it in one commit and
       mapping it in a later one.
     - sdr_frer unit test commit, the recovery model of make model (second review, case 1), and top-level test stream_recovery (a new stream mapped onto a function at 40,000 is rogue, and moved to a function never mapped before it takes any number, both builds).
   * - 10
     - A time step of -300 us with a stream gate at phase 100 us of a 1 ms
       cycle. The gate record said open until its next change, so frames
       passed a gate that should be closed, and realigning all 256 gates
       took about 170 us.
     - medium
     - A step marks every stream gate record stale, and frames that meet a
       stale gate are dropped and counted as gate-realigning. All gates
       realign within 32,768 cycles (57 us).
     - Port gates: top-level test gate_step (steps backward and forward while lists run, both builds) and sdr_gcl unit test step. Stream gates: sdr_psfp unit testbench (a backward step on a running gate) and top-level tests stream_gate_step (a step of -300 us at phase 100 us of a 1 ms cycle, then one of +250 us, with the realignment time read from STATUS.STREAM_REALIGN against 32,768 cycles) and stream_drops (GATE_REALIGN drops after a step), both builds.
   * - 11
     - Ten zone ports start express frames in one cycle. Round-robin express
       reads delayed the last first beat by 9 cycles, and a preemptable frame
       could start just before it, so the wait exceeded the minimum fragment
       plus 16 cycles.
     - medium
     - First beats of express frames take the buffer port ahead of other
       express reads, and the preemptable dispatcher starts nothing while an
       express frame is eligible on the port. The express path is at most
       14 + 2E cycles with ingress writes taking every second cycle, 36 in the
       zone build counting the CPU port.
     - Top-level test gate_express_window (express windows opening in one cycle on every port with preemptable traffic running, wait measured against the minimum fragment plus 16 cycles, both builds).

2 Second review of the plan
===========================

A second reading of the fixed plan against the requirements found six more
cases, listed below. Each held for the plan as written, and each is settled in
the interface specification. Where the unit is not built yet, the case is in
the test plan (doc/test_plan.rst).

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A recovery function serves stream handles 1 and 2, and sequence 100
       has passed on handle 1. A commit adds handle 3 to the function, so the
       plan reset it to take any number, and the copy of 100 arriving on
       handle 2 afterwards was released a second time.
     - high
     - A function keeps its history of seen numbers through any change of
       its handles or parameters. Only a function that had no mapped handle
       before the commit starts by taking any number.
     - sdr_frer unit test commit (a function gains a handle and keeps its history), the recovery model of make model, and top-level test stream_recovery (copies of passed numbers on the second handle are discarded after a commit adds a third, both builds).
   * - 2
     - Meters refilled by ingress time in schedule time. After a backward
       step of 10 s every frame looked older than the meter's last update, so
       no tokens were earned, and a conforming 100 Mb/s stream was dropped
       as red for about 10 s once its bucket ran dry.
     - high
     - Meters refill by a monotonic time that steps and sets never change,
       carried in the descriptor (rx_mono).
     - sdr_psfp unit testbench (meters refilled by rx_mono) and top-level test stream_gate_step (a stream of 200 Mb/s under a meter of 250 Mb/s stays green across a step of -10 s, both builds).
   * - 3
     - A committed port gate list waits in its admin bank for a base time
       1 s ahead. Host writes to the bank were accepted again after the
       commit, so a list half rewritten for the next commit went live at the
       change time.
     - high
     - Writes to a committed admin bank return SLVERR until its list has
       taken over, and a host command cancels a pending change. Stream gate
       lists follow the same rule.
     - Top-level test gate_pending (a list with a base 1 s ahead, host writes to the latched bank answered with SLVERR, cancel) and sdr_gcl unit test cancel; stream gate banks in the sdr_psfp unit testbench.
   * - 4
     - The ingress time was taken at the first beat. A preemptable frame held
       for 300 us by its sender reached the stream gate lookup far older than
       the gate record covers, and even a 1,522-byte frame at 1 GbE is 12 us
       old at its last beat, so its gate state and IPV were wrong.
     - high
     - A second time is sampled at the last beat (rx_sched, rx_mono) and used
       for stream gates and meters. PTP timestamps keep the first-beat time.
     - sdr_psfp unit testbench (gate records and meters evaluated at the
       descriptor's rx_sched and rx_mono); top-level tests stream_psfp and
       stream_drops (1,500-byte frames whose first and last bytes fall in
       intervals of different state take the state and IPV of the last
       byte, both builds).
   * - 5
     - A core reset cut a frame in reception. After the reset the context
       took the next beat of the cut frame as a new frame start, parsed
       payload as addresses, flooded it and learned a false station. On
       transmit the MAC never saw the end of a stalled frame and appended the
       next frame to it.
     - high
     - tuser.sof marks every first beat in both directions. A receive context
       discards beats until sof after a reset and counts the remainder as
       DROP_CUT, and every transmitted first beat carries sof so the MAC
       aborts an open frame.
     - Top-level test reset_cut, both builds.
   * - 6
     - rst_host_n fell just before a clock edge while the host wrote the time
       increment. The core flops of the increment saw strobe and data change
       inside their setup window, so the time base could run at a corrupt
       rate, and neither simulation nor timing analysis shows it.
     - high
     - Each reset pin is synchronized, the domain's outgoing signals are
       fenced, and only then is its asynchronous reset asserted from a flop.
       The fence is released after the reset ends. Both pins low together
       reset both domains at once.
     - Top-level test reset_fence (host reset at ten phases around a
       TIME_INCR_NS write, core reset around host register writes, both
       builds), and the assertions of sdr_rst_ctrl in every test.

3 Review of the counter banks
=============================

The counter structure of the architecture (section 7.1) was reviewed from
its written plan, while the banks were being built, by a reviewer who had not
seen the design, against the requirements and the interface specification.
The cases worked were a broadcast from every port at once with every copy
admitted and with every copy refused, a host read meeting an update of the
same counter, a core reset in mid-burst, the catch-up after a commit hold,
and a frame meeting both recoveries. The findings are listed below with
their state.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Backbone, every frame with individual and sequence recovery. After
       commit holds of 64 + 64 cycles, 16.6 queued descriptors drain at
       0.121 per cycle while frame events alone fill the recovery bank at
       0.5. With scan resets and host reads, 24 to 41 events wait against a
       FIFO of 16.
     - high
     - The recovery FIFO of the bank holds 64 events. sdr_frer sends at
       most one event every two cycles from its own 16-entry queue, pauses
       its scan while more than eight wait, and merges the RESETS and
       LATENT_ERRORS of one visit.
     - Counter bank unit test rf_catchup; sdr_frer unit test stat_catchup.
   * - 2
     - Zone port 8: the MAC accepts the last beats of an express frame and a
       resumed preemptable frame in one cycle, and the egress lane takes one
       event per cycle, so one TX count is lost.
     - medium
     - sdr_egress holds the second finished frame until its lane is free.
     - Counter bank unit test tx_pair; egress unit tests.
   * - 3
     - A beat with sof and tlast arrives while a frame is open: the open
       frame is dropped as CUT and the new one as RUNT in one cycle.
     - medium
     - None needed: the receive context takes the sof beat of a cut again in
       the next cycle, so the two events leave in different cycles.
     - Not covered by a directed test. reset_cut and lengths cut frames in
       other cycles.
   * - 4
     - After a core reset the MAC sends one-beat runts every cycle. The
       ingress bank serves one event every two cycles and its FIFO of 8
       overflows after 16 runts.
     - medium
     - The bank holds off its input lane while its FIFO has room for fewer
       than two events, and each receive context stalls while its own event
       queue is full.
     - Top-level test runt_flood (both builds).
   * - 5
     - Backbone ingress bank on a two-port RAM: a read of a row in the cycle
       the previous event of the same row is written read the old row, and
       one increment was lost.
     - medium
     - None needed: the bypass from the last add stage covers the write
       cycle.
     - Counter bank unit test row_gap (count equals the sum of increments).
   * - 6
     - A counter read waits in a busy bank when a core reset clears the
       pending read, and R never completes.
     - high
     - None needed: the AXI4-Lite slave ends a core read with SLVERR
       (NOT_READY) when the core fence rises.
     - Register file unit test cnt_fence.
   * - 7
     - A host reset cuts the read of counter A, and the next read, of B,
       receives A's row.
     - medium
     - None needed: an access cut by the host fence is marked and its answer
       dropped.
     - Register file unit test cnt_fence.
   * - 8
     - Zone ingress bank with every FIFO full: 21 x 8 events at two cycles
       each and host reads take about 380 cycles, above the stated trailing
       bound of 256.
     - low
     - The bound is 512 cycles in 11.7.
     - Counter bank unit tests with that bound.
   * - 9
     - The high-word latch of a counter survives a core reset, so a read of
       the high word after READY returns a value from before the reset.
     - low
     - The latch is emptied when the core fence rises.
     - Register file unit test cnt_fence.
   * - 10
     - The counter rows total 344,576 bits in the zone build, against
       343,168 in the RAM table.
     - low
     - The RAM table is corrected.
     - Not applicable.

4 Faults found by the random-commit runs
========================================

The 1,000-commit runs of ``make reconfig`` and the bounds of the
specification showed the faults below. Each was traced, fixed in the design
or in the reference model, and given a directed test.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - The old list of port 8 raised the hold for a set-and-hold entry, and
       a new list with no set-and-release entry took over before the
       release. Nothing lowered the hold again, so a preemptable frame stayed
       cut at the MAC and 113 frames never left.
     - high
     - At a takeover, a hold raised by the old list falls unless the new
       list has raised it before the change time (8.7).
     - sdr_gcl unit test hold_takeover; make reconfig (zone, 1).
   * - 2
     - A config change truncated the running cycle while a hold event waited
       for its time. The engine dropped the event and replayed from the
       entry in force, and its skip flag also dropped the re-emitted hold,
       so hold_req_o stayed low.
     - high
     - Waiting events that are still valid survive a truncation, and the
       hold walker resumes past the newest of them. With none kept it
       replays from the entry in force and passes every event whose entry
       starts at or before the last one fired.
     - sdr_gcl unit tests hold_cut and hold_stretch (a hold kept over a
       stretched cycle); top-level test gate_change_lead (backbone).
   * - 3
     - A 68-byte frame left port 2, outside the destination set the
       random-commit model expected, after a backward step to before a
       stream gate's takeover while another bank of the gate was pending.
       The switch was right (6.3 keeps the list in force) and the model used
       the list from before the takeover.
     - high
     - The model keeps the list in force after a backward step for every
       gate, pending or not.
     - Top-level test stream_gate_step_back (both builds); make reconfig
       (backbone, 2).
   * - 4
     - All 256 stream gates with 64-entry lists changing at one change time.
       Takeovers and admin refills ran one gate at a time at about four
       cycles per entry, so most gates stayed PENDING far past the 1,024
       cycles of 8.7.
     - medium
     - A takeover unit takes over every due gate at one gate per cycle
       without moving data, admin reads come from the oper bank until a
       background copy ends, and the first admin parameter write copies the
       old values.
     - sdr_psfp unit test mass; top-level test stream_gate_mass (both
       builds).
   * - 5
     - A 64-entry commit of stream identification held descriptors for 67
       to 69 cycles against the descriptor age budget of 64, and FDB and
       FRER map reads waited up to 165 cycles during a commit.
     - medium
     - Commit writes of stream identification start when the token arrives,
       without a drain step. FDB and FRER host reads are served in the
       commit cycles that leave their RAMs free. The FDB hold of 139 to 141
       cycles is listed in the known issues.
     - Top-level test commit_hold (both builds).
   * - 6
     - The port gate model filed the exemption of an old cycle cut at a
       change time that a step recomputed under the cycle in which the same
       schedule time passed before a backward step, so gate_o was judged
       against the stretched list where the engine cut it (ff where the
       list gives 0a and 39, backbone, seed 1).
     - medium
     - The model maps the boundary and the change time from the cycle at
       which the step has landed (the write plus STEP_LATE). The switch was
       right.
     - Top-level tests gate_step and gate_random (both builds); make
       reconfig (both builds).
   * - 7
     - The hold check of the port gate model took the programmed hold and
       release times of a check range as half open at its end, while it
       judged every edge up to and including the last cycle, so an edge in
       that cycle at exactly its programmed time found no entry. This was
       found by reasoning and is the likely cause of a failure of the
       backbone run with fixed stream gates (seed 3), where hold_req_o rose
       at exactly the time a set-and-hold entry programs, at a step, which
       ends a check range. That run was not repeated on its tree.
     - low
     - The model gathers the programmed times a little past both ends of
       the range. The switch was right.
     - Top-level test reconfig with +fixed_stream_gates (backbone, seed
       3, 1,000 commits).
   * - 8
     - A frame met a stream gate shortly before the change time that a
       backward step had recomputed, in the last entry of the old list
       stretched by its cycle-time extension, and was dropped as
       GATE_CLOSED. The model took the end of the old list to be the
       latest time by which the gate must take over after a step, so it
       looked for the stretch at the wrong boundary and allowed only a
       pass or GATE_REALIGN (DROP_GATE_CLOSED of port 2 read 6 where the
       model expected 3, backbone, seed 1).
     - medium
     - After a step the model ends the old list at each change time that
       a landing in the step window gives. The switch was right.
     - Top-level test reconfig (backbone, 1).
   * - 9
     - A class 4 frame that started on the preemptable side before a
       class map commit made class 4 express was refused by the side check
       when it ended. A copy of a stream frame whose IPV left its class
       open (class 6 or class 4) had left on the express side, and the
       scoreboard, while settling that copy's class, moved class 4 to its
       new side in the model (backbone, seeds 2 and 3).
     - medium
     - A copy whose class is still open only asks whether a side is
       allowed and moves no class. The switch was right.
     - make reconfig (backbone, 2 and 3).
   * - 10
     - On a backbone port a list with hold entries was followed by two
       lists without any, so the third ran in the RAM bank of the first. A
       commit truncated the third list, and the hold walker resumed past
       the last hold event fired by the first list, at its entry 3, past
       the end of the 3-entry list in force. It stepped on to entry 4,
       which no list had written, and a_interval_min of sdr_gcl_walk
       stopped the run.
     - medium
     - The place of the last hold event fired is dropped at the takeover
       that ends its list, so such a truncation replays from the entry in
       force.
     - sdr_gcl unit test hold_stale_place; top-level test reconfig
       (backbone, seed 2, 1,000 commits) on a tree with later traffic
       changes, where it was found.

5 Faults found by directed cases at the top level
=================================================

The cases below were worked through the design at its ports, each against a
rule of the specification. Each fault was fixed in the design and given a
test that fails without the fix. The discard of a frame that fits no window
changes the architecture and has not been reviewed by anyone apart from its
designer, and neither have the overrun hold of cases 7 and 8, the hold
event queue of case 9 nor the descriptor queue and the reference slot
wait of cases 10 and 11.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A host reset that met a running commit held the staging FIFOs' drop
       input for the whole reset, which also held their reads, so the
       commit stopped, the lookup stayed held by its token and no frame
       left any port until the host domain was back.
     - high
     - While the fence is up no entry is pushed and the entries behind the
       last marker are removed, and the owner keeps reading the entries
       ahead of it.
     - Top-level test reset_host_commit (both builds); frer stage_drop_commit;
       the sdr_stage_fifo proofs with a_owned_served.
   * - 2
     - With every port at exactly its line rate and frames in phase, the
       express read engines requested in every cycle and the buffer port
       never took an ingress write, so receive tready fell for up to 57
       cycles.
     - high
     - A write held back one cycle by an express read takes the next cycle,
       which bounds a context's write wait within what its FIFO covers.
     - Top-level test line_rate_ready (both builds); buf write_share.
   * - 3
     - A head frame longer than every window of its class was never
       eligible, was neither sent nor counted and blocked its queue.
     - high
     - The gate engine gives each class its longest window after each
       takeover, and the scheduler discards a head frame that cannot fit it,
       counted as DROP_NO_WINDOW at the egress port.
     - Top-level test gate_long_frame (both builds); sched window; gcl
       window.
   * - 4
     - Hold and release events due within about six cycles of each other
       landed late, events of the running list were missed after a commit
       to the port, and a_read_index fired on a legal takeover of a shorter
       list.
     - medium
     - Two hold events in flight, the hold walker resumed behind the newest
       valid event at a truncation, and the assertion allows the restart
       cycle.
     - gcl hold_close, hold_commit, short_takeover; top-level tests
       gate_hold_order and gate_short_takeover (both builds).
   * - 5
     - Stream gate records fell behind the state in force with all 256
       gates at the minimum interval or changing together, so frames were
       dropped as GATE_REALIGN or judged by the old list after Tc.
     - high
     - A faster advance, first visits for gates with a new change time,
       and a walker of eight lanes that each own 32 gates and share the
       RAMs round robin. A record keeps an interval cut short at a change
       time until it began 8,000 ns ago, for the descriptors still that
       old.
     - Top-level tests stream_gate_min_interval, stream_gate_spread_change
       and stream_gate_near_change (both builds); psfp min_interval,
       min_steady, spread_change and single_change.
   * - 6
     - GATE_STATUS showed the next interval early, a base 2^63 ns or more
       before R gave a change time in the past, a gate took the reference
       time of a later commit, and two assertions fired on legal input.
     - medium
     - The state before t_cur, an unsigned compare of R - B, one reference
       slot per commit, the walker's late watch set masked, and the
       register response bound widened for the list copy wait.
     - psfp status_edges, base_wrap, ref_commits, cancel_late; regs
       sg_copy_wait.
   * - 7
     - A MAC merge sublayer that takes 256 bytes ahead of its wire let an
       express frame preempt the tail of a class 0 frame after the core had
       handed over its last beat, 760 ns past the class 0 close. Where the
       check applied, an express frame waited up to 564 cycles for a whole
       preemptable frame. A rest stopped by a set-and-hold hold went at the
       release with its class closed.
     - high
     - Express frames are never held back. The port keeps the estimated
       wire end of its preemptable frames until it has passed, raises an
       overrun hold when an express frame would push one past its close,
       and keeps every rest stopped by a hold until its classes are open
       with room for it (interface 8.5).
     - sched pre_lead, express_wait, hold_rest, hold_no_window,
       rest_backlog, pre_close; top-level gate tests (both builds).
   * - 8
     - A parked rest was still released with a class of it closed. With a
       class 1 frame behind a class 2 frame pushed past its close, class 2
       counted as too short for the rest, and the rest of the class 2 frame
       went in the next class 1 window, 5.3 us after class 2 closed. Once
       every recorded class had had room since the park, any one of them
       released the rest. A class whose beats the MAC had all taken left
       the record in the release cycle, so the next list hold did not park
       its rest, which went after an express burst with its class closed.
     - high
     - No release without room in every recorded class, each judged
       against the part of the rest up to the end of its own frames. Each
       rest is also bounded by the transmission times of its frames, a
       push reaches only ends that are still live, and a class stays
       recorded through the release. A rest that no window of the list in
       force can take now waits for a list change (interface 8.5).
     - sched rest_two_class, rest_gone_class, rest_release_keep,
       hold_no_window; top-level tests gate_rest_two_classes,
       gate_rest_sent_class and gate_rest_second_hold (both builds).
   * - 9
     - At 4 ns a cycle, a list with advances of 0 was replaced by one with
       advances of 3,000 ns. About 47 events of the new list fell due
       before the last event of the old one and had to take effect one per
       cycle behind it, but the engine gave one every three to six cycles,
       so hold_req_o was wrong in 176 cycles per change. Runs within one
       list were as slow inside the engine.
     - high
     - The hold walker runs ahead into a queue of 192 events, four slots
       with their own compares fire one event per cycle, a truncation keeps
       the valid slot events and walks the rest again, and a realignment
       ends once the walker is 5,000 ns ahead.
     - gcl hold_run, hold_run_list, hold_run_realign; top-level tests
       gate_hold_run and gate_hold_change (both builds).
   * - 10
     - Every port receives 64-byte frames at its line rate while three
       commits of 64 static FDB entries run one after another. The FDB
       holds its lookup stage for about 148 cycles per commit, the fork
       stalls with it, and the receive contexts fill their frame slots and
       beat FIFOs. tready fell on every port, for up to 78 cycles in a row
       (backbone). The holds of the stream branch, up to about 700 cycles
       for 64 FRER map entries, follow one another and stall the fork
       longer still.
     - high
     - A descriptor queue of 256 entries between the arbiter and the fork
       takes the backlog, so a frame slot is free once its descriptor is
       queued. A commit token enters only behind at most 4 queued
       descriptors, so the holds of two commits never add up in the queue.
     - Top-level tests commit_fdb_rate, commit_full_rate and
       commit_hold_worst (both builds).
   * - 11
     - 250 stream gates are committed, then six commits of one more gate
       each follow at once. The fifth finds the four reference slots of
       the change time unit taken and held its token in sdr_psfp for about
       750 cycles, and tready fell on every port for up to 699 cycles in a
       row (zone).
     - high
     - The commit engine waits for a free slot before it asks for the
       token, and frames flow meanwhile. The hold in sdr_psfp is now an
       assertion.
     - Top-level tests commit_gate_burst and commit_hold_worst (both
       builds); psfp ref_commits.
   * - 12
     - A class 2 frame and a class 1 frame were parked together when an
       express frame pushed the class 2 frame past its close. Class 2 is
       open from 520 to 2,000 ns of the cycle and class 1 from 1,500 to
       3,000 ns, and the release needed both open with room for their
       parts from the release point, which no point of any later cycle
       gave, so the rest and every later preemptable frame of the port
       stayed behind for ever. A one-class rest released once and then
       joined by another frame of its class was bounded from the release
       latency and could park for good as well.
     - high
     - A preemptable frame is dispatched while another class is recorded
       only where the rest that a park would then hold could be released
       at once with 64 ns to spare, so the same point of a later cycle of
       an unchanged list gives the room again. A part that can no longer
       be preempted leaves the record, a release reloads the rest bounds,
       and a rest parked across a takeover is let go within two cycles of
       the new list (interface 8.5).
     - Top-level test gate_rest_overlap (both builds); sched
       rest_short_overlap, rest_class_switch, rest_takeover_shut,
       rest_takeover_short, rest_takeover_apart.
   * - 13
     - Classes 1 and 2 opened together with a 1,500-byte frame each, and
       in about half the openings the close search gave class 1 its time
       to close a cycle before class 2, so the class 1 frame went first
       and the class 2 frame waited behind it.
     - medium
     - The gate engine marks a time to close as final, and a dispatcher
       loads nothing while a higher class that it serves is open, waiting
       and not final, for up to 128 cycles after that class opened.
     - Top-level test gate_open_priority (both builds); sched
       open_together; gcl close_final.
   * - 14
     - A time step landed in the cycle in which a queued hold event fell
       due, the event fired on a compare of the stepped time with the one
       before it, and hold_req_o took the other level for the whole
       realignment. A port gate list based 2^63 ns or more after the
       reference time took over at once, because the event compare took
       the sign of a modular difference.
     - medium
     - The hold event fire is masked at the start of a realignment, and
       every schedule time compare of the port gate engine is unsigned.
     - Top-level tests gate_hold_step and gate_base_far (both builds);
       gcl hold_step, far_base.
