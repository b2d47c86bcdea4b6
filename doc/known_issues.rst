============
Known issues
============

Each entry below names a feature that is not built yet, a check that is not
run, a target that is not measured, or a weakness found by a probe or by
reasoning, with its reason. No test in dv/tests/list.txt is currently marked
as a known failure.

1 Features not built
====================

The features below are specified in doc/interface.rst but have no RTL yet.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Effect today
   * - Stream identification, PSFP and FRER
     - Descriptors pass the stream branch through a FIFO as frames of no
       stream. Their registers and tables return SLVERR.
   * - Gate engine (sdr_gcl)
     - Every gate input of sdr_sched is tied open with an unbounded time to
       close and no hold, so hold_req_o is never asserted at the top level.
       Shapers, overrun prevention with the partial fit and hold are tested
       in the sdr_sched unit testbench only.

2 Checks not run
================

The checks below are not part of make lint test elab mutants yet.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Reason
   * - Coverage, formal proofs, Murphi models
     - They join once every unit runs at the top level.
   * - Timing at 575 MHz is missed
     - make synth on the zone build (run once, outside CI, 72 minutes) gives
       1.25 million cells and 104 macros, and a worst setup slack of
       -1,225 ps at the slow corner before placement (-475 ns total over 830
       endpoints). The worst paths are the pending-increment sums of the
       sdr_regs counter banks (15 lanes summed in one cycle, -1,225 ps), the
       64-bit counter add (-313 ps), the host reset used as data in the
       AXI4-Lite slave (-1,105 ps), the port cell count of sdr_ingress
       (two contexts and a three-operand add in one cycle, -588 ps) and the
       one flop that drives the write enable of all 64 data macros in sdr_buf
       (-445 ps). sdr_fdb, sdr_sched, sdr_egress and sdr_time meet the clock
       with about 700 ps to spare. The backbone build was not synthesized.
   * - make synth stops on the FDB staging FIFO
     - The flow refuses arrays over 4,096 bits, and the FDB staging FIFO is a
       flop array of 65 x 89 bits. The figures above were taken with
       SYNTH_MEMORY_MAX_BITS=8192 given on the command line.
   * - Area
     - sdr_ingress (318,000 cells), sdr_egress (280,000) and sdr_regs
       (256,000) hold most of the design in flops: per-context FIFOs and
       descriptor copies, per-context beat FIFOs, and per-counter pending
       increments.
   * - sdr_egress area target missed
     - With per-frame fields moved to a side FIFO and the unpack register
       removed, a generic Yosys run on sdr_egress alone (synth -flatten, no
       Liberty) gives 35,695 flops and 152,459 cells, against 40,429 flops
       and 150,038 cells before, so the timestamp logic took back what the
       flops saved. The beat FIFOs hold 21,672 of the flops. Sizing the 1 GbE
       contexts at 2 beats needs the read engine of sdr_buf to start each
       context with its own FIFO depth in credits. make synth was not run.
   * - Layout (make pnr) and the gate-level test from X
     - Not run.
   * - Mutant M30 is not run
     - It turns a range guard on the source port number of sdr_fdb (port
       below 11) into port at most 11, and no build produces port 11, so no
       test can catch it and it is equivalent in context. It is not proved
       with eqy yet, and the two waivers that the mutant rules allow are
       taken by M08 and M14, so the row waits for that proof.
   * - Express wait behind a preemptable frame
     - The target of the minimum fragment plus 16 cycles is not measured:
       the preempt test counts preemptions but does not time the wait.

3 Weaknesses
============

The weaknesses below were found by the unit designers' own probes or by
reasoning. None of them fails a test today.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
   * - sdr_buf queue manager
     - Free queue entries come back from the free list at one every two
       cycles, because each pop reads the one-port next RAM. A burst that
       meets recycled entries is admitted at that rate, and its refusals come
       late. Only the case of an entirely free pool restarts the fast fresh
       pointer.
   * - sdr_buf queue manager
     - A verdict takes 6 cycles to a valid queue head, and a broadcast's
       first copy waits until every copy is decided.
   * - sdr_buf cell store
     - Releases have the lowest priority on the link RAM, and only the link
       RAM budget bounds their wait.
   * - sdr_fdb
     - A commit applies one staged entry every two cycles (read the set, then
       write it), so 64 entries hold descriptors for about 136 cycles.
   * - sdr_sched
     - A port waits 12 cycles between dispatches.
   * - sdr_regs
     - Counters trail their events by up to about 70 cycles. A write taken by
       the core just before a host fence takes effect without a response, and
       a commit accepted in the last cycle before a core fence is refused
       with SLVERR instead of being reported as aborted.
   * - sdr_ingress
     - About 2,700 flops per receive context, mostly the time stamps carried
       in the beat FIFO and two descriptor copies.
   * - Reference model
     - Learning order between ports whose frames finish together is free by
       the specification, so tests keep such races out of the stimulus
       instead of modelling both orders.
