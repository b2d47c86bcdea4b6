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

Every test runs from random initial state (``--x-initial unique`` and
``+verilator+rand+reset+2``) with assertions on, under a cycle watchdog, on a
fixed seed listed in dv/tests/list.txt.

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
     - core reset alone in mid-traffic, first access after it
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
     - every port at line rate, minimum and mixed sizes, no drop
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
   * - regs ts
     - timestamp FIFO order, latches, overflow and interrupts
   * - regs misc
     - shapers, LATENT_STATUS, realign status and owner interrupts
   * - regs host_reset, regs core_reset
     - staged entries behind the marker dropped by a host reset, a commit
       aborted by a core reset
   * - regs host_commit
     - a host reset in the cycle after a commit request, before its markers

3 Cases for units not built yet
===============================

The cases below wait for their units. Each becomes a directed test in the
landing that builds the unit.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Case
   * - sdr_gcl, sdr_sched
     - Shared gate windows with both sides loaded, preemption active and not
       active; the MAC model checks that no byte is on the wire after a
       close.
   * - sdr_gcl
     - Dense lists of short slots with classes open across many entries,
       carrying maximum-length frames at full rate, with no drop.
   * - sdr_gcl
     - A base time in the past whose boundary coincides with the commit, and
       a maximum-length frame in flight across a config change.
   * - sdr_gcl
     - A committed list with a base time far ahead: admin writes return
       SLVERR until it has taken over, and a cancel withdraws it.
   * - sdr_gcl, sdr_psfp
     - Backward and forward time steps while port and stream gate lists run;
       the realignment bound is measured.
   * - sdr_gcl, sdr_sched
     - Synchronized express window openings on every port with preemptable
       traffic; the express wait is measured against the minimum fragment
       plus 16 cycles.
   * - sdr_psfp
     - Random commits with full staging near stream gate edges, and meters
       at exactly CIR across commits.
   * - sdr_psfp
     - A backward step of 10 s under a conforming metered stream; no frame
       turns red.
   * - sdr_psfp
     - A preemptable frame held by its sender across several stream gate
       intervals is judged at its last-beat time.
   * - sdr_frer
     - A commit adds a handle to a recovery function between two copies of
       one sequence number; the second copy is discarded. A function with no
       handle before the commit starts by taking any number.
   * - sdr_frer
     - Sequence wrap at 16 bits inside the history window, and the recovery
       reset timeout.
   * - sdr_buf, sdr_gcl
     - A frame preempted repeatedly, then dropped at a buffer threshold, and
       multicast to express and preemptable ports with the buffer at its
       threshold.

4 Cover points
==============

The runs must reach the points below. They are read from the test output and
the assertions; coverage collection is not built yet.

* Every ingress drop reason and every admission drop reason at least once
  per build.
* Frames of 65 to 96 bytes with a one-beat tail cell on every port.
* A multicast frame whose copies finish in the same cycle.
* A learn into a full set, a station move and an aging removal.
* A commit that holds descriptors while frames wait, and each reset alone
  during it.
* A preemptable transmit frame stopped by the MAC merge and resumed.
