=========================
Schedar-TSN Test Plan
=========================

1 Approach
==========

The block is verified at the top level of both builds by one class-based
testbench (dv/tb) with a transaction-level reference model written from
doc/interface.rst. A scoreboard checks that every accepted frame reaches each
port of its destination set exactly once, with only the specified edits and in
order, or is counted in exactly one drop counter, and every test ends by
reading all counters through AXI4-Lite and comparing them with the model.
sdr_buf, the hardest unit, also has a testbench of its own (dv/buf) with a
model of cell ownership, queues and admission. sdr_sched and sdr_egress have
unit testbenches (dv/sched, dv/egress) for what the top level cannot reach
yet: finite gate closes, and R-TAG edits, which need the stream units. The
counter banks (dv/cnt) and the register file (dv/regs) have their own
testbenches for rates, bypasses and address decode that the top level
reaches only in part.

The MAC models put every frame on a wire at PS_PER_BYTE, each at most
TX_LATENCY after its first beat. Where pmac_active_i is high, the MAC merge
model cuts a preemptable frame at the earliest byte that the fragment rules
of interface section 3.5 allow, once an express first beat is presented or
hold_req_o is high, and it may cut bytes that it took ahead of its wire,
also after the last beat. In every gate test each fragment on the wire is
checked against the gate state of its class, also one sent after a hold.
An express frame that waited at its gate's opening behind a preemptable
frame must reach the wire within the bound of section 8.1, plus TX_LATENCY
and the minimum fragment plus 16 cycles. Where the preemptable frame ends
within T(124) of the opening, the wait for its tail is allowed instead.

Every test runs from random initial state (``--x-initial unique`` and
``+verilator+rand+reset+2``) with assertions on, under a cycle watchdog and a
limit of 900 s of CPU, on the fixed seeds listed in dv/tests/list.txt
(section 7.1).

2 Tests
=======

The tests that exist are listed below. Each runs in both builds unless noted.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it exercises
   * - smoke
     - identity registers, host errors with their sticky bits, unicast
       after learning
   * - learn
     - flooding, learning, station moves, aging, learn failure
   * - static
     - static and multicast FDB entries committed under traffic
   * - burst
     - broadcast and multicast bursts of minimum frames at full rate, no
       cell or queue entry lost
   * - lengths
     - every client length 60 to 2,048 with every ingress drop reason mixed
       in (FCS, runt, oversize, no cell)
   * - limits
     - egress, class and pool admission thresholds, exact counts
   * - backpressure
     - random transmit backpressure on every port
   * - preempt
     - preemptable frames in pieces, MAC merge pauses, preemption
   * - cpu
     - CPU port metadata in both directions
   * - reset_core
     - core reset alone in mid-traffic, first access after it, then
       traffic resumed one port at a time with the cut frames first
   * - reset_host
     - host reset alone in mid-traffic, first access after it
   * - commit_reset
     - each reset alone in the middle of a commit
   * - commit_drain
     - host writes while a commit drains under traffic
   * - reset_cut
     - frames cut by a core reset on receive and transmit
   * - reset_fence
     - each reset alone around host writes, time base rate kept
   * - throughput
     - every port at line rate, minimum and mixed sizes, no drop, and the
       longest wait from a frame's last read to its release (release probe)
   * - latency
     - 64-byte express frame on an idle path, every port
   * - buf random
     - random allocation, writes, links, releases and verdicts
   * - buf mcast_burst
     - minimum multicast frames to every port at full rate
   * - buf lengths
     - every length 60 to 2,048 with drops mixed in
   * - buf tail_cell
     - frames with a one-beat tail cell
   * - buf thresholds
     - egress, class and pool limits at their boundaries
   * - buf qentry
     - every queue entry used, then exhausted
   * - buf credit_stall
     - contexts that stop returning credits, then resume
   * - buf pool_exhaust
     - every cell held, refusals, recovery
   * - buf reset_mid
     - reset in mid-traffic
   * - buf adm_rate
     - admission rate after every entry was recycled
   * - buf write_share
     - express reads with credits returned at once against back-to-back
       writes; no write waits two cycles in a row at the buffer port
   * - sched priority
     - strict priority per side, queue order, CPU port
   * - sched fit
     - dispatch against a finite time to close at its boundary, with every
       edit and TX_LATENCY value
   * - sched one_at_a_time
     - one frame at a time without active preemption, express dispatch over
       a preemptable frame with it
   * - sched class_map
     - class map changes under load, no class on both sides
   * - sched rate
     - back-to-back minimum frames keep every wire busy
   * - sched txl_change
     - a lowered TX_LATENCY applies on an idle port
   * - sched cbs, cbs_sparse
     - shaped rates against the idle slope with a gate that opens and
       closes, and every settled credit against the model, with queues
       kept full or running empty between frames
   * - sched cbs_limit
     - a charge beyond the credit range saturates the credit
   * - sched window
     - head frames longer than every window of their class at 1 GbE and
       10 GbE, frames near the limit, a preemptable frame whose first part
       fits a window closed by set-and-hold with and without pmac_active, a
       class that never opens and a window shortened while a frame waits:
       each frame that can never fit is discarded and reported once, and
       the frames behind it leave
   * - sched pre_lead
     - a MAC that reports a preemptable frame sent 256 bytes ahead of its
       wire, three express frames over a class 0 frame in a 3,000 ns window
       at 10 GbE: every fragment inside an open window of its class
   * - sched express_wait
     - an express class opening while 1,500-byte preemptable frames run,
       with the preemptable class closing 1,300 ns later: a 1,000-byte
       express frame is dispatched within 32 cycles of its opening, at
       twelve points of the preemptable frame
   * - sched hold_rest
     - a preemptable frame stopped by a set-and-hold hold: its rest waits
       through the release until its class opens again, and every fragment
       lies inside an open window of its class
   * - sched hold_no_window
     - the same rest while the windows of its class read 0 with no
       takeover: the overrun hold stays high for 6,000 cycles and falls
       within 4 cycles of pmac_active_i falling
   * - sched rest_backlog
     - a rest parked behind three 1,500-byte express frames, with a class 0
       window of 2,500 ns that holds the rest but not the express frames
       too: the rest waits for the next class 0 window
   * - sched rest_two_class
     - a repeating list at 10 GbE with classes 1 and 2 open together for
       1,700 ns, class 1 alone for 1,150 ns more and again from 10,000 ns,
       and a 600-byte express frame over a 1,500-byte class 2 frame with a
       class 1 frame behind it, in eight rounds: every fragment inside an
       open window of its class
   * - sched rest_gone_class
     - a class 5 frame off the wire while its estimated end is more than
       T(51) ahead, a 458-byte class 1 frame behind it pushed past its
       close by an express frame, then windows of class 1 alone and of
       class 5 alone: every fragment inside an open window of its class,
       and the rest gone after the next window of both
   * - sched rest_release_keep
     - a class 7 rest stopped by a set-and-hold hold, released into the
       next class 7 window while 1,500-byte express frames fill the wire
       and the MAC has taken its last beat: the next list hold parks it,
       and it waits with class 7 closed
   * - sched open_together
     - two classes of one side, preemptable (1 and 2) or express (5 and
       6), opening in the same cycle with a 1,500-byte frame each, queued
       in either order, on 10 GbE and 1 GbE ports with pmac_active_i high
       and low, and times to close that arrive 14 to 24 cycles after the
       opening, the lower class up to 7 cycles first: the higher class is
       always requested first. When the higher class never gets a final
       time to close, the lower class is requested 129 to 144 cycles after
       the opening
   * - sched rest_short_overlap
     - a 20,000-ns list at 10 GbE with class 2 open from 520 to 2,000 ns
       and class 1 from 1,500 to 3,000 ns, a time to close that reads 0
       for 50 cycles after each opening, a MAC that takes beats 256 bytes
       ahead of its wire, and in eight rounds a 1,500-byte class 2 frame,
       a 1,200-byte class 1 frame and a 300-byte express frame that
       reaches the MAC in the last 250 ns of the class 2 frame: every
       fragment inside an open window of its class, and every frame gone
       while the list still runs
   * - sched rest_class_switch
     - a 1,500-byte class 2 frame and a 1,500-byte class 1 frame at a
       common opening. Where class 2 closes 1,395 ns after the opening,
       the class 1 frame is dispatched only after the class 2 frame has
       left, and its first beat follows within 2 x 128 ns. Where both stay
       open for 10,000 ns, it is dispatched while the class 2 frame is on
       the wire. The class 1 rest that an express frame then parks leaves
       in the next cycle
   * - sched rest_takeover_shut
     - a class 2 rest parked by the list hold, then a takeover of a list
       that never opens class 2: the overrun hold falls within 200 ns of
       the takeover and the rest is sent
   * - sched rest_takeover_short
     - the same rest, then a takeover of a 10,000-ns list that opens class
       2 for 250 ns from 5,000 ns on: the overrun hold falls within 100 ns
       of that opening, with class 2 open
   * - sched rest_takeover_apart
     - a rest of a class 2 and a class 1 frame parked by the list hold,
       then a takeover of a 10,000-ns list that opens the two classes for
       3,000 ns each, never together: the overrun hold falls within 200 ns
       after the second cycle start of the new list that follows the
       takeover, and the rest is sent
   * - egress edits
     - every VLAN and R-TAG edit combination, byte for byte
   * - egress pad
     - frames that fall below 60 bytes after an edit
   * - egress cpu
     - CPU port transmit metadata
   * - egress resume
     - preemptable frames stalled mid-frame resume at the same byte while
       the express side sends
   * - egress credits
     - credit return per beat, no overrun
   * - egress lengths
     - every length from 60 to 200 bytes and from 2,008 to 2,048 bytes with
       every tag combination
   * - cnt random
     - every counter bank under random events and host reads, each read
       between the model value 256 cycles earlier and the current one, then
       every counter exact
   * - cnt burst, cnt catchup
     - the worst sustained rate of every bank, and a descriptor every four
       cycles for 400 cycles, with no event lost
   * - cnt same_row
     - events of one row back to back (bypass and the flop-bank stall)
   * - cnt reset
     - core reset in mid-traffic, every counter zero after it
   * - cnt carry
     - byte counters past 2^32 on a macro bank and a flop bank
   * - regs decode
     - every hole of the address map, writes to read-only registers and
       partial strobes, with their ERR_STATUS bits
   * - regs staging
     - table regions to lane, table and index, table reads, recovery
       function value checks, STAGE_FULL and the commit marker on every lane
   * - regs ureg
     - forwarding to the port and stream gate owners, their errors and the
       change-time latch, commits refused for a bad admin bank
   * - regs sg_copy_wait
     - a stream gate list word 0 write whose owner answers after 1,032
       cycles, as a write that waits for the admin list copy may (8.7),
       completes with OKAY and no assertion, and a port gate access after it
       keeps the ordinary bound of a_ureg_bound
   * - regs ts
     - timestamp FIFO order, latches, overflow and interrupts
   * - regs misc
     - shapers, LATENT_STATUS, realign status and owner interrupts
   * - regs reset_values
     - every host-written port, shaper and global register at its reset
       value after reset and again after a core reset, written values read
       back through their fields (MAX_FRAME_LEN capped at 2,048), and the
       values kept by a host reset
   * - regs host_reset, regs core_reset
     - staged entries behind the marker dropped by a host reset, a commit
       aborted by a core reset
   * - regs host_commit
     - a host reset in the cycle after a commit request, before its markers
   * - regs commit_irq
     - COMMIT_STATUS.DONE, IRQ_STATUS.COMMIT_DONE and the interrupt output
       after each of two commits, each bit cleared on its own
   * - regs cnt_fence
     - a counter read cut by a core reset (SLVERR), a read cut by a host
       reset, and the high-word latch emptied by a core reset
   * - cnt rf_catchup, cnt tx_pair, cnt row_gap
     - the recovery bank after a commit hold, two TX events of one port in
       consecutive cycles, and one row repeated behind 0 to 4 others
   * - gcl cc_random
     - the change-time unit against an independent calculation
   * - gcl regs, lists, holding
     - port gate registers, list reads and writes, error responses and the
       shared holding register
   * - gcl change, cancel
     - config change with a past base on the commit, stretch and cut, the
       cap at the change time, cancel and SLVERR on a latched bank
   * - gcl hold, step, dense
     - hold and release timing, steps backward and forward, and a dense list
       of 488 ns slots (time to close as a lower bound)
   * - gcl close_final
     - classes 1 and 2 opening together for 6,000 ns at 10 GbE, and class
       0 open across 56 slots of 488 ns at 1 GbE: the time to close turns
       final within 32 and 96 cycles of the opening. In every gcl test, a
       final time to close below the search span lies within 28 ns of the
       close, and no closed class has a final time to close
   * - gcl hold_cut, hold_takeover, hold_stretch
     - a truncation at the known change time that meets a hold waiting for
       its time, checked every cycle across the change, a list without
       hold entries that takes over inside a set-and-hold entry, and a hold
       of a cycle that the extension stretches over to the change time
   * - gcl window
     - the longest window of each class, and of windows closed by
       set-and-hold, after takeovers of random lists, against an
       independent model of the open runs joined across the cycle end
   * - gcl hold_close, hold_commit, short_takeover
     - releases due from 60 ns ahead of their hold to 10 ns after it, a list
       of up to 256 set-and-hold and set-and-release entries of 32 to 64 ns
       across a commit with a change time 200 us ahead, each event checked
       every cycle in list order (8.6), and lists of 160 entries replaced by
       shorter ones on four ports at once
   * - gcl hold_run, hold_run_list, hold_run_realign
     - at 4 ns a cycle, a list of 64 ns hold and release entries with
       advances of 0 replaced at a boundary by one with advances of 3,000,
       2,000 and 5,000 ns, a set-and-hold entry followed by 150
       set-and-release entries of 32 ns due before it (and the reverse),
       and the same list after forward steps that end the realignment a
       few hundred ns before such a run. Every cycle, hold_req_o and every
       event that the hold unit takes are compared with 8.6
   * - gcl hold_stale_place
     - a list with hold entries followed by two shorter lists without any,
       the last in the RAM bank of the first, and a truncation of that list
       by the next commit, with the hold checked in list order after the
       takeover
   * - gcl hold_step
     - 30 steps of -20,000 to +60,000 ns at 4 ns a cycle, each landing 48
       ns or more from every event of a [set-and-hold 1,000 ns]
       [set-and-release 1,000 ns] list on two ports 500 ns apart.
       hold_req_o keeps its level from the step until the realignment ends
       (8.8) and follows the list from then on
   * - gcl far_base
     - bases of 9.3 x 10^9 to 10^10 s and of 2^64 ns less 0.1 to 10 ms,
       committed on disabled ports and on ports running a list with hold
       and release. CHANGE_TIME reads the base, PENDING stays high, the old
       list and its hold run on and an open class keeps a time to close.
       A step to 30 us plus the lead ahead of the first base then leads to
       a takeover at that base, and the other ports are cancelled
   * - psfp all
     - filters, meters and a stream gate against a model, with commits,
       register errors, a backward step and cancel
   * - frer vector, match, history, wrap, take_any, timeout, scan, latent
     - the recovery algorithms, 16-bit wrap inside the history window, the
       reset timeout and the background scan, and latent error detection
   * - frer individual, generate, split, back_to_back, commit, stage_drop,
       stage_drop_commit, random
     - individual then sequence recovery, generation and tag actions,
       splitting, frames of one function back to back, commits that rewrite
       a function or change its handles, host reset of staged entries, a
       drop held through the commit of a full staging FIFO with frames
       behind the token, and random sequences with duplicates across paths
   * - speeds
     - ports of different speeds loaded at once with no egress
       oversubscribed, no drop: in the zone build the 1 GbE ports at full
       rate into uplink 8, uplink 8 fanned out over them at 70% (60% with
       preemption), uplink 9 and the CPU port at full rate to each other,
       and multicast from the uplinks at 9% and 90%; in the backbone build
       ports 0 to 2 at 60% into port 3 and the CPU port, which fan out over
       them at full rate, and multicast at 30%
   * - reconfig
     - random commits of every kind of configuration under full traffic
       (port gate lists with set-and-hold entries and bases in the past, on
       the commit and ahead, stream gate lists with IPV, meters with rates
       and bursts near the stream rate, identification entries, FRER maps,
       recovery functions moved between handles and switched between
       vector and match recovery in flight, generators, static FDB entries
       and class maps) while a servo steps and steers the time base; no
       loss, duplicate, corruption, reorder or mixed set, every listener
       number released once except where a restart or match recovery
       allows another pass, gate_o, hold and every dispatch against the
       port gate model, CHANGE_TIME after each step, and the fall of stream
       gate PENDING by the change time a step recomputes or the end of the
       stream gate realignment; ``make reconfig`` runs 1,000 commits on
       three seeds in each build
   * - mcast_threshold
     - multicast to express and preemptable ports with the buffer at its
       thresholds
   * - stream_id, stream_psfp, stream_frer
     - stream identification priorities, stream filters, meters and a stream
       gate with IPV, and FRER generation, elimination, tags and splitting at
       the MAC ports, with their counters
   * - gate_pending, gate_past_base, gate_change_lead, gate_cycle_ext,
       gate_step
     - a commit with a base 1 s ahead (SLVERR on every word of the latched
       bank, holding register kept, cancel), a past base on the commit, a
       frame in flight across a change, the cycle-time extension and time
       steps (one back to before the base), against the gate model and the
       gate_o probe
   * - gate_hold_order, gate_short_takeover
     - hold_req_o of every MAC port against a list-order model in every
       cycle, in the cycle of each event (8.6), with releases due up to
       120 ns ahead of their hold, a long list of short hold entries across
       a commit and its cancel, and lists of 160 entries replaced by lists
       of 12 to 40 and back, checked from 4,000 ns after each takeover
   * - gate_hold_change
     - the lists of gate_short_takeover, with hold_req_o compared in every
       cycle from 4,000 ns after the first takeover to the end, across each
       later change time, where
       the events of the new list follow those of the old one and a hold of
       the old list falls at Tc (8.6, 8.7)
   * - gate_hold_run
     - at 4 ns a cycle, every MAC port runs [all open, set, 6,160 ns] and
       60 entries of 64 ns, alternately set-and-hold and set-and-release
       with no advance, in a 10,000 ns cycle. A list of the same 60 entries
       followed by [all open, set, 6,160 ns] then takes over at a cycle
       boundary with an advance of 2,000, 3,000 or 5,000 ns, so its first
       events fall due before Tc and must follow the last release of the
       old list one per cycle. The change is made three times, with every
       advance on every port. hold_req_o is compared with the list-order
       model in every cycle from two cycles before Tc to two cycles after
       it, and over the whole run no change of hold_req_o may come before
       the model's change of the same rank (8.6, 8.7)
   * - gate_hold_step
     - every MAC port runs [set-and-hold, all open, 1,000 ns] and
       [set-and-release, all open, 1,000 ns] with no advance and
       pmac_active_i high, through 12 time steps at the reset increment and
       30 at 4 ns a cycle. Each step of -20,000 to +60,000 ns is written
       between 32 ns after an event and 288 ns before the next one.
       hold_req_o must keep the level of the write cycle up to two cycles
       before the port's gates reopen after the realignment, and on the
       port whose GATE_STATUS.REALIGNING is read back to back, up to its
       last read of 1. From then to the next event it may change once, to
       either level. Elsewhere it must follow the list within a cycle of
       each event (8.6, 8.8)
   * - gate_base_far
     - every MAC port is given a list of two 5,000 ns entries with a base
       9.3e9 to 1.0e10 s ahead, committed a few microseconds after reset so
       that B - R is at least 2^63 ns, and later a base 0.1 to 10 ms short
       of 2^64 ns behind a running list. CHANGE_TIME must read B, and for
       20,000 cycles under traffic PENDING stays 1, GATE_CHANGE stays
       clear, the oper registers keep the old list and gate_o and
       hold_req_o follow it in the gate model. A cancel then clears PENDING
       and frees the bank, and a list from a past base takes over as usual
       (8.4, 8.7)
   * - gate_shared_close, gate_dense_list, gate_express_window, gate_random
     - the design review cases 3, 4 and 11, and random lists under full
       traffic, with no byte past a close. gate_dense_list and gate_random
       also check the first beat of every frame that waited at its gate's
       opening on an idle port against the bound of interface section 8.1
   * - gate_preempt_push
     - 10 GbE ports with a MAC merge model that takes beats while fewer
       than 256 bytes wait for its wire and cuts them at the earliest legal
       byte, also after the last beat. A 1,500-byte class 0 frame opens
       500 ns ahead of express class 6 and closes with it, and three
       1,000-byte class 6 frames preempt it, with no byte past the class 0
       close
   * - gate_express_close
     - class 7 opening 6,000 ns into a 9,300-ns cycle and class 0 closing
       1,300 ns later, with trains of 1,500-byte class 0 frames whose last
       frame is in flight at the opening at eight phases. The first class 7
       frame must reach the wire within the minimum fragment plus 16 cycles
       of its wait in the cycles without class 0 traffic
   * - gate_hold_rest
     - a preemptable class 2 closing at a set-and-hold entry with a hold
       advance of T(124) plus 150 ns, and a release while class 2 is still
       closed. The remainder of the frame stopped by the hold must wait for
       the next class 2 window
   * - gate_rest_two_classes
     - 10 GbE ports with the MAC merge model of gate_preempt_push and
       TX_LATENCY 0. Preemptable classes 1 and 2 share a window of
       1,700 ns, class 1 stays open for 950 ns more and opens again from
       10,000 to 16,000 ns in a 20,000-ns cycle, and express class 6 is
       open from 3,000 to 16,000 ns. A 1,500-byte class 2 frame waits in
       the closed entry, a 1,500-byte class 1 frame arrives at the opening
       and is dispatched behind it, and a 300-byte class 6 frame, whose
       last byte arrives 3,990 to 4,149 ns into the cycle over eight
       loaded cycles, preempts one of them and raises the overrun hold. No fragment of the class 2 frame may be on the wire
       while class 2 is closed. This test and the two below fail when a
       port parks no rest of the class under test or no rest fragment is
       judged against the gate model
   * - gate_rest_sent_class
     - the setup of gate_rest_two_classes with preemptable classes 5 and
       1. A 900-byte class 5 frame leaves the wire before a 458-byte
       class 1 frame, open from 3,600 to 4,500 ns, is preempted by one or
       two class 6 frames of up to 1,500 bytes. Class 1 opens again alone
       from 6,000 to 8,000 ns and class 5 alone from 10,000 to 16,000 ns,
       and the rest of the class 1 frame must go in a class 1 window
   * - gate_rest_second_hold
     - the setup of gate_rest_two_classes with preemptable class 7 and a
       hold advance of 485 ns. A class 7 frame of 780 to 939 bytes is
       stopped by the hold of a set-and-hold entry, class 7 opens again
       from 9,544 to 21,544 ns, where a second set-and-hold entry closes
       it for the rest of the 40,000-ns cycle, and 1,500-byte class 6
       frames are queued back to back across the second hold. The rest
       must be parked by the second hold and wait for a class 7 window
   * - gate_rest_overlap
     - the setup of gate_rest_two_classes on every 10 GbE port, with
       class 6 always open, class 2 open from 520 to 2,000 ns and class 1
       from 1,500 to 3,000 ns of a 20,000-ns cycle. A 1,500-byte class 2
       frame and a 1,200-byte class 1 frame are queued in every cycle
       while only class 6 is open, and a 300-byte class 6 frame preempts
       the class 2 frame late in its window, in the first of eight cycles
       and, after two empty cycles, in every cycle of eight more. The
       rest parked by the overrun hold must leave in a later window with
       every fragment inside an open span of its class. Every frame must
       leave within two cycles of the list after it was queued, and in
       the second part within two cycles more for each frame of its
       class still queued ahead of it. hold_req_o may stay high for at
       most two cycles
   * - gate_open_priority
     - classes 1 and 2 open together from 3,000 to 9,000 ns of a
       20,000-ns cycle on every 10 GbE port, with a 1,500-byte frame of
       each queued in the closed entry, in alternating order over eight
       cycles. The classes are preemptable with pmac_active_i high, then
       preemptable with it low, and then express. At every opening the
       class 2 frame must be presented first (8.1)
   * - cbs_slope, preempt_threshold
     - shaped classes at their idle slopes, and a frame preempted repeatedly
       and then refused at a buffer threshold
   * - egress_ts
     - egress timestamps of CPU frames on both sides of every MAC port while
       the servo steps and steers the time base, their FIFO order, cookies,
       overflow and interrupts
   * - stream_id_spill, stream_drops, stream_meter
     - a set spilling into the CAM with every priority case, every filter
       drop reason with IPV, and meters with coupling, drop-on-yellow, all
       red and a rewrite that keeps clipped buckets
   * - stream_commit_edges, stream_gate_step, stream_gate_ext
     - full staged commits with frames either side of every gate edge and a
       stream at exactly CIR, steps of -300 us, +250 us and -10 s, and a
       stream gate change cut at exactly OPER_CYCLE_EXT
   * - stream_recovery, stream_latent, commit_recovery
     - split to three ports, recovery of two and three paths with loss,
       reordering and duplicates across the 16-bit wrap, the reset timeout,
       history across a mapping change, latent errors, and recovery rewrites
       in flight
   * - reconfig_streams
     - the random-commit test with the port gate engines disabled
   * - commit_remap
     - one listener handle moved between two vector recovery functions
       and back, and left without recovery for one commit, with runs of
       numbers 3,000 apart, so the function it lands on must take any
       number at each move (10.3)
   * - runt_flood
     - one-beat runts on every port through a core reset, with every drop
       counted
   * - psfp latency, realign, ext_edge, short_pair
     - the 8-cycle latency and issue interval, realignment of 256 gates of
       64 entries, a change exactly one extension after a boundary, and two
       short intervals in a row
   * - psfp mass, mass_frames
     - all 256 stream gates with 64-entry lists committed twice at one change
       time, the cycles from the change time to the last PENDING clear
       against 1,024, admin and oper words read back, a list write right
       after the takeover timed and checked, and frames of one gate under
       the new lists; mass_frames also sends frames before and across each
       change and holds the time to the last change time known to 2,048
       cycles. Every change time that the stream gate change time unit
       writes is checked against a divide in simulation (a_change_exact in
       every psfp run and every top-level run)
   * - psfp mass_cancel
     - all 256 stream gates committed at one change time and one of them
       cancelled 400 cycles after commit done, while the change times are
       in flight. The other 255 must be known within 2,048 cycles and take
       over, and the cancelled gate must keep no change time
   * - psfp status_edges
     - GATE_STATUS of one gate with the list [open 13,156 ns] [closed
       13,204 ns] [open 12,615 ns] and a cycle of 31,136 to 33,136 ns (by
       seed), read back to back over 30 list cycles, must give the entry,
       state and IPV in force at the read (11.14), also while the walker
       has advanced the record ahead of the interval
   * - psfp base_wrap
     - a schedule time past 2^63 ns, with one commit of three gates whose
       bases lie more than 2^63 ns before R (base 0), a few seconds before
       R and after R. CHANGE_TIME of each must be B + N x C of 8.7, and
       PENDING must hold until it and clear within 1,024 cycles after it
   * - psfp ref_commits
     - one commit of 200 gates with one- and two-entry lists, cycles of 10
       to 24 us and bases up to 5 ms back, then a second commit of one more
       gate 0 to 500 cycles later. CHANGE_TIME of every gate must come
       from the R of its own commit
   * - psfp cancel_late
     - one gate running [open] [closed] of 10 to 12 us gets twelve changes,
       each cancelled 100 to 4,000 ns before its change time at 4 or 8 ns
       per cycle. The old list must run on for frames, PENDING must read 0,
       and a_watch_known must hold
   * - psfp min_interval
     - all 256 stream gates run [open][closed] at the 10,000 ns minimum
       interval from one base, so every record changes in the same cycle.
       The lag from a record's t_next to the write that moves it on is held
       to 2,048 cycles. Then one commit gives every gate a new list at one
       change time, and the last PENDING clear and the state each record
       gives at Tc are checked 1,024 cycles after Tc. Frames are sent only
       before the lists, so the bounds are measured and not cut short by
       the first GATE_REALIGN (the top-level tests send the frames)
   * - psfp min_steady
     - all 256 stream gates run [open][closed] at the 10,000 ns minimum
       interval from one base for 200 us, then one commit gives every gate
       the same lists with an IPV at one change time on a boundary of the
       old lists. Every 8 cycles, each record must hold the schedule times
       from 7,100 ns back to now with the state and IPV in force, and no
       record may be left more than 2,048 cycles after its next change
       (6.3). A record whose previous and current intervals together last
       less than 11,100 ns may miss the older times (counted, known
       issues), and one whose current interval is shorter than 8,000 ns is
       due 8,000 ns after it began or 4,000 ns before its end. Frames of
       one gate are judged against the model throughout
   * - psfp spread_change
     - all 256 stream gates run one closed interval of 10 to 24 us, then
       one commit opens every other gate with bases up to 3 ms back, so the
       128 change times spread over about 20 us. Each gate must take over
       within 1,024 cycles of its own change time (8.7), and the records
       are checked as in min_steady, with frames of one changing gate
   * - psfp single_change
     - one gate of two or three intervals of 10 to 13 us at 4 ns per cycle
       gets twelve new lists whose base lies 3,000 ns after R, so Tc is the
       base. Frames every 160 to 320 ns are judged against the model, and
       the record is checked as in min_steady
   * - frer match_switch, vector_switch, idle_take_any, remap, lanes,
       same_function, scan_race, init, reset_mid, random_mixed, stat_catchup,
       latent_first
     - the cases of the recovery models, reset values, a reset in mid
       traffic, a handle moved between two functions and back, mixed
       recovery kinds, paced counter events and the first latent test
   * - sched pre_close, gcl realign
     - the overrun hold for a preemptable close, every preemptable
       fragment inside an open window (the unit bench's MAC stops a
       preemptable frame under hold_req_o once 60 bytes of its fragment are
       out and 64 remain), and realignment of 256-entry lists after a step
   * - stream_close_copies
     - copies of one number on two ports whose last beats are 0 to 5
       cycles apart, under vector recovery on one and on two handles and
       under match recovery, across the 16-bit wrap, with exactly one copy
       leaving where the model passes one; then numbers just behind the
       wrap on a history of 4 and the reset timeout met 8 us before and
       6 us after it
   * - stream_held_frame
     - preemptable frames held by express frames of the same port across
       two or three stream gate intervals, judged and given their IPV at
       the last beat
   * - stream_gate_cancel, stream_gate_past_base
     - a stream gate change cancelled 4 us before its change time (SLVERR
       on the latched bank, no takeover, no GATE_CHANGE), a cancel with
       nothing pending and one after a takeover, and bases placed on the
       commit time with the change time checked against COMMIT_TIME
   * - stream_gate_mass
     - all 256 stream gates given 64-entry lists through the registers and
       committed at one change time, every gate polled from the change time
       with any PENDING read later than 1,024 cycles failing, a refused
       write while PENDING, list words read back, and frames of three gates
       across the change
   * - stream_gate_min_interval
     - all 256 stream gates at the minimum interval from one base, so every
       gate changes state in the same cycle, and 64-byte frames of 32 of
       them from two 10 GbE ports for 80 us with no host access for the
       first 50 us. No frame may be dropped as GATE_REALIGN
   * - stream_gate_spread_change
     - all 256 stream gates closed, then one commit opens 128 of them with
       bases in the past, so their change times spread over up to 24 us.
       Frames of 40 of them cross the changes and must be judged by the new
       list from Tc, and no changed gate may read PENDING 1,024 cycles after
       the latest change time
   * - stream_gate_near_change
     - one stream gate at a time base of 4 ns per cycle, given new lists
       whose base lies 3 us after R and 200 to 900 ns after an edge of the
       running list, with a frame every 200 to 500 ns across each change
   * - stream_gate_common_base
     - all 256 stream gates on [open 10,000 ns][closed 10,000 ns] from one
       common base in the past, committed once, with streams on 32 gates
       spread over the whole index range (gates 0 and 255 among them) and
       about 1,450 frames of 64 bytes from two 10 GbE ports for 80 us from
       24 us after the takeover, with no host access for the first 50 us.
       Every frame must pass in an open interval and be dropped as
       GATE_CLOSED in a closed one, and DROP_GATE_REALIGN must read 0
   * - stream_gate_old_base
     - the time stepped 1 s forward, all 256 stream gates on one closed
       interval of 10 to 24 us, then one commit that opens 128 of them
       (gates 0 and 255 among them) with bases up to 3 ms in the past and
       32 to 40 streams on them. Every frame with rx_sched at or after its
       gate's Tc must pass and every earlier one be dropped as closed,
       DROP_GATE_REALIGN must read 0, and each changed gate must read
       PENDING = 0 when 1,024 cycles have passed after its own Tc
   * - stream_gate_base_after_r
     - one stream gate (255, or a random one by seed) at 4 ns per cycle
       given 12 new lists of two or three intervals of 10 to 13 us, each
       with its base 3 us after the R of its commit at a random phase of
       the running list, and a frame every 200 to 500 ns from 5 us before
       each Tc to 12 us after it. Every frame must be judged by the list in
       force at its rx_sched, and DROP_GATE_REALIGN must read 0
   * - stream_gate_common_base_4ns
     - stream_gate_common_base with the time base at 4 ns per cycle, where
       the 2,048 cycles of a record refresh (6.3) take 8.2 us and still fit
       one 10,000 ns interval
   * - stream_gate_same_change
     - the time stepped 1 s forward, all 256 stream gates on one closed
       interval, then one commit that gives every gate one open interval
       of 10 to 24 us from one base a whole number of cycles up to 3 ms
       back, so that all 256 share a Tc about 1 us after R. 40 streams on
       gates spread over the whole index range send frames from 2 us
       before Tc to 10 us after it. Every frame with rx_sched at or after
       Tc must pass, DROP_GATE_REALIGN must read 0, and every gate must read
       PENDING = 0 from 1,024 cycles after Tc (8.7)
   * - commit_hold
     - full 64-entry commits of stream identification and the FDB with the
       hold of each lookup stage measured against the descriptor age budget,
       and FDB, FRER map and stream identification reads while a commit
       applies its entries, each against the register read bound
   * - commit_hold_worst
     - every port receiving 60-byte frames at exactly its line rate, a
       commit with every staging FIFO full (64 FDB, 64 stream
       identification, 64 meter and 64 FRER map entries that move both
       recoveries of mapped handles) and 250 stream gate banks latched,
       then six commits of one more stream gate each, of which at least one
       finds no free reference slot: receive tready never low, every
       commit done within 4,096 cycles of its request, and the longest
       fork stall, the peak of the descriptor queue and the slot wait
       reported
   * - stream_gate_step_back
     - a stream gate takes over a new list while another bank stays
       pending, then a backward step to before the takeover, with frames
       checked against the list in force
   * - preempt_rx_limit
     - a preemptable frame received in pieces between express frames and
       dropped at INGRESS_LIMIT, and one refused at a class limit filled by
       the express frames received between its pieces
   * - mcast_pool
     - multicast to express and preemptable members with the pool at
       POOL_LIMIT, every copy of the next frame refused
   * - reset_commit_access
     - each reset alone at half load while a full staged commit holds the
       pipeline, a read in the first cycle after the core domain leaves
       reset (SLVERR) and in the first cycle with READY (version 0, commit
       aborted), and the first access after a host reset (host registers
       at reset, the commit completed)
   * - speeds_full
     - every port at its full rate with no egress oversubscribed, each
       source sending a fixed rotation of destinations: the 1 GbE ports
       into an uplink and the uplink over the 1 GbE ports, the CPU port in
       both directions, multicast, and express and preemptable traffic
   * - reset_host_commit
     - a host reset of 4,500 cycles, with the AXI4-Lite master reset with
       it, that meets a commit of a full FDB staging FIFO under traffic,
       20 cycles and 1 to 6 cycles after the request's response: frames
       forwarded during the reset, CONFIG_VERSION in the first read after
       it, COMMIT_STATUS clear, the committed entries in force, frames that
       arrive 4,096 cycles after the request forwarded by them, and a
       stream identification entry staged behind the marker cleared
   * - line_rate_ready
     - 600-byte and then 1,522-byte frames back to back at exactly the
       line rate on every port, all ports starting in one cycle, to a
       permutation of ports of the same speed, with transmit MACs that
       take beats while fewer than 256 bytes wait for their wire: receive
       tready never low
   * - gate_long_frame
     - a class open 2,000 ns (1 GbE) or 1,000 ns (10 GbE) in a 10,000 ns
       cycle, one frame of the class 100 bytes longer than the window's
       wire time and five 60-byte frames behind it: the short frames leave
       in their windows, the long frame is sent within a window or counted
       once in a drop counter of the egress port, and FREE_CELLS returns
       to its idle value
   * - commit_fdb_rate
     - 60-byte frames back to back at exactly the line rate on the express
       side of every port, each port sending to the next port of its speed
       from a random phase, and three commits of 64 static FDB entries in
       sets that hold no station, each staged under traffic once the
       previous commit is done. Receive tready of every context must be
       high in every cycle, and every commit must be done within 4,096
       cycles of its request, timed from the request write to irq_o
   * - commit_gate_burst
     - the traffic of commit_fdb_rate, one commit of 250 stream gate banks
       with two intervals of 10,000 to 12,000 ns from base 0, then six
       commits in a row that each latch one more bank, with the checks of
       commit_fdb_rate
   * - commit_full_rate
     - the traffic of commit_fdb_rate, one commit of a full staging FIFO in
       every unit, the bank of every port gate, 16 stream gate banks and
       the class maps of every MAC port, all for entries that no frame
       uses, then 14 commits of one table entry each, with the checks of
       commit_fdb_rate and the time of every commit given

2.1 Corner cases of the requirements
------------------------------------

The corner cases that the requirements name are exercised by the tests
listed below, in both builds. Unit tests that reach the same case are given
in the last column. A test of this table that fails is listed in
dv/tests/list.txt as a known issue.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Corner case
     - Top-level tests
     - Unit tests
   * - A base time in the past whose boundary coincides with the commit
     - gate_past_base (port gates, a boundary on the commit and on the
       reference time), stream_gate_past_base (stream gates, the change
       time against COMMIT_TIME)
     - gcl change, gcl cc_random
   * - The time base stepped backward while a list runs
     - gate_step (port gates, -300 us and -1 s, and back to before the
       base), stream_gate_step (stream gates, -300 us and -10 s)
     - gcl step, gcl realign, gcl hold_step, psfp all, psfp realign
   * - Sequence wrap at 16 bits inside the history window, and the
       recovery reset timeout
     - stream_recovery (random losses, reorders and duplicates across the
       wrap, the timeout and the scan), stream_close_copies (close copies
       across the wrap, numbers just behind it, the timeout just before
       and after it)
     - frer wrap, frer timeout, frer scan
   * - A frame preempted repeatedly, then dropped at a buffer threshold
     - preempt_threshold (preempted on transmit, its copy refused at a
       class limit), preempt_rx_limit (received in pieces, then dropped
       at INGRESS_LIMIT or refused at a class limit)
     - buf thresholds
   * - Multicast to express and preemptable ports with the buffer at its
       threshold
     - mcast_threshold (port and class limits at stopped members, with
       preemption active on every other port), mcast_pool (the pool limit,
       set from the spare cells read while idle), limits (broadcast at a
       pool limit of 0)
     - buf mcast_burst, buf thresholds
   * - Each reset alone in mid-traffic with a commit in flight, and an
       access in the first cycle after each reset ends
     - reset_commit_access (both at once), commit_reset (each reset
       alone during a commit under light traffic), reset_fence and
       reset_cut (an access in the first cycle after each reset),
       reset_core and reset_host
     - regs host_reset, regs core_reset, regs host_commit
   * - Line rate across speeds, 64 to 1,522-byte frames
     - throughput (ports of one speed), speeds (uplink fan-out at 70%),
       speeds_full (every port at full rate), line_rate_ready (equal
       frames in phase, receive tready), commit_fdb_rate,
       commit_gate_burst and commit_full_rate (minimum frames while
       commits run, receive tready)
     - buf mcast_burst, sched rate

3 Cases without a test yet
==========================

The cases below of the stream gate change time unit have no directed test.
The random-commit test may meet them, but no run is known to have done so.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - What is to be checked
   * - A commit done while change times of an earlier commit are in flight
     - the jobs in flight end on the earlier reference, and the gates of
       the earlier commit not yet started take the later one (known
       issues, section 5)
   * - A step while 256 change times are being computed
     - every gate left pending gets its change time again within 2,048
       cycles of the end of the realignment
   * - A takeover in the cycle in which a recomputed change time is stored
     - the takeover stands and no change time or placement remains for the
       gate

4 Cover points
==============

The points below are covergroups of the top-level testbench
(dv/tb/sdr_tb_cover.svh), sampled by the environment from what it sees at the
ports, from the counters it reads at the end of a test and from its own
model. ``make coverage`` reports the hits of every bin per build, and a bin
without a hit fails the target unless it is listed in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Cover point
     - Covergroup and bins
     - Sampled when
   * - Every ingress drop reason and every admission drop reason at least
       once per build
     - cg_drop, one bin per reason (MAC_ERR, RUNT, OVERSIZE, NO_CELL, CUT,
       POOL, PORT_LIMIT, CLASS_LIMIT, NO_QENTRY)
     - a drop counter of any port reads above zero at the end of a test
   * - Frames of 65 to 96 bytes with a one-beat tail cell on every port
     - cg_tail_cell, one bin per port
     - a frame of 65 to 96 bytes without an error flag ends on the receive
       interface of that port
   * - A multicast frame whose copies finish in the same cycle
     - cg_mcast_end, same_cycle
     - two or more transmit interfaces take the same last beat in one cycle
   * - A learn into a full set, a station move and an aging removal
     - cg_fdb, learn_full, station_move, aging_removal
     - LEARN_FAIL reads above zero, a source address arrives on a port other
       than its last one, or the model's dynamic entries shrink with no
       commit or core reset (polled every 1,024 cycles)
   * - A commit that holds descriptors while frames wait, and each reset
       alone during it
     - cg_commit, frames_waiting, core_reset, host_reset
     - a commit is requested with frames in flight, or one reset alone is
       applied while the model holds a commit open
   * - A preemptable transmit frame stopped by the MAC merge and resumed
     - cg_resume, one bin per MAC port
     - the MAC merge model of the port preempted a frame and the test ended
       with its traffic drained

5 Formal proofs
===============

``make formal`` runs SymbiYosys on small instances of eight modules. Each
proof has a harness in formal/ that drives the module from free inputs,
constrained only by the rules of its users, and checks immediate assertions.
The abc pdr engine proves them for every reachable state. The smtbmc engine
(yices) proves the others by k-induction, with the invariants that make them
inductive asserted as well. Both kinds of result are unbounded at the stated
sizes. A proof that fails, times out or ends undecided fails the target. The
proofs run ``JOBS`` at a time, and each has a time limit in its .sby file.

The proofs are listed below. Times were measured in one run of ``make formal
JOBS=3`` from an empty build folder on an 8-core host with a load average of
about 40. Each is given as wall-clock time and as the process time that
SymbiYosys reports. The whole target took 1,187 s. Its process times add up
to 531 s, so on an idle host with three jobs it is bound by the allocator
proof, about 260 s. The time limits (2,400 s for the four pdr proofs of
sdr_buf, 600 s for the others) only guard against a hang.

.. list-table::
   :header-rows: 1
   :widths: 16 22 44 10 8

   * - Proof
     - Module and size
     - Property
     - Result
     - Time
   * - sdr_fifo depth4, depth3
     - sdr_fifo with 4 and with 3 entries of 2 bits
     - A word chosen by the solver leaves exactly once, unchanged, after
       every word that entered before it. Every other word carries a
       different value, so a lost, repeated or early word shows as a
       mismatch. A flush may drop it. A full FIFO that is read is not full
       in the next cycle.
     - pass, pdr
     - 22/4 s and 8/1 s
   * - sdr_stage_fifo depth3, depth4
     - sdr_stage_fifo with 3 and with 4 entries of a marker bit and 2 data
       bits
     - As for sdr_fifo, except that a drop may remove the chosen entry only
       while no marker has entered at or after it. After a drop the count
       equals the entries up to and including the last marker. While such
       an entry is stored after the cycle's read, the output is valid in the
       next cycle, drop or not. A full FIFO that is read is not full in the
       next cycle.
     - pass, pdr
     - 15/2 s and 63/10 s
   * - sdr_buf_alloc cells3
     - sdr_buf_alloc with 3 cells, an allocation cache of 1 and release
       FIFOs of 2
     - A cell handed out is neither held by the user nor waiting in a
       release FIFO. Free plus used cells equals the pool. Free cells equal
       the fresh cells left plus the free list plus the cache. Used cells
       equal the cells held plus those released but not yet returned.
     - pass, pdr
     - 1,186/257 s
   * - sdr_buf_qfree entries4
     - sdr_buf_qfree with 4 queue entries, a cache of 2 and a return FIFO
       of 3
     - An entry handed to the enqueue engine is not in use. The free list
       uses the next-entry RAM only in its free slots and writes only the
       next field of free entries. Free entries plus entries in use equal
       the entry count.
     - pass, pdr
     - 146/25 s
   * - sdr_buf_queue entries3
     - sdr_buf_queue with 3 queue entries, 3 cells, one port with two
       queues and two contexts, and sdr_buf_qfree replaced by free outputs
     - A frame chosen by the solver is queued once, stays behind fewer
       frames than its queue holds, and is dequeued after every frame queued
       before it in its queue and never before. Every other frame has
       another head cell. Its head record is valid within 4 cycles of it
       reaching the head. The queues hold exactly the entries in use. A
       dequeue returns an entry in use, an enqueue links behind an entry in
       use, and every cycle that the free list may use the next-entry RAM
       is free of queue accesses.
     - pass, pdr
     - 379/74 s
   * - sdr_buf_ref once
     - sdr_buf_ref with 2 cells, a done FIFO of 1, a release FIFO of 2 and
       counts of 2 or 3 copies
     - A multicast frame chosen by the solver is released only after the
       last of its copies has finished, and only once. Its count reaches
       zero, and its release is pushed, exactly when the compute stage
       counts its last copy.
     - pass, pdr
     - 427/83 s
   * - sdr_frer_lane vector4, vector1, match, timeout
     - sdr_frer_lane with one recovery function: vector recovery with a
       history of 4 and of 1, match recovery, and vector recovery with a
       history of 4 and a RESET_TIMEOUT of 1 us
     - A number chosen by the solver never passes twice while it is within
       the history: after it passed, it may pass again only after a
       take-any start or once a number at least HISTORY ahead of it has
       passed (under match recovery, any other number). All 16-bit numbers
       are covered, so the wrap is included. A take-any start happens only
       on a take flag, a fresh function or the reset timeout, and always at
       the timeout.
     - pass, k-induction depth 12
     - 113/20, 66/13, 80/15 and 145/27 s
   * - sdr_table_mode stage3
     - sdr_table_mode with an init sweep of 4, up to 3 staged entries a
       commit, DRAIN_MAX 4 and COMMIT_MAX 8
     - A descriptor enters with none or all of the entries of the last
       commit applied, no descriptor is in the pipeline while entries are
       applied, and exactly one mode is active. A commit returns to run
       within DRAIN_MAX + COMMIT_MAX + 1 cycles of its token (13 cycles).
     - pass, pdr
     - 4/0 s

The allocator's user takes a cell only while one is offered, links only
cells it holds and is not releasing, releases chains of one or two linked
cells that it holds, keeps an offer unchanged until it is accepted, and
drops every cell at reset. Successor reads are free. Because sdr_buf_alloc
takes its pool size from the package, the proof edits its own copy of
sdr_pkg to SDR_NUM_CELLS 3, SDR_CELL_W 2 and SDR_CELL_CNT_W 2, and the harness
stops at elaboration if that copy was not cut down. Three cells is the
smallest pool in which a release meets a free list that is not empty, so the
link write that appends to the list is exercised. Two-cell chains are the
longest that the harness releases.

The queue manager is proved in two parts, because with sdr_buf_qfree inside
the proof did not finish within 240 s at 4 entries. The sdr_buf_qfree proof
assumes of its user what the sdr_buf_queue proof shows: an entry is taken
only by a busy enqueue engine and never in a free-list slot, an entry is
returned only while in use, once, in a cycle without a take and after a
dequeue accepted while ret_room_o was high, and the queues write only the
next field of an entry in use. The sdr_buf_queue proof in turn assumes what
the sdr_buf_qfree proof shows: the entry taken is not in use, and free-list
writes touch only free entries in free slots. Its scheduler dequeues only a
queue with a valid head record for an idle context, and both proofs keep
every offer unchanged until it is taken. Both edit their copy of sdr_pkg to
the stated numbers of entries and cells. The real cache is 8 entries deep
and its return FIFO 4, so the proof of sdr_buf_qfree runs at reduced depths
through its parameters.

The reference count proof allows every count, copy-done event and release
for other frames, including events that a correct queue manager never sends.
The tracked frame's count arrives once, its copies finish only after the
count was taken, and its head cell belongs to no other frame. That each
event reaches the compute stage, and so that the release follows within a
bound of the last copy, is not proved. The bound task of sdr_buf_ref.sby
(release within 24 cycles of the last copy, while releases are taken and no
count or copy arrives) did not finish within 900 s under abc pdr. Without
the last of these assumptions, k-induction to depth 40 failed its induction
step from an unreachable state, and its base case did not finish within
400 s. The task is not in ``make formal``. The release
itself is checked in simulation by the drain checks of the unit and
top-level tests.

The recovery proof is made on sdr_frer_lane, the smallest module that holds
the recovery decision. The state of the function is held in the harness and
handed to the next operation, which is what the banks and the forwarding of
sdr_frer_state do. Operations are at least three cycles apart, and the
monotonic time never moves back. The banks, the forwarding and the take-any
flags of sdr_frer_state are not in the proof and are checked in simulation
(a_state_kept, a_trk_once).

The mode sequencer is proved with a model of its owning unit. The unit takes
descriptors and tokens only in run, keeps pipe_busy_i high while a
descriptor is in its pipeline, applies staged entries only in commit, and
raises commit_end_i only after the last staged entry. Its pipeline drains
within DRAIN_MAX cycles of the token and its commit ends within COMMIT_MAX
cycles. Under these assumptions the commit bound is exact: a bound one cycle
shorter fails. The bound of a real commit follows by putting in the drain
and apply times of the owning unit (for example 64 staged FDB entries at one
every two cycles).

The properties also run in simulation as the concurrent assertions below.
The tracked-copy, tracked-frame and tracked-number assertions follow one
item at a time through the unit: the next one that arrives while none is
tracked.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Formal property it mirrors
   * - sdr_fifo a_full_drains
     - a full FIFO that is read is not full in the next cycle
   * - sdr_fifo a_ptr_count
     - the pointer and count relation on which order rests; the tracked
       word itself is checked only in the proof, and in simulation by the
       scoreboards end to end
   * - sdr_stage_fifo a_full_drains
     - a full FIFO that is read is not full in the next cycle
   * - sdr_stage_fifo a_drop_keeps_owned, a_counts
     - the count after a drop; the tracked entry is checked only in the
       proof
   * - sdr_stage_fifo a_owned_served
     - an entry up to the last marker is offered in the next cycle, drop or
       not
   * - sdr_buf_alloc a_pool_invariant
     - free plus used cells equals the pool
   * - sdr_buf_alloc a_free_parts
     - free cells equal fresh cells, free list and cache
   * - dv/buf cell ownership model
     - a cell handed out is not held; this is a testbench check, not an
       assertion in the unit
   * - sdr_buf_qfree a_out_count, a_ram_slot
     - free entries plus entries in use equal the entry count, and the
       free list uses the RAM only in its slots
   * - sdr_buf_queue a_entries_conserved, a_entry_free, a_entry_read_once
       (model)
     - queued plus free entries equal the entry count, an entry is taken
       while free and returned while in use
   * - sdr_buf_queue a_trk_inside, a_trk_order, a_trk_not_early,
       a_trk_head_bound
     - the tracked copy stays in its queue, leaves after every copy before
       it with its own head cell and entry, never earlier, and its head
       record is valid within 4 cycles of reaching the head
   * - sdr_buf_ref a_trk_done_counted, a_trk_release_last,
       a_trk_zero_at_last, a_trk_release_once
     - the tracked frame finishes no more copies than it has, its count
       reaches zero exactly at its last copy, and it is released only after
       its last copy, once
   * - sdr_frer_state a_trk_once
     - the tracked number of sequence recovery never passes twice within
       the history of its function, through the banks and the forwarding
   * - sdr_frer_lane a_vector_behind, a_vector_window, a_take_any
     - the per-operation part of the recovery proof
   * - sdr_table_mode a_token_in_run, a_one_mode, a_run_after_commit,
       a_commit_after_drain; sdr_frer a_take_in_run
     - tokens arrive only in run, one mode at a time, run follows a commit
       only at its end, a commit starts only after the drain with the
       pipeline idle, and sdr_frer takes descriptors only in run

5.1 Invariants of the requirements
----------------------------------

Free plus used cells equal 8,192 is proved for the allocator at 3 cells.
Free plus used queue entries equal the entry count, and frame order within
a queue, are proved for the queue manager at 3 entries and for its
free-entry cache at 4. A multicast
frame released only after its last copy, once, is proved for the reference
count engine. No sequence number passes recovery twice within its history is
proved for the recovery decision, not for the state banks around it. Commit
atomicity is proved for the mode sequencer against a model of its owner. The
exactly-once rule for frames from ingress to every destination port as a
whole has no proof. It is checked by the assertions below in every
simulation, at the top level and in the unit testbenches, as well as by the
scoreboard. The rows marked (model) are immediate assertions in a clocked
block that compare the unit with a model kept in simulation only
(associative arrays and queues under ``ifndef SYNTHESIS``), because no flop
of the design holds the fact they check. The others are concurrent
assertions on the unit's own state.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Part of the invariant it checks
   * - sdr_buf_adm a_vd_dest
     - a verdict that is not dropped names at least one port of the build
   * - sdr_buf_adm a_split_disjoint, a_split_union, a_split_subset,
       a_decided_once, a_walk_bound
     - the admitted and the refused ports of a frame are disjoint and make
       up its destination set, and every frame is queued or released
       exactly once
   * - sdr_buf_adm a_refuse_counted, a_count_refused
     - each refused copy raises exactly one drop event, at its port, and
       no other event is raised
   * - sdr_buf_queue a_enq_queue, a_enq_all
     - a frame enters the queue of each admitted port exactly once
   * - sdr_buf_queue a_deq_order, a_order_depth, a_entry_free,
       a_entry_read_once (model)
     - every queue gives its frames back in the order they entered, each
       queue entry is taken while free and read once
   * - sdr_buf_qm a_frame_new, a_start_once, a_start_multi, a_done_once,
       a_release_complete, a_release_chain, a_release_once,
       a_release_uncopied (model)
     - each admitted copy is read and finished exactly once, and its frame
       is released once, after the last copy, with its own chain
   * - sdr_buf_ref a_init_once, a_done_counted, a_count_read,
       a_release_at_zero (model)
     - a reference count never goes below zero, the count read or bypassed
       is the one left by the events before it, and cells are freed only at
       zero
   * - sdr_frer a_discard_counted, sdr_frer_out a_discard_marked
     - each frame discarded by recovery carries its drop flag and raises
       exactly one drop event
   * - sdr_frer_lane a_vector_behind, a_vector_ahead, a_vector_window,
       a_match_differs, a_take_any, a_inactive_kept
     - vector recovery passes a number only with its history bit clear and
       then sets it, match recovery passes only a number other than the
       last, and a take-any frame starts the history afresh
   * - sdr_frer_state a_take_allowed, a_timeout_due, a_started,
       a_match_new, a_vector_new, a_state_kept (model)
     - per function, no number passes twice between two take-any starts
       within the history, take-any follows only a reset, a commit that
       found the function unmapped or a timeout, and the state written back
       holds every number the model holds
   * - sdr_frer_scan a_expire_due
     - the background scan resets a function only after RESET_TIMEOUT, by
       an independent 64-bit compare

The models were tried against faults applied to copies of the units. Vector
recovery that ignored its history bit was caught by a_vector_behind (frer
vector, random), recovery state not forwarded between back-to-back frames
by a_take_allowed (frer back_to_back, same_function, random), and a
reference count without its write bypass by a_count_read (buf mcast_burst,
random). The proofs were tried the same way, each on a fault in a copy of
the sources made by its .sby script: vector recovery that ignored its
history bit failed sdr_frer_lane vector4, a frame RAM written in the wrong
cycle (the fault of mutant M07) failed sdr_buf_queue, a reference count
without its write bypass failed sdr_buf_ref once, and a commit bound one
cycle short failed sdr_table_mode.

5.2 Mutant proofs
-----------------

Four rows of the mutant table are proved equivalent instead of run against a
test. ``make mutants`` runs their proofs, named in the bench column as
``formal`` with the proof and its task, on the sources as they are. Every
proof reads its row of dv/mutants/table.tsv and fails when the row's old text
is no longer in its file. The miters of M08 and M43 build the mutated copy or
connection from the row's new text. Registers without reset are assumed to
power up alike in both copies of a miter, and every other assumption on an
input is an assertion of the RTL that runs in every simulation of the unit.

The proofs are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 9 17 44 20 10

   * - Mutant
     - Proof
     - Argument
     - Input constraint, asserted by
     - Result
   * - M08
     - sdr_buf_rd_m08 miter
     - A miter of sdr_buf_rd, with two contexts, and the mutant, on the same
       inputs. Every output and every register is equal in every cycle,
       except the mutated flag of an idle context. A start, the only way out
       of idle, sets the flag in both.
     - A grant goes only to a requesting context and a successor link only
       to a busy context that waits for one. a_gnt_requested and
       a_rsp_expected of sdr_buf_rd check these nets in every sdr_buf and
       top-level simulation.
     - pass, k-induction depth 2
   * - M30
     - sdr_fdb_m30 zone
     - The original and the mutated line differ only for source port 11,
       and only where the compare is read (a descriptor that is no token,
       not CPU-directed and from a unicast source). The proof shows on
       sdr_fdb of the zone build, with a small table, that such a
       descriptor never carries port 11. Without the assumption the proof
       fails. The backbone build is not proved.
     - Every descriptor taken is a token or comes from a port of the build.
       a_src_port of sdr_ing_arb, where descriptors are produced.
     - pass, pdr
   * - M32
     - sdr_gcl_walk_m32 miter
     - A miter of sdr_gcl_walk and the mutant with the same inputs. Every
       output and every register is equal in every cycle, except the mutated
       flag, which may differ only while the walker is idle. A restart, the
       only way out of idle, clears it in both.
     - none
     - pass, k-induction depth 4
   * - M43
     - sdr_frer_scan_m43 miter
     - A miter of two copies of sdr_frer_scan, whose init enables are the
       original and the mutated connection of the row, driven by the sweep of
       one sdr_table_mode, with four recovery functions and eight handles.
       Every output and every register outside the scan RAM is equal in
       every cycle. The original writes every RAM word in the first half of
       the sweep and the mutant in the second, both with zeros, and the scan
       stays idle until the sweep ends.
     - A commit writes the scan RAM only in commit mode. a_write_in_commit
       of sdr_frer_commit, where the write is produced.
     - pass, k-induction depth 3

M30 is not proved by a miter of two copies of sdr_fdb, which would need every
register and RAM word of the two shown equal. Its proof shows instead that
the original and the mutated line agree in every reachable state of the
original, which is enough for the two modules to take the same steps from
reset. Each miter was also run once on a copy with a fault that is not
equivalent (the M04 fault for M08, and for M43 an init enable that skips
half of the words), and its induction failed.

6 Coverage
==========

Every testbench is built once per run with ``--coverage-line
--coverage-user``, and dv/coverage.vlt turns line and branch points off in
dv/, so points are placed in the shipped RTL and the covergroups of the
testbench only. ``make test`` runs every line of dv/tests/list.txt on these
binaries, and each run writes its own coverage file. ``make coverage`` merges
the files of each testbench with ``verilator_coverage``, then the testbenches
together, and scripts/coverage_report prints a ``FIGURE`` line per RTL file
and a total for lines and for branches, and a ``COVER`` line per covergroup
bin of each build. ``make test coverage`` reports both from one set of runs.

The points are those of Verilator 5.052. A line point is placed on every
statement block. A branch point is placed on each arm of an ``if``, including
an implicit ``else``, and on each arm of the conditional operator. Case items
and the arms of an ``else if`` chain are counted as line points. A point is
counted once per source position, so a module elaborated by several benches or
parameter sets is counted once and is hit when any of them hits it.

The target fails when a run leaves no coverage file (a missing binary, a fatal
error or a time-out), when a test that is not a listed known issue fails, when
a line of the merged data cannot be parsed, when an RTL file has no points and
is not excluded, when a top-level build records no covergroup bins, or when a
total below 90% or a cover point bin without a hit is not listed in the known
issues. A listed miss is printed as ``KNOWN MISS`` and does not fail the
target, so CI runs the target and lands work with the miss on the list, in the
same way as a failing test marked ``known``. A listed known issue that fails
still contributes its points.

6.1 Exclusions
--------------

The files below are left out of the figures.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Files
     - Reason
   * - dv/
     - Testbenches, reference models and the behavioral models of the
       fakeram macros are not shipped RTL (dv/coverage.vlt).
   * - rtl/sdr_pkg.sv, rtl/sdr_frer_pkg.sv, rtl/sdr_gcl_pkg.sv,
       rtl/sdr_psfp_gate_pkg.sv, rtl/sdr_egress_pkg.sv
     - Verilator places no points in package functions, so these files
       have none. Their functions are not measured.
   * - rtl/sdr_buf.sv, rtl/sdr_switch_zone.sv, rtl/sdr_switch_backbone.sv
     - Instances only, no statements.
   * - rtl/sdr_switch.sv
     - Instances and continuous assignments only. Verilator places no
       points on continuous assignments.
   * - rtl/macros/sdr_fakeram.sv
     - Macro selection by ``generate`` only, no statements.

6.2 Measured figures
--------------------

``make coverage`` in one run of .ci/run on this tree merged the 464 runs of
the test list and gave the figures below.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - Hit
     - Points
     - Coverage
   * - Line
     - 1,604
     - 1,658
     - 96.74%
   * - Branch
     - 2,458
     - 2,492
     - 98.64%

Every cover point bin of the top-level covergroups was hit in both builds
except the NO_QENTRY drop reason, which is listed as a known miss. The files
below 90% in line or branch coverage in that run were sdr_buf_port,
sdr_fifo_ram, sdr_gcl_close, sdr_gcl_host, sdr_regs_cnt, sdr_regs_commit,
sdr_sched and sdr_time. That run counted sdr_psfp_gengine, which has no
coverage points, as an error of the target. It was excluded afterwards and
the report gave 0 errors on the same data. No test was added for these
files after that run.

7 Regression time
=================

CI runs ``make -k lint test elab formal mutants coverage`` through .ci/run,
and ``-k`` lets every target run to its end after a failure of another. The
testbenches are verilated one by one and their C++ is compiled by one make
with ``JOBS`` slots, so the long files of one bench overlap with the others.
Code that runs once, such as the setup of the coverage points, is compiled at
``-O0`` and the rest at ``-O1``. The sdr_sched bench was compiled at ``-O0``
before, which saved about 100 s of CPU in its build (187 s at ``-O1``) but
made each of its tests take 80 to 124 s instead of 1 to 8 s. Every bench is
built once, with coverage, and ``make test`` and ``make coverage`` report
from the same runs. The runs start longest first, in the order of the
measured times in dv/tests/times.txt.

7.1 Seeds
---------

A line of dv/tests/list.txt names a bench, a test and its seeds, and each seed
is one run. Every top-level test whose traffic is drawn from the seed runs on
two seeds at least in both builds. latency, stream_drops, stream_gate_cancel,
stream_gate_ext, stream_gate_step, stream_gate_step_back and stream_latent
send a fixed sequence and take only station addresses, EtherTypes and payload
bytes from the seed, so they run on one. Adding a test stays a one-line change.

7.2 Mutants
-----------

The mutant table, dv/mutants/table.tsv, holds 50 rows, M01 to M50. Each row
gives the unit, file, line, old and new text of one fault, and then either
the bench, test and seed that catch it, a proof (``formal``, section 5.2) or a
waiver with its reason. scripts/draw_mutants drew the lines with shuf and
picked each fault from the fixed operator list of scripts/mutate_line.py. A
fault is applied by scripts/apply_mutant.py at the line nearest the row's line
number that still holds exactly the old text.

``make mutants`` groups the rows by their bench. The rows of one bench run one
after another in a single copy of the sources, each restoring the file of the
row before, and the copies of different benches run in parallel. The copies
use the compiler cache of the main build, so a mutant recompiles the C++ files
that its fault changes and takes the others from the cache. In the sdr_buf
rows that was about half of the bench, because a changed module moves code
between the split output files. A row is killed when its test reports a
failure, an assertion fires or the cycle watchdog stops it. A build error or
a wall-clock time-out is not a kill. The run prints one line per row and the
counts of rows killed, proved equivalent, waived, not killed and not run, and
fails on a row that is not killed or not run, or on more than two waivers.

The table now gives 44 rows a catching test, four a proof (M08, M30, M32,
M43) and two a waiver (M14 and M39, listed in the known issues).

7.2.1 Restored rows
~~~~~~~~~~~~~~~~~~~

Eleven rows had left the table because their line was gone: M01, M02, M05,
M06, M20, M25, M26, M28, M33, M43 and M44. They are back with the fault that
was first drawn. Where the line had changed, the fault was put on the line
that now does the same job in the same unit. M26, M28 and M33 could not keep
their operator, because the compare or constant that the fault hit is gone
from every line that does the job, and the table below gives the form that
was taken instead.

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - Row
     - Drawn line and fault
     - Line and fault now
     - Caught by
   * - M01
     - sdr_egress_ctx, reset of hold_valid_q, the flag of the edited beat
       held for the word output: 1'b0 to 1'b1
     - sdr_egress_ctx, reset of active_q, the flag of the frame that the
       word unpacker holds: 1'b0 to 1'b1
     - egress edits 1
   * - M02
     - sdr_egress_ctx, ``emit = head_valid && can_out``: ``&&`` to ``||``
     - sdr_egress_ctx, the word step of the unpacker, ``move = active_q &&
       out_free && ...``: ``&&`` to ``||``
     - egress edits 1
   * - M05
     - sdr_ing_ctx, ``rel_valid_o = end_ready && !end_good &&
       (end_desc_q.ncells != '0)``: ``!=`` to ``==``
     - the same expression on the done stage, ``rel_valid_o = done_ready &&
       !done_good && (done.chain.ncells != '0)``: ``!=`` to ``==``
     - zone lengths 1
   * - M06
     - sdr_egress_ctx, ``pop = head_valid && can_out``: ``&&`` to ``||``
     - sdr_egress_ctx, the release of the slot of the beat read, ``free =
       read && (...)``: ``&&`` to ``||``
     - egress edits 1
   * - M20
     - sdr_regs_axil, ``d.read_only = (addr[5:2] == 4'hD)``: ``==`` to ``!=``
     - the same line, indented deeper
     - regs port_regs 1
   * - M25
     - sdr_sched_port, ``nowlat_q <= now_q + WIRE_W'(lat_q)``: ``+`` to ``-``
     - the same line, aligned differently
     - sched fit 1
   * - M26
     - sdr_regs_cnt, the read request of the bank of port p, ``rd_req_i &&
       (rd_port_i == SDR_PORT_W'(p))``: ``==`` to ``!=``
     - Banks now hold one kind of counter for every port, and the port picks
       a bank only between the two admission banks, by its low bit:
       ``port_bank(rd_id, rd_port[0])`` to ``port_bank(rd_id,
       !rd_port[0])``, the one-bit form of ``==`` to ``!=``
     - cnt random 1
   * - M28
     - sdr_regs_axil, ``irq_q[IRQ_DONE] <= 1'b1`` on a commit done: 1'b1 to
       1'b0
     - The bit is now set through a condition, ``irq_set[IRQ_DONE] =
       core_done_i && !core_fence_i``, which the fault replaces by 1'b0, so
       the bit is never set, as drawn
     - regs commit_irq 1 (new test)
   * - M33
     - sdr_streamid, ``commit_start = (mode_q == MODE_RUN) && ...``:
       ``==`` to ``!=``
     - The mode compare moved into sdr_table_mode, which four units share,
       so the fault stays on the commit line of sdr_streamid as the negated
       run flag, ``commit_token = !mode_run && ...``, the one-bit form of
       ``==`` to ``!=``
     - zone stream_id 1
   * - M43
     - sdr_frer, ``scan_req = !init_index_q[HANDLE_W-1]`` in the init
       sweep: ``!`` removed
     - sdr_frer, the init enable of sdr_frer_scan, ``.init_i (sweep &&
       !init_index[HANDLE_W-1])``: ``!`` removed
     - proved equivalent (section 5.2)
   * - M44
     - sdr_frer, ``rcvy_use = (phase_q == PH_ISSUE) && ...``: ``==`` to
       ``!=``
     - The phase compare is now the stage compare of the cycle in which the
       recovery state is used, ``.use_i (a_valid_q && (a_stage_q ==
       AT_USE))``: ``==`` to ``!=``
     - frer random 1

7.2.2 Moved rows
~~~~~~~~~~~~~~~~

Eight rows were moved earlier to the place where their logic now stands, each
with the fault exactly as drawn: the same operator on the same term. Only the
file, the line number and the names around the fault changed.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Row
     - Drawn in
     - Now in
   * - M09
     - sdr_egress_ctx, ``if (rewrite_q && i >= tag_at + 4 ...)``
     - sdr_egress_edit, ``if (rewrite && i >= rtag_at + 4 ...)``
   * - M14
     - sdr_ing_ctx, ``evt_in.valid = 1'b1``
     - sdr_ing_ctx, ``evt_o.valid = 1'b1``
   * - M17
     - sdr_egress_ctx, ``+ (push_tag ? SDR_LEN_W'(SDR_RTAG_BYTES) : '0)``
     - sdr_egress_edit, the same text
   * - M35
     - sdr_psfp_gwalk, line 381
     - sdr_psfp_gwalk, line 283, the same text
   * - M36
     - sdr_psfp_gwalk, ``realign_any = 1'b0``
     - sdr_psfp_gflags, ``rest_any = 1'b0``
   * - M41
     - sdr_psfp_gwalk, ``vis_high_eq_q <= now_i.sched[...] == ...``
     - sdr_psfp_gstep, ``vis_high_eq_q <= sched_i[...] == ...``
   * - M42
     - sdr_psfp_gwalk, ``alu_b_q <= alu_sub ? ~alu_b : alu_b``
     - sdr_psfp_galu, ``b_q <= sub_i ? ~b_i : b_i``
   * - M45
     - sdr_psfp_gwalk, ``(alu_sum_q[HALF_W-1:0] < param_q.ext)``
     - sdr_psfp_gstep, ``(alu_sum_i[HALF_W-1:0] < param_q.ext)``

The lowest-gate choices of sdr_psfp_gflags are now one function shared by the
change time, realignment and watch choices, so the initial value that M36
forced no longer belongs to the realignment choice alone. M36 now forces the
realignment output itself (``assign realign_any_o = realign_rest.any`` to
``1'b0``), which has the effect of the drawn fault and leaves the other
choices alone. It is caught by psfp realign, seed 1. An earlier form that
forced it to ``1'b1`` survived once the walk lanes registered the
realignment choice, because the launcher checks again that the chosen gate
is stale, so that form changes no behaviour. M05, M14 and M24 follow
their lines from sdr_ing_ctx into sdr_ing_frame, the same text.

The old text of M10, M11, M12, M19 and M38 occurs more than once in its file,
and the fault lands on the occurrence nearest the row's line. The reset of
the mode register that M11 was drawn on moved into sdr_table_mode, so M11 now
inverts the reset of the descriptor input stage of sdr_fdb.

Mutants of sdr_buf are caught by the sdr_buf testbench (buf random, seed 1)
and M27 by the sdr_sched testbench (one_at_a_time, seed 1) where the earlier
rows named a zone test, which saves a top-level build per row. The restored
rows use a unit testbench wherever one catches them, and only M05 and M33,
whose units have no testbench of their own, rebuild the zone bench.

7.2.3 Runs of the restored rows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The whole table ran in the .ci/run of this tree (43 killed, 4 proved
equivalent, 2 waived, 1 not killed, 0 not run). The one not killed was M36
in its forced-on form, which changes nothing once the walk lanes register
the realignment choice. It was drawn again as the forced-off form and
killed by psfp realign, seed 1, in a run of scripts/run_mutants on that row
alone (38 s). Before that, each restored
or changed row was run by ``scripts/run_mutants`` on a table of its own bench,
one row after another, at ``JOBS=2`` with the shared compiler cache, and gave
the results below. M39 was applied to a copy by hand and run against every
gcl test. CPU time is user plus system of the build and the run.

.. list-table::
   :header-rows: 1
   :widths: 10 30 30 30

   * - Row
     - Bench, test, seed or proof
     - Result
     - CPU (s)
   * - M01, M02, M06
     - egress edits 1
     - killed, M01 and M02 by a_last_bytes of sdr_egress_ctx
     - 79, 76, 66
   * - M20
     - regs port_regs 1
     - killed
     - 79
   * - M28
     - regs host_commit 1, then regs commit_irq 1
     - survived host_commit, killed by commit_irq
     - 91, 100
   * - M26
     - cnt random 1
     - killed
     - 54
   * - M44
     - frer random 1
     - killed
     - 80
   * - M43
     - frer init 1
     - survived, then proved
     - 80
   * - M25
     - sched fit 1
     - killed
     - 88
   * - M08, M30, M32, M43
     - the four proofs of section 5.2, in one run
     - proved
     - 2, 6, 12, 53
   * - M39
     - every gcl test and seed of the list, 19 runs, on one copy built by
       hand
     - survived every run, waived
     - not timed
   * - M05
     - zone lengths 1
     - killed by the cycle watchdog
     - 708 build, 111 run
   * - M33
     - zone stream_id 1
     - killed, the commit did not complete
     - 796 build, 18 run

7.3 Measured time
-----------------

The parts of a CI run were timed one by one with ``/usr/bin/time`` on the
8-core development host, at ``JOBS=3``, with an empty compiler cache, while
other jobs kept the host's load average between 13 and 46. Under that load a
process got as little as a seventh of a core, so the wall times below are
several times those of an idle host, and the CPU time (user plus system) is
the figure to plan with. The builds were made by the commands of the
Makefile before the bench builds were merged into one make, the zone and
backbone benches without coverage and the unit benches with it.

.. list-table::
   :header-rows: 1
   :widths: 34 36 15 15

   * - Part
     - Command
     - CPU (s)
     - Wall (s)
   * - Lint, both builds
     - ``make lint``
     - 41
     - 216
   * - Elaboration, both builds
     - ``make elab``
     - 87
     - 357
   * - Formal proofs, when ``make formal`` ran five of the 13 it runs now
     - ``make formal``
     - 94
     - 573
   * - Zone testbench, without coverage
     - ``make tb_zone/Vsdr_tb_top``
     - 372
     - 194
   * - Backbone testbench, without coverage
     - ``make tb_backbone/Vsdr_tb_top``
     - 288
     - 224
   * - Unit testbenches with coverage (buf, sched, egress, gcl, psfp, cnt,
       regs, frer)
     - ``make tb_<unit>/Vsdr_<unit>_tb``
     - 133, 274, 88, 154, 173, 42, 106, 58
     - 212, 320, 130, 377, 294, 92, 277, 160
   * - Zone tests without coverage (smoke, static, burst, learn, cpu,
       lengths, reset_host, commit_reset, throughput, reset_core, seed 1)
     - ``Vsdr_tb_top +test=T +seed=1``
     - 9, 16, 20, 28, 28, 79, 24, 21, 31, 102
     - 55 to 597
   * - Zone tests with coverage (smoke 1 and 7, learn 1 and 2, static 1
       and 2, gate_dense_list 1 and 2, gate_express_window 1 and 2,
       commit_reset 1, limits 1)
     - ``scripts/run_tests run``
     - 15, 16, 50, 45, 30, 26, 101, 101, 60, 65, 36, 14
     - 77 to 692
   * - Unit tests with coverage: buf, egress and regs (35 runs), sched at
       ``-O0`` and gcl (34 runs), cnt (10 runs), psfp and frer (44 runs)
     - ``scripts/run_tests run``
     - 71, 219, 13 and 58 in all
     - 636, 1,130, 32 and 97 in all
   * - One zone mutant, whole copy at ``-O0`` (old scheme, M03)
     - ``scripts/run_mutants``
     - 226 build, 0.1 run
     - 980
   * - One sdr_psfp mutant, whole copy at ``-O0`` (old scheme, M35)
     - ``scripts/run_mutants``
     - 69 build, 15 run
     - 446
   * - Ten sdr_buf mutants in one shared copy (M03 to M29)
     - ``scripts/run_mutants``
     - 24 to 115 per build, mean 47, runs below 7
     - 208 to 296 per build

The build of all ten benches with coverage by one make (``make benches``),
after the last merge and with a compiler cache that already held part of the
objects, took 2,874 s of CPU and 1,461 s of wall time at ``JOBS=3``, with the
load average near 30.

The formal run above failed: the 480 s limit of the sdr_buf_alloc proof is
wall time, and under this load the proof ran out of it.

Coverage slows the top-level tests by a factor of 1.71 to 1.86 (smoke,
learn, static and commit_reset on seed 1 above). The binaries are still built once with coverage, because the
other way, a second build of each bench and a second run of every test for
coverage, costs more than the slowdown.
