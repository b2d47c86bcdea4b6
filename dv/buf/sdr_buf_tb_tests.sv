// =============================================================================
// sdr_buf_tb_tests.sv : test sequences of the buffer testbench
// =============================================================================

package sdr_buf_tb_tests_pkg;

  import sdr_pkg::*;
  import sdr_buf_tb_pkg::*;
  import sdr_buf_tb_model_pkg::*;
  import sdr_buf_tb_env_pkg::*;

  class sdr_buf_tb_tests;

    sdr_buf_tb_env        env;
    sdr_buf_tb_model      model;
    sdr_buf_tb_report     report;
    virtual sdr_buf_tb_if vif;
    sdr_rcfg_t            rcfg;

    function new(sdr_buf_tb_env env);
      this.env = env;
      model = env.model;
      report = env.report;
      vif = env.vif;
    endfunction

    task run(string name);
      start_up();
      case (name)
        "random":       random_traffic();
        "mcast_burst":  mcast_burst();
        "lengths":      lengths();
        "tail_cell":    tail_cell();
        "thresholds":   thresholds();
        "credit_stall": credit_stall();
        "pool_exhaust": pool_exhaust();
        "reset_mid":    reset_mid();
        "adm_rate":     adm_rate();
        "qentry":       qentry();
        "write_share":  write_share();
        default:        report.fail($sformatf("unknown test %s", name));
      endcase
      if (!report.failed) final_checks();
    endtask

    // =========================================================================
    // Reset and final checks
    // =========================================================================

    task reset_unit();
      int unsigned n = 0;
      env.active = 1'b0;
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      env.wait_cycles(8);
      env.clear();
      @(negedge vif.clk);
      vif.rst_n = 1'b1;
      while (vif.init_done !== 1'b1 && !report.failed) begin
        @(posedge vif.clk);
        n++;
        if (n > 20000) report.fail("init_done_o did not rise within 20000 cycles of reset");
      end
      @(negedge vif.clk);
      env.active = 1'b1;
    endtask

    task start_up();
      rcfg = env.default_rcfg();
      env.set_rcfg(rcfg);
      reset_unit();
      env.settle(2000, "after reset");
    endtask

    // Drain, hand every cell back, then take the whole pool once and return
    // it, so a duplicate or lost cell in the free list shows up.
    task final_checks();
      env.defaults();
      env.wait_idle(200000, "final drain");
      env.take_enable = 1'b0;
      env.release_spares();
      env.wait_idle(20000, "spare release");
      env.settle(5000, "after drain");
      if (report.failed) return;
      if (model.used() != 0) report.fail($sformatf("model still holds %0d cells", model.used()));
      check_cells_home("after drain");
      if (vif.hoq_valid != '0) report.fail("hoq_valid_o high after the drain");
      if (vif.ctx_idle != '1) report.fail("ctx_idle_o low after the drain");
      if (vif.free_cells != NCELL) begin
        report.fail($sformatf("free_cells_o = %0d after the drain", vif.free_cells));
      end
      if (report.failed) return;

      env.spare_max   = NCELL;
      env.take_enable = 1'b1;
      for (int n = 0; env.spare.size() < NCELL && !report.failed; n++) begin
        @(posedge vif.clk);
        if (n > 40000) begin
          report.fail($sformatf("pool sweep took only %0d cells", env.spare.size()));
        end
      end
      env.wait_cycles(64);
      if (vif.free_valid) report.fail("free_valid_o high with every cell taken");
      env.settle(2000, "with the pool taken");
      env.take_enable = 1'b0;
      env.release_spares();
      env.wait_idle(40000, "pool return");
      env.settle(5000, "after the pool return");
      if (!vif.free_valid) report.fail("free_valid_o low with the pool returned");
    endtask

    function void check_cells_home(string what);
      for (int c = 0; c < NCELL; c++) begin
        if (model.state[c] != CELL_FREE && model.state[c] != CELL_RELEASED) begin
          report.fail($sformatf("%s: model cell %0d in state %s", what, c, model.state[c].name()));
          return;
        end
      end
    endfunction

    // =========================================================================
    // Traffic helpers
    // =========================================================================

    function int unsigned mixed_len();
      int unsigned r = $urandom_range(99);
      if (r < 40) return pick(SDR_MIN_FRAME, 128);
      if (r < 70) return pick(129, 512);
      return pick(513, SDR_MAX_FRAME);
    endfunction

    function logic [SDR_MAX_PORTS-1:0] random_mask(int unsigned uni_pct, int unsigned multi_pct);
      logic [SDR_MAX_PORTS-1:0] mask;
      int unsigned r = $urandom_range(99);
      mask = '0;
      if (r < uni_pct) begin
        mask[$urandom_range(NPORT-1)] = 1'b1;
      end else if (r < uni_pct + multi_pct) begin
        repeat (pick(2, 5)) mask[$urandom_range(NPORT-1)] = 1'b1;
      end else begin
        mask = SDR_MAX_PORTS'((1 << NPORT) - 1);
        if (chance(50)) mask[$urandom_range(NPORT-1)] = 1'b0;
      end
      return mask;
    endfunction

    function void add_drops(sdr_buf_frame f, int unsigned verdict_pct, int unsigned cut_pct);
      if (chance(cut_pct)) begin
        f.cut = 1'b1;
        f.stop_beat = pick(1, f.nbeats);
      end else if (chance(verdict_pct)) begin
        f.verdict_drop = 1'b1;
      end
    endfunction

    function sdr_buf_frame random_frame();
      sdr_buf_frame f = env.new_frame(mixed_len(), random_mask(60, 25), $urandom_range(7));
      add_drops(f, 7, 7);
      return f;
    endfunction

    // Port 5 refuses every copy and class 2 of port 6 every copy, so
    // refusals mix into random traffic without depending on timing.
    function void black_holes();
      rcfg.port[5].egress_limit   = 0;
      rcfg.port[6].class_limit[2] = 0;
      env.set_rcfg(rcfg);
    endfunction

    function void randomize_knobs();
      for (int x = 0; x < NCTX; x++) begin
        env.drain_pct[x] = chance(20) ? pick(3, 30) : pick(50, 100);
        env.deq_ctx_enable[x] = chance(85);
      end
      env.deq_idle_pct = pick(0, 40);
      env.write_idle_pct = pick(0, 40);
      env.gap_max = pick(1, 8);
      env.writers_max = pick(1, 8);
      env.spare_max = pick(1, 8);
    endfunction

    function void calm_knobs();
      for (int x = 0; x < NCTX; x++) begin
        env.drain_pct[x] = 100;
        env.deq_ctx_enable[x] = 1'b1;
      end
      env.deq_idle_pct = 0;
      env.write_idle_pct = 0;
      env.gap_max = 4;
      env.writers_max = 6;
      env.spare_max = 6;
    endfunction

    // run queued traffic to the last verdict, varying the agents as it goes
    task churn(int unsigned timeout, bit vary);
      int unsigned n = 0;
      while ((!env.ingress_idle() || env.ready.size() != 0 || env.vd_busy) && !report.failed) begin
        if (vary && n % 2000 == 0) randomize_knobs();
        @(posedge vif.clk);
        n++;
        if (n > timeout) report.fail($sformatf("traffic not through in %0d cycles", timeout));
      end
      calm_knobs();
      env.wait_idle(100000, "drain after traffic");
    endtask

    // Stop verdicts and wait until admission has taken the last one, so
    // rcfg_i can change without racing it.
    task quiesce_join();
      env.join_enable = 1'b0;
      while (env.vd_busy) @(posedge vif.clk);
      env.wait_cycles(300);
    endtask

    task hold_reads(int unsigned ports[$]);
      int unsigned ctxs[$];
      foreach (ports[i]) env.deq_port_enable[ports[i]] = 1'b0;
      while (env.deq_busy && !report.failed) @(posedge vif.clk);
      foreach (ports[i]) begin
        env.contexts_of(ports[i], ctxs);
        foreach (ctxs[j]) begin
          while ((model.reading[ctxs[j]].size() != 0 || env.fifo_count[ctxs[j]] != 0) &&
                 !report.failed) begin
            @(posedge vif.clk);
          end
        end
      end
      env.wait_cycles(32);
    endtask

    // =========================================================================
    // Tests
    // =========================================================================

    task random_traffic();
      black_holes();
      repeat (1200) env.to_write.push_back(random_frame());
      churn(300000, 1'b1);
    endtask

    // 60-byte frames to every port: one cell, eleven copies, so copy-done
    // events of one frame arrive close together
    task mcast_burst();
      logic [SDR_MAX_PORTS-1:0] all_ports = SDR_MAX_PORTS'((1 << NPORT) - 1);
      logic [SDR_MAX_PORTS-1:0] mask;
      env.writers_max = 8;

      env.gap_min = 4;
      env.gap_max = 4;
      repeat (900) begin
        mask = all_ports;
        if (chance(50)) mask[$urandom_range(NPORT-1)] = 1'b0;
        env.to_write.push_back(env.new_frame(pick(60, 64), mask, $urandom_range(7)));
      end
      churn(100000, 1'b0);

      env.gap_min = 1;
      env.gap_max = 1;
      env.writers_max = 8;
      repeat (700) begin
        env.to_write.push_back(env.new_frame(60, all_ports, $urandom_range(7)));
      end
      churn(100000, 1'b0);

      // let the queues fill, then drain them at full rate
      env.gap_min = 1;
      env.gap_max = 1;
      env.writers_max = 8;
      for (int x = 0; x < NCTX; x++) env.drain_pct[x] = 2;
      repeat (600) begin
        env.to_write.push_back(env.new_frame(60, all_ports, $urandom_range(7)));
      end
      env.wait_verdicts(100000, "slow egress");
      report.note($sformatf("queued copies at the peak: %0d", model.queued_copies()));
      churn(100000, 1'b0);
      if (model.multicast_frames < 2000) begin
        report.fail($sformatf("only %0d multicast frames admitted", model.multicast_frames));
      end
    endtask

    task lengths();
      int lens[$];
      sdr_buf_frame f;
      black_holes();
      for (int n = SDR_MIN_FRAME; n <= SDR_MAX_FRAME; n++) lens.push_back(n);
      repeat (3) for (int n = 65; n <= 96; n++) lens.push_back(-n);
      lens.shuffle();

      // each length once to random ports, and the three-beat lengths again
      // to every port
      foreach (lens[i]) begin
        if (lens[i] < 0) begin
          f = env.new_frame(-lens[i], SDR_MAX_PORTS'((1 << NPORT) - 1), $urandom_range(7));
        end else begin
          f = env.new_frame(lens[i], random_mask(85, 15), $urandom_range(7));
        end
        add_drops(f, 8, 8);
        env.to_write.push_back(f);
      end
      churn(400000, 1'b1);
    endtask

    // frames whose last cell holds one beat
    task tail_cell();
      int unsigned  len;
      int unsigned  r;
      sdr_buf_frame f;
      black_holes();
      repeat (1500) begin
        r = $urandom_range(99);
        if (r < 50) len = pick(65, 96);
        else if (r < 65) len = pick(60, 64);
        else if (r < 80) len = pick(97, 128);
        else len = 64 * pick(2, 31) + pick(1, 32);
        f = env.new_frame(len, random_mask(50, 30), $urandom_range(7));
        add_drops(f, 10, 10);
        env.to_write.push_back(f);
      end
      churn(300000, 1'b1);
    endtask

    task thresholds();
      int unsigned held[$] = '{3, 4, 7};
      logic [SDR_MAX_PORTS-1:0] mask;
      int unsigned used_now;

      // egress and class limits on ports that are not read meanwhile
      rcfg.port[3].egress_limit = 40;
      for (int k = 0; k < SDR_NUM_CLASSES; k++) rcfg.port[4].class_limit[k] = 12;
      rcfg.port[4].class_limit[1] = 0;
      rcfg.port[7].egress_limit   = 30;
      for (int k = 0; k < SDR_NUM_CLASSES; k++) rcfg.port[7].class_limit[k] = 10;
      env.set_rcfg(rcfg);
      hold_reads(held);
      for (int round = 0; round < 4 && !report.failed; round++) begin
        repeat (100) begin
          mask = '0;
          for (int p = 0; p < NPORT; p++) begin
            mask[p] = (p == 3 || p == 4 || p == 7) ? chance(60) : chance(15);
          end
          if (mask == '0) mask[3] = 1'b1;
          env.to_write.push_back(env.new_frame(pick(60, 640), mask, $urandom_range(7)));
        end
        env.wait_verdicts(100000, "limit round");
        env.join_enable = 1'b0;
        env.wait_cycles(300);
        foreach (held[i]) env.deq_port_enable[held[i]] = 1'b1;
        env.wait_cycles(pick(200, 1500));
        hold_reads(held);
        env.join_enable = 1'b1;
      end
      foreach (held[i]) env.deq_port_enable[held[i]] = 1'b1;
      env.wait_idle(100000, "limit drain");
      quiesce_join();
      rcfg = env.default_rcfg();
      env.set_rcfg(rcfg);
      env.join_enable = 1'b1;

      // pool limit, one verdict at a time on a settled count
      for (int p = 0; p < NPORT; p++) env.deq_port_enable[p] = 1'b0;
      env.join_enable = 1'b0;
      repeat (4)
        env.to_write.push_back(env.new_frame(pick(60, 64), random_mask(50, 50), pick(0, 7)));
      repeat (8)
        env.to_write.push_back(env.new_frame(pick(65, 512), random_mask(50, 50), pick(0, 7)));
      env.wait_written(20000, "pool frames");
      env.take_enable = 1'b0;
      env.settle(2000, "pool frames written");
      for (int i = 0; i < 12 && !report.failed; i++) begin
        used_now = model.used();
        case (i)
          0, 2, 4, 6: rcfg.pool_limit = SDR_CELL_CNT_W'(used_now - 1);
          1, 3, 5, 7: rcfg.pool_limit = SDR_CELL_CNT_W'(used_now);
          default:    rcfg.pool_limit = SDR_CELL_CNT_W'(used_now + pick(0, 4) - 3);
        endcase
        env.set_rcfg(rcfg);
        env.join_budget = 1;
        env.join_enable = 1'b1;
        while ((env.join_budget != 0 || env.vd_busy) && !report.failed) @(posedge vif.clk);
        env.join_enable = 1'b0;
        env.wait_cycles(300);
        env.settle(2000, "pool verdict");
      end
      rcfg.pool_limit = LIMIT_MAX;
      env.set_rcfg(rcfg);
      env.join_budget = -1;
      env.join_enable = 1'b1;
      env.take_enable = 1'b1;
      for (int p = 0; p < NPORT; p++) env.deq_port_enable[p] = 1'b1;
      env.wait_idle(100000, "pool drain");

      entry_exhaustion();

      if (model.refusals[SDR_DROP_POOL] == 0 || model.refusals[SDR_DROP_PORT_LIMIT] == 0 ||
          model.refusals[SDR_DROP_CLASS_LIMIT] == 0 || model.refusals[SDR_DROP_NO_QENTRY] < 3) begin
        report.fail("a threshold was never reached");
      end
    endtask

    // Fill all 8,192 queue entries with nothing read (745 broadcast frames
    // need 8,195), free five on port 0, then offer one more broadcast.
    task entry_exhaustion();
      logic [SDR_MAX_PORTS-1:0] all_ports = SDR_MAX_PORTS'((1 << NPORT) - 1);
      int unsigned first_port[$] = '{0};
      for (int p = 0; p < NPORT; p++) env.deq_port_enable[p] = 1'b0;
      env.qcap = 2 * NQENTRY;
      env.writers_max = 8;
      repeat (745) begin
        env.to_write.push_back(env.new_frame(pick(60, 64), all_ports, $urandom_range(7)));
      end
      repeat (2) env.to_write.push_back(env.new_frame(pick(60, 200), random_mask(30, 40), 0));
      env.wait_verdicts(100000, "entry fill");
      env.wait_cycles(300);
      if (model.expected_drops.size() != 0) begin
        report.fail($sformatf(
                    "%0d NO_QENTRY refusals not reported 300 cycles after the verdict",
                    model.expected_drops.size()
                    ));
        return;
      end

      env.deq_budget = 5;
      env.deq_port_enable[0] = 1'b1;
      while (env.deq_budget != 0 && !report.failed) @(posedge vif.clk);
      hold_reads(first_port);
      env.deq_budget = -1;
      env.to_write.push_back(env.new_frame(60, all_ports, 5));
      env.wait_verdicts(10000, "entry refill");
      env.wait_cycles(300);
      if (model.expected_drops.size() != 0) begin
        report.fail(
            $sformatf(
            "%0d NO_QENTRY refusals not reported after the refill", model.expected_drops.size()));
        return;
      end

      for (int p = 0; p < NPORT; p++) env.deq_port_enable[p] = 1'b1;
      env.qcap = NQENTRY - 1024;
      env.wait_idle(100000, "entry drain");
    endtask

    // Every entry passes through the free list before the pool of entries
    // is exhausted, then the pool is exhausted once more after the drain.
    task qentry();
      logic [SDR_MAX_PORTS-1:0] all_ports = SDR_MAX_PORTS'((1 << NPORT) - 1);
      env.writers_max = 8;
      repeat (800) begin
        env.to_write.push_back(env.new_frame(pick(60, 64), all_ports, $urandom_range(7)));
      end
      churn(200000, 1'b0);
      entry_exhaustion();
      if (!report.failed) entry_exhaustion();
      if (model.refusals[SDR_DROP_NO_QENTRY] < 2 * 9) begin
        report.fail($sformatf("only %0d NO_QENTRY refusals", model.refusals[SDR_DROP_NO_QENTRY]));
      end
    endtask

    task credit_stall();
      sdr_buf_frame f;
      int unsigned ports[$] = '{0, 1, 2, 8, 9, 10};
      int unsigned stalled[$];
      int unsigned x;
      longint unsigned others_before;
      longint unsigned others_after;
      bit others_owed;
      repeat (700) begin
        f = env.new_frame(pick(400, SDR_MAX_FRAME), '0, $urandom_range(7));
        f.dst_mask[ports[$urandom_range(ports.size()-1)]] = 1'b1;
        if (chance(15)) f.dst_mask[ports[$urandom_range(ports.size()-1)]] = 1'b1;
        env.to_write.push_back(f);
      end
      // Reads of preemptable contexts come last at the buffer port, so the
      // load is kept below the port rate and a held context must then use
      // every credit it has.
      env.write_idle_pct = 70;
      for (int c = 0; c < NCTX; c++) env.drain_pct[c] = pick(3, 8);
      for (int round = 0; round < 8 && !report.failed; round++) begin
        env.wait_cycles(pick(1000, 2500));
        stalled.delete();
        if (round == 7) begin
          for (int c = 0; c < NCTX; c++) stalled.push_back(c);
        end else begin
          for (int c = 0; c < NCTX; c++) begin
            if (model.reading[c].size() != 0 && model.reading[c][0].beat > 0 && stalled.size() < 3)
              stalled.push_back(c);
          end
          if (stalled.size() == 0) stalled.push_back($urandom_range(NCTX - 1));
        end
        foreach (stalled[i]) env.drain_pct[stalled[i]] = 0;
        others_before = 0;
        others_owed   = 1'b0;
        for (int c = 0; c < NCTX; c++) begin
          if (env.drain_pct[c] != 0) begin
            others_before += env.ctx_beats[c];
            if (model.beats_owed(c) > 0) others_owed = 1'b1;
          end
        end
        env.wait_cycles(3000);
        others_after = 0;
        for (int c = 0; c < NCTX; c++) if (env.drain_pct[c] != 0) others_after += env.ctx_beats[c];
        foreach (stalled[i]) begin
          x = stalled[i];
          if (model.beats_owed(x) > 0 && env.fifo_count[x] < ctx_credits(x)) begin
            report.fail($sformatf(
                        "stalled context %0d holds %0d beats with %0d still owed",
                        x,
                        env.fifo_count[x],
                        model.beats_owed(
                            x
                        )
                        ));
          end
        end
        if (others_owed && others_after == others_before) begin
          report.fail("no other context read a beat while some contexts were stalled");
        end
        report.note($sformatf(
                    "stall round %0d: %0d contexts held, %0d beats elsewhere",
                    round,
                    stalled.size(),
                    others_after - others_before
                    ));
        foreach (stalled[i]) env.drain_pct[stalled[i]] = pick(3, 8);
      end
      churn(200000, 1'b0);
    endtask

    task pool_exhaust();
      sdr_buf_frame f;
      int unsigned  n;
      int unsigned  first_limit;

      // hold every cell in frames that get no verdict yet
      for (int p = 0; p < NPORT; p++) env.deq_port_enable[p] = 1'b0;
      env.join_enable = 1'b0;
      env.cell_wait_limit = 0;
      env.spare_max = 8;
      env.writers_max = 8;
      repeat (300) begin
        env.to_write.push_back(env.new_frame(SDR_MAX_FRAME, random_mask(50, 50), $urandom_range(7)
                               ));
      end
      n = 0;
      while (model.used() < NCELL && !report.failed) begin
        @(posedge vif.clk);
        n++;
        if (n > 40000) report.fail($sformatf("only %0d cells handed out", model.used()));
      end
      env.wait_cycles(200);
      if (vif.free_valid) report.fail("free_valid_o high with the pool exhausted");
      env.settle(2000, "pool exhausted");
      report.note($sformatf("pool exhausted with %0d frames complete", env.ready.size()));

      // POOL refusals, one verdict at a time
      env.take_enable = 1'b0;
      first_limit = NCELL - 70;
      for (int i = 0; i < 8 && !report.failed; i++) begin
        case (i)
          0, 1, 2, 3: rcfg.pool_limit = SDR_CELL_CNT_W'(first_limit);
          4, 6:       rcfg.pool_limit = SDR_CELL_CNT_W'(model.used() - 1);
          default:    rcfg.pool_limit = SDR_CELL_CNT_W'(model.used());
        endcase
        env.set_rcfg(rcfg);
        env.join_budget = 1;
        env.join_enable = 1'b1;
        while ((env.join_budget != 0 || env.vd_busy) && !report.failed) @(posedge vif.clk);
        env.join_enable = 1'b0;
        env.wait_cycles(300);
        env.settle(2000, "pool verdict");
      end
      if (model.refusals[SDR_DROP_POOL] == 0) report.fail("no POOL refusal seen");

      // recovery: verdicts, reads and cut frames bring the cells back
      rcfg.pool_limit = LIMIT_MAX;
      env.set_rcfg(rcfg);
      env.join_budget = -1;
      env.join_enable = 1'b1;
      env.take_enable = 1'b1;
      env.cell_wait_limit = 200;
      for (int p = 0; p < NPORT; p++) env.deq_port_enable[p] = 1'b1;
      churn(200000, 1'b0);
      repeat (500) env.to_write.push_back(random_frame());
      churn(200000, 1'b1);
    endtask

    task reset_mid();
      black_holes();
      repeat (800) env.to_write.push_back(random_frame());
      randomize_knobs();
      env.wait_cycles(2000);

      // slow egress so the reset finds queues, reads and releases in flight
      for (int x = 0; x < NCTX; x++) env.drain_pct[x] = pick(5, 30);
      env.wait_cycles(pick(1000, 8000));
      report.note(
          $sformatf(
          "reset with %0d cells in use and %0d copies queued", model.used(), model.queued_copies()
          ));
      calm_knobs();
      reset_unit();
      env.settle(2000, "after the reset in traffic");
      repeat (600) env.to_write.push_back(random_frame());
      churn(300000, 1'b1);
    endtask

    // Admission takes one copy per cycle, measured on broadcast verdicts
    // offered back to back with nothing read meanwhile, once every queue
    // entry has been used.
    task adm_rate();
      logic            [SDR_MAX_PORTS-1:0] all_ports = SDR_MAX_PORTS'((1 << NPORT) - 1);
      int unsigned                         first;
      longint unsigned                     start_cycle;
      longint unsigned                     end_cycle;
      real                                 rate;

      // pass every queue entry through the free list once
      env.writers_max = 8;
      repeat (800)
        env.to_write.push_back(env.new_frame(pick(60, 64), all_ports, $urandom_range(7)));
      churn(200000, 1'b0);

      for (int p = 0; p < NPORT; p++) env.deq_port_enable[p] = 1'b0;
      env.join_enable = 1'b0;
      env.writers_max = 8;
      repeat (300)
        env.to_write.push_back(env.new_frame(pick(60, 64), all_ports, $urandom_range(7)));
      env.wait_written(20000, "rate frames");
      env.gap_min = 1;
      env.gap_max = 1;
      env.join_enable = 1'b1;

      // skip the verdicts that only fill the FIFO in front of admission
      first = model.verdicts + 2 * TB_CFG.adm_fifo_depth;
      while (model.verdicts < first && !report.failed) @(posedge vif.clk);
      start_cycle = env.cycle;
      while ((env.ready.size() != 0 || env.vd_busy) && !report.failed) @(posedge vif.clk);
      end_cycle = env.cycle;
      rate = real'((300 - 2 * TB_CFG.adm_fifo_depth) * NPORT) / real'(end_cycle - start_cycle);
      $display("FIGURE buf admission rate %0.2f copies per cycle", rate);
      if (rate < 0.9) report.fail($sformatf("admission ran at %0.2f copies per cycle", rate));
      for (int p = 0; p < NPORT; p++) env.deq_port_enable[p] = 1'b1;
      env.wait_idle(100000, "rate drain");
    endtask

    // Long unicast frames read on express contexts only, with every credit
    // returned at once, keep express reads requesting in most cycles while
    // writes go on. A write held back by them must take the next cycle.
    task write_share();
      env.wr_hold_limit = 1;
      for (int x = 1; x < NCTX; x += 2) env.deq_ctx_enable[x] = 1'b0;
      env.writers_max = 8;
      repeat (400)
        env.to_write.push_back(env.new_frame(
                               pick(1000, 1522), random_mask(100, 0), $urandom_range(7)));
      while ((!env.ingress_idle() || env.ready.size() != 0 || env.vd_busy) && !report.failed) begin
        @(posedge vif.clk);
      end
      $display("FIGURE buf write share: writes held %0d cycles, at most %0d in a row",
               env.wr_holds, env.wr_hold_max);
      if (env.wr_holds < 100) begin
        report.fail($sformatf("only %0d held writes, too few to test the turn", env.wr_holds));
      end
      calm_knobs();
      env.wait_idle(100000, "drain after traffic");
    endtask

  endclass

endpackage
