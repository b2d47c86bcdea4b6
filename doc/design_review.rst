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
     - not yet written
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
     - not yet written
   * - 3
     - With preemption not active, the express and preemptable dispatchers
       of one port each fitted a frame before the same close and started
       together, so the second ran past the close. With preemption active,
       the express frame also waited for the preemptable fragment.
     - high
     - Both dispatchers share a wire-free time per port. Without active
       preemption one frame starts at a time. With it, the express check
       adds the preemptable side's non-preemptable remainder.
     - not yet written
   * - 4
     - A 1 GbE list of 64 slots of 488 ns keeps class 0 open across 56 of
       them. A 16-entry lookahead capped its time to close at 7.8 us, so a
       1,000-byte frame never fitted and its queue overflowed.
     - high
     - A close search per class walks the list one entry per cycle up to the
       longest frame time and reports the span covered as a lower bound
       until it finds the close.
     - not yet written
   * - 5
     - A commit with 300 staged entries held descriptors for about 520 ns.
       A frame received inside its stream gate window met the gate closed,
       although both configurations pass it, and meters at exactly CIR
       turned frames red after the hold.
     - high
     - Stream gates and meters are evaluated at the frame's own reception
       time. Gate records keep the previous state, and the descriptor age
       at the gate is bounded below the minimum stream gate interval.
     - not yet written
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
     - not yet written
   * - 7
     - The host stages new entries while a commit drains unit by unit. The
       FRER unit took a map entry meant for the next commit after stream
       identification had finished, so frames saw a mix of two commits. A
       half-written admin list went live.
     - high
     - Every commit pushes a marker into each staging FIFO and latches the
       written admin banks. A write to a latched bank returns SLVERR.
     - not yet written
   * - 8
     - A host reset cleared the staged entries of a commit halfway through
       stream identification, while the version still incremented, so a
       half-applied commit stayed live. A core reset left other units'
       staged entries for a later, unrelated commit.
     - high
     - A requested commit owns its entries in the core domain and completes
       or aborts whole. A host reset clears only entries behind the last
       marker. A core reset flushes all staging and reports the abort.
     - not yet written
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
     - not yet written
   * - 10
     - A time step of -300 us with a stream gate at phase 100 us of a 1 ms
       cycle. The gate record said open until its next change, so frames
       passed a gate that should be closed, and realigning all 256 gates
       took about 170 us.
     - medium
     - A step marks every stream gate record stale, and frames that meet a
       stale gate are dropped and counted as gate-realigning. All gates
       realign within 32,768 cycles (57 us).
     - not yet written
   * - 11
     - Ten zone ports start express frames in one cycle. Round-robin express
       reads delayed the last first beat by 9 cycles, and a preemptable frame
       could start just before it, so the wait exceeded the minimum fragment
       plus 16 cycles.
     - medium
     - First beats of express frames take the buffer port ahead of other
       express reads, and the preemptable dispatcher starts nothing while an
       express frame is eligible on the port. The express path is at most
       15 + (E - 1) cycles, 25 in the zone build counting the CPU port.
     - not yet written

2 Second review of the plan
===========================

A second pass over the fixed plan worked six more cases. None of the six
held for the plan, and each is settled in the interface specification. They
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 10 26 16

   * - No.
     - Failing case
     - Severity
     - Held for the plan
     - Fix
     - Test or run
   * - 1
     - A commit adds a third member stream to a recovery function that
       already serves two. The plan reset the function to take-any because
       its mapped handles changed, so the next duplicate from an existing
       path was released.
     - high
     - no
     - A function keeps its history when its handles or parameters change.
       Only a function with no mapped handle before the commit starts with
       take-any.
     - not yet written
   * - 2
     - A forward time step of 1 s. The plan refilled meters by the schedule
       time, so every meter gained a full burst at once, and a backward step
       stopped refilling until the time caught up.
     - medium
     - no
     - Meters refill by the monotonic time, which steps and sets never
       change, sampled at the frame's last beat.
     - not yet written
   * - 3
     - A commit latches a list whose base time lies weeks ahead. The plan
       allowed admin writes again after the commit, so a list edited while
       pending went live half-written, and a wrong pending change could not
       be withdrawn.
     - high
     - no
     - Writes to a latched admin bank return SLVERR until its list has taken
       over and the bank has been refilled. GATE_CMD.CANCEL withdraws a
       pending change.
     - not yet written
   * - 4
     - A 2,048-byte frame at 1 GbE takes 16.6 us to arrive. With gates and
       meters evaluated at the first-beat time, its age at the stream gate
       exceeded the 10 us minimum gate interval, so its gate record no
       longer covered it.
     - medium
     - no
     - Stream gates and meters use the schedule and monotonic times sampled
       at the last beat. PTP timestamps keep the first-beat time.
     - not yet written
   * - 5
     - A core reset in mid-frame. On receive, the context took the next beat
       of the cut frame as a frame start and parsed payload as addresses. On
       transmit, the MAC still had the cut frame open and appended the next
       frame to it.
     - high
     - no
     - tuser.sof marks every first beat in both directions. After a reset a
       receive context discards beats until sof, and a sof in mid-frame ends
       the open frame as cut. Every transmitted first beat carries sof, so
       the MAC aborts any frame left open.
     - not yet written
   * - 6
     - rst_host_n is asserted asynchronously while a staging write is in
       flight. Core flops sampled a valid from host flops that were being
       reset in the same cycle and took a corrupt entry.
     - high
     - no
     - Each reset pin is synchronized, the domain's outputs are fenced for a
       cycle so the other domain ignores them, and then the domain reset is
       driven from a flop. Both pins low together reset both at once.
     - not yet written
