============
Known issues
============

Each line names a feature that is not built yet, a test that fails, a target
that is missed, or a weakness found by reasoning, with its reason.

1. Open items
=============

The list below is current for the code in this repository.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Stream identification, PSFP and FRER are not built
     - Descriptors pass the stream branch through a FIFO as frames of no
       stream. Their registers return SLVERR.
   * - Gate engine (sdr_gcl), credit-based shapers, hold and overrun
       prevention are not built
     - Every gate input of sdr_sched is tied open with an unbounded time to
       close, and hold_req is never asserted.
   * - Timestamp FIFOs are not built
     - Egress timestamp requests from the CPU port are ignored.
   * - Coverage, formal proofs and layout are not run
     - They join once every unit runs at the top level.
