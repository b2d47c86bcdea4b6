// =============================================================================
// sdr_tb_test_gate_short_takeover.svh : shorter lists take over long ones
// =============================================================================

class sdr_tb_test_gate_short_takeover extends sdr_tb_test_gate_hold_order;

  localparam int ROUNDS = 4;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // Even rounds give 160 entries and odd rounds 12 to 40, of 32 to 140 ns
  // each, with random operations and one advance for hold and release.
  function sdr_tb_gate_list round_list(int round);
    sdr_tb_gate_list list = new();
    int entries = (round % 2 == 0) ? 160 : $urandom_range(40, 12);
    longint advance = longint'($urandom_range(2_900, 0));
    list.enable          = 1'b1;
    list.hold_advance    = advance;
    list.release_advance = advance;
    for (int i = 0; i < entries; i++) begin
      list.add(8'($urandom) | 8'h01, longint'($urandom_range(140, 32)),
               int'($urandom_range(sdr_tb_gate_list::OP_RELEASE, sdr_tb_gate_list::OP_SET)));
    end
    list.cycle_time = 0;
    foreach (list.interval[i]) list.cycle_time += list.interval[i];

    // The last entry of a short list is lengthened to the minimum cycle of
    // 1,000 ns, because a commit refuses a shorter one.
    if (list.cycle_time < 1_000) begin
      list.interval[entries-1] += 1_000 - list.cycle_time;
      list.cycle_time = 1_000;
    end
    list.set_base(longint'($urandom_range(int'(now_sched() / 2), 0)));
    return list;
  endfunction

  // Every port runs a list of 160 entries, and one commit replaces each
  // list by a short one with its base in the past, so the close search
  // meets the takeover past the new length. Longer lists then replace the
  // short ones. The hold is compared with each list in list order in every
  // cycle from 4,000 ns to 8,000 cycles after its takeover.
  virtual task body();
    sdr_tb_gate_list lists[TB_NMAC];
    longint          due     [$];
    bit              set     [$];
    longint          first;
    longint          check;
    longint          last;
    int              missed = 0;
    int              checked = 0;

    env.watchdog = 2_000_000;
    for (int round = 0; round < ROUNDS; round++) begin
      for (int p = 0; p < TB_NMAC; p++) begin
        lists[p] = round_list(round);
        write_bank(p, lists[p]);
        env.tx[p].pmac = 1'b1;
      end
      commit_gates();
      wait_takeover();
      first = env.cycle;
      env.wait_cycles(8_000);
      last  = env.cycle - 2;
      check = env.gm.cycle_of_sched(env.gm.sched_of_cycle(first) + 4_000, first);
      for (int p = 0; p < TB_NMAC; p++) begin
        order_events(lists[p], env.gm.sched_of_cycle(first), env.gm.sched_of_cycle(last),
                     64'h7FFF_FFFF_FFFF_FFFF, due, set);
        missed += misses(p, first, check, last, due, set);
        checked += int'(last - check + 1);
      end
    end
    env.report.figure("hold_cycles_checked", real'(checked));
    env.report.figure("hold_cycles_off", real'(missed));
  endtask

endclass
