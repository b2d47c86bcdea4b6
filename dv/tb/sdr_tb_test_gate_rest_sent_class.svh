// =============================================================================
// sdr_tb_test_gate_rest_sent_class.svh : rest parked behind a frame already sent
// =============================================================================

class sdr_tb_test_gate_rest_sent_class extends sdr_tb_test_gate_rest;

  localparam longint CYCLE_NS = 20_000;
  localparam int FIRST_LEN = 900;
  localparam int SECOND_LEN = 458;
  localparam int SWEEP = 8;

  // last byte of the first class 6 frame at its source, swept by loaded cycle
  localparam longint ARRIVE_FIRST = 3_760;
  localparam longint ARRIVE_STEP = 30;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // Classes 5 and 1 are preemptable and class 6 is express. Class 5 is open
  // from 3,000 to 4,500 ns into the cycle and from 10,000 to 16,000, class 1
  // from 3,600 to 4,500 and from 6,000 to 8,000, and class 6 from 3,000 to
  // 16,000. A 900-byte class 5 frame leaves the wire before a 458-byte
  // class 1 frame behind it is preempted by one or two class 6 frames,
  // whose dispatches push the estimated end of both classes past the
  // class 1 close. Class 1 then has room for the rest on its own, and
  // class 5 later on its own. The rest must go in a class 1 window. Every
  // other cycle is left empty.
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
      list.add(8'h60, 600);
      list.add(8'h62, 900);
      list.add(8'h40, 1_500);
      list.add(8'h42, 2_000);
      list.add(8'h40, 2_000);
      list.add(8'h60, 6_000);
      list.add(8'h00, 4_000);
      list.cycle_time = CYCLE_NS;
      list.set_base(0);
      setup_port(p, list, 8'h22);
    end
    commit_gates();
    wait_takeover();

    first_cycle = (now_sched() / CYCLE_NS + 2) * CYCLE_NS;
    for (int w = 0; w < SWEEP; w++) begin
      longint start = first_cycle + 2 * w * CYCLE_NS;
      wait_sched(start - 4_000);
      for (int p = 0; p < TB_NMAC; p++) begin
        longint express_at = ARRIVE_FIRST + w * ARRIVE_STEP + $urandom_range(ARRIVE_STEP - 1, 0);
        int     express_len = $urandom_range(1_500, 1_000);
        int     trailer_len = $urandom_range(500, 64);
        if (!TB_CFG.port_10g[p]) continue;
        void'(arrive(mac_peer(p), p, FIRST_LEN, 5, 1'b1, start + 1_300));
        void'(arrive(mac_peer(p), p, SECOND_LEN, 1, 1'b1, start + 2_000));
        void'(arrive(mac_peer(p), p, express_len, 6, 1'b0, start + express_at));
        if (w % 2 == 1) begin
          void'(arrive(mac_peer(p), p, trailer_len, 6, 1'b0,
                       start + express_at + frame_ns(p, trailer_len)));
        end
      end
    end
    env.wait_drain(400_000);
    show_frames(8'h62, CYCLE_NS);
    finish_rest_checks(1);
  endtask

endclass
