// =============================================================================
// sdr_tb_test_gate_change_lead.svh : long frames in flight across a change
// =============================================================================

class sdr_tb_test_gate_change_lead extends sdr_tb_test_sched;

  localparam int CHANGES = 3;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // Every port sends maximum-length class 3 frames back to back under an
  // always-open list. Each new list closes class 3 in its first entry, a
  // set-and-hold, at the first boundary after the lead, with its base in
  // the past.
  virtual task body();
    longint scale;
    env.watchdog = 3_000_000;
    env.learn_stations();
    start_gate_checks();

    for (int change = 0; change < CHANGES; change++) begin
      for (int p = 0; p < TB_NPORTS; p++) begin
        offer_classes(p, peer(p), TB_CFG.port_10g[p] ? 60 : 8, 95, 1518, 1518, 8'h08);
      end
      env.wait_cycles(2_000);
      for (int p = 0; p < TB_NMAC; p++) begin
        sdr_tb_gate_list list = new();
        scale = byte_ps(p) / 800;
        list.enable       = 1'b1;
        list.hold_advance = 2_000;
        list.add(8'hF7, 1_000 * scale + longint'($urandom_range(500, 0)),
                 sdr_tb_gate_list::OP_HOLD);
        list.add(8'hFF, guard_ns(p), sdr_tb_gate_list::OP_RELEASE);
        list.cycle_time = list.interval[0] + list.interval[1];
        list.set_base(longint'($urandom_range(1_000_000, 0)));
        write_bank(p, list);
        env.tx[p].pmac = 1'b1;
      end
      commit_gates();

      // the hold for the first entry must be up when the new list starts
      begin
        bit seen[TB_NMAC];
        int left = TB_NMAC;
        while (left > 0) begin
          env.wait_cycles(1);
          for (int p = 0; p < TB_NMAC; p++) begin
            if (seen[p] || now_sched() < env.gm.change_time(p)) continue;
            seen[p] = 1'b1;
            left--;
            if (!env.vif.hold_req[p]) begin
              env.report.error($sformatf(
                               "port %0d: hold_req_o is low when the new list starts with a set-and-hold entry",
                               p));
            end
          end
        end
      end
      wait_takeover();
      env.wait_drain();
    end
    finish_gate_checks();
  endtask

endclass
