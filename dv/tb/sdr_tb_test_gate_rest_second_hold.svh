// =============================================================================
// sdr_tb_test_gate_rest_second_hold.svh : released rest met by a later hold
// =============================================================================

class sdr_tb_test_gate_rest_second_hold extends sdr_tb_test_gate_rest;

  localparam longint CYCLE_NS = 40_000;
  localparam longint HOLD_ADVANCE = 485;
  localparam longint OPEN_AT = 7_887;
  localparam longint FIRST_HOLD = 9_000;
  localparam longint FIRST_RELEASE = 9_544;
  localparam longint SECOND_HOLD = 21_544;
  localparam longint SECOND_RELEASE = 21_839;
  localparam int EXPRESS_LEN = 1_500;
  localparam int SWEEP = 8;

  // class 7 lengths, swept by loaded cycle, leave rests of about 70 to 230 bytes
  localparam int LENGTH_FIRST = 780;
  localparam int LENGTH_STEP = 20;

  // class 6 frames reach their source port back to back over this span
  localparam longint EXPRESS_FROM = 1_500;
  localparam longint EXPRESS_TO = SECOND_RELEASE + 3_000;

  int rests_across;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // Class 7 is preemptable and class 6 is express. Class 7 opens 1,113 ns
  // ahead of a set-and-hold entry at 9,000 ns whose hold rises 485 ns
  // before it, so the class 7 frame that waits for the opening is stopped
  // by the list hold. A set-and-release entry opens class 7 again from
  // 9,544 to 21,544, where a second set-and-hold entry closes it for the
  // rest of the cycle. The class 6 queue fills while class 6 is closed and
  // is fed at line rate across the second hold, so the MAC keeps the rest
  // behind back-to-back express frames. The rest must then be parked again
  // by the second hold and wait for a class 7 window. Every other cycle is
  // left empty.
  virtual task body();
    longint first_cycle;

    env.watchdog = 2_500_000;
    env.learn_stations();
    start_gate_checks();
    for (int p = 0; p < TB_NMAC; p++) begin
      sdr_tb_gate_list list = new();
      if (!TB_CFG.port_10g[p]) continue;
      list.enable = 1'b1;
      list.add(8'h00, OPEN_AT);
      list.add(8'h80, FIRST_HOLD - OPEN_AT);
      list.add(8'h40, FIRST_RELEASE - FIRST_HOLD, sdr_tb_gate_list::OP_HOLD);
      list.add(8'hC0, SECOND_HOLD - FIRST_RELEASE, sdr_tb_gate_list::OP_RELEASE);
      list.add(8'h40, SECOND_RELEASE - SECOND_HOLD, sdr_tb_gate_list::OP_HOLD);
      list.add(8'h40, CYCLE_NS - SECOND_RELEASE, sdr_tb_gate_list::OP_RELEASE);
      list.cycle_time      = CYCLE_NS;
      list.hold_advance    = HOLD_ADVANCE;
      list.release_advance = 0;
      list.set_base(0);
      setup_port(p, list, 8'h80);
    end
    commit_gates();
    wait_takeover();

    first_cycle = (now_sched() / CYCLE_NS + 2) * CYCLE_NS;
    for (int w = 0; w < SWEEP; w++) begin
      longint start = first_cycle + 2 * w * CYCLE_NS;
      wait_sched(start - 4_000);
      for (int p = 0; p < TB_NMAC; p++) begin
        int length = LENGTH_FIRST + w * LENGTH_STEP + $urandom_range(LENGTH_STEP - 1, 0);
        if (!TB_CFG.port_10g[p]) continue;
        void'(arrive(mac_peer(p), p, length, 7, 1'b1, start + 1_000));
        for (
            longint at = EXPRESS_FROM + frame_ns(p, EXPRESS_LEN);
            at <= EXPRESS_TO;
            at += frame_ns(p, EXPRESS_LEN)
        ) begin
          void'(arrive(mac_peer(p), p, EXPRESS_LEN, 6, 1'b0, start + at));
        end
      end
    end
    env.wait_drain(400_000);
    show_frames(8'h80, CYCLE_NS);
    count_rests_across();
    finish_rest_checks(7);
  endtask

  // A class 7 frame whose last fragment ends after the second hold rose
  // shows that the express frames kept its rest in the MAC across that hold.
  function void count_rests_across();
    for (int p = 0; p < TB_NMAC; p++) begin
      foreach (env.gm.sent_class[p][k]) begin
        longint start = env.gm.sched_of_cycle(env.gm.sent_wire_start[p][k]);
        longint stop = env.gm.sched_of_cycle(env.gm.sent_end[p][k]);
        longint base = (start / CYCLE_NS) * CYCLE_NS;
        if (env.gm.sent_class[p][k] != 7 || !env.gm.sent_pre[p][k]) continue;
        if (stop - base >= SECOND_HOLD - HOLD_ADVANCE) rests_across++;
      end
    end
    env.report.figure("rests_across_second_hold", real'(rests_across));
    if (rests_across == 0) begin
      env.report.error("no class 7 rest was still unsent when the second hold rose");
    end
  endfunction

endclass
