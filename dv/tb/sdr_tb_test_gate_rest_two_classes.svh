// =============================================================================
// sdr_tb_test_gate_rest_two_classes.svh : rest parked with two recorded classes
// =============================================================================

class sdr_tb_test_gate_rest_two_classes extends sdr_tb_test_gate_rest;

  localparam longint CYCLE_NS = 20_000;
  localparam int PREEMPT_LEN = 1_500;
  localparam int EXPRESS_LEN = 300;
  localparam int SWEEP = 8;

  // The class 1 frame reaches its queue just after the opening. With both
  // frames queued ahead of it the port starts class 1 first, and the class
  // 2 frame then waits for the next cycle without a preemption.
  localparam longint CLASS1_AT = 3_000;

  // last byte of the class 6 frame at its source, swept by loaded cycle
  localparam longint ARRIVE_FIRST = 3_990;
  localparam longint ARRIVE_STEP = 20;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // Classes 1 and 2 are preemptable and class 6 is express. Class 2 is open
  // from 3,000 to 4,700 ns into the cycle, class 1 from 3,000 to 5,650 and
  // from 10,000 to 16,000. A 1,500-byte class 2 frame waits in the closed
  // entry, a 1,500-byte class 1 frame is dispatched behind it, and the class
  // 6 frame that preempts one of them arrives later in each loaded cycle.
  // Every other cycle is left empty, so a rest that waits for the next
  // class 2 window meets no new frame there.
  virtual task body();
    longint first_cycle;

    env.watchdog = 1_500_000;
    env.learn_stations();
    start_gate_checks();
    for (int p = 0; p < TB_NMAC; p++) begin
      sdr_tb_gate_list list = new();
      if (!TB_CFG.port_10g[p]) continue;
      list.enable = 1'b1;
      list.add(8'h00, 3_000);
      list.add(8'h46, 1_700);
      list.add(8'h42, 950);
      list.add(8'h40, 4_350);
      list.add(8'h42, 6_000);
      list.add(8'h00, 4_000);
      list.cycle_time = CYCLE_NS;
      list.set_base(0);
      setup_port(p, list, 8'h06);
    end
    commit_gates();
    wait_takeover();

    first_cycle = (now_sched() / CYCLE_NS + 2) * CYCLE_NS;
    for (int w = 0; w < SWEEP; w++) begin
      longint start = first_cycle + 2 * w * CYCLE_NS;
      wait_sched(start - 4_000);
      for (int p = 0; p < TB_NMAC; p++) begin
        longint express_at = ARRIVE_FIRST + w * ARRIVE_STEP + $urandom_range(ARRIVE_STEP - 1, 0);
        if (!TB_CFG.port_10g[p]) continue;
        void'(arrive(mac_peer(p), p, PREEMPT_LEN, 2, 1'b1, start + 1_300));
        void'(arrive(mac_peer(p), p, PREEMPT_LEN, 1, 1'b1, start + CLASS1_AT));
        void'(arrive(mac_peer(p), p, EXPRESS_LEN, 6, 1'b0, start + express_at));
      end
    end
    env.wait_drain(400_000);
    show_frames(8'h46, CYCLE_NS);
    finish_rest_checks(2);
  endtask

endclass
