// =============================================================================
// sdr_buf_tb_env.sv : ingress, join, scheduler and egress agents
// =============================================================================

package sdr_buf_tb_env_pkg;

  import sdr_pkg::*;
  import sdr_buf_tb_pkg::*;
  import sdr_buf_tb_model_pkg::*;

  class sdr_buf_tb_env;

    virtual sdr_buf_tb_if vif;
    sdr_buf_tb_report     report;
    sdr_buf_tb_model      model;
    longint unsigned      cycle;
    bit                   active;
    int unsigned          next_id;

    // =========================================================================
    // Knobs
    // =========================================================================

    // ingress
    bit                   take_enable;
    int unsigned          spare_max;
    int unsigned          writers_max;
    int unsigned          write_idle_pct;
    int unsigned          cell_wait_limit;
    int unsigned          wr_hold_limit;

    // join
    bit                   join_enable;
    int                   join_budget;
    int unsigned          gap_min;
    int unsigned          gap_max;
    int unsigned          delay_min;
    int unsigned          delay_max;
    int unsigned          qcap;

    // scheduler and egress
    bit                   deq_port_enable [NPORT];
    bit                   deq_ctx_enable  [ NCTX];
    int                   deq_budget;
    int unsigned          deq_idle_pct;
    int unsigned          drain_pct       [ NCTX];

    // =========================================================================
    // Agent state
    // =========================================================================

    sdr_buf_frame         to_write        [    $];
    sdr_buf_frame         writing         [    $];
    sdr_buf_frame         ready           [    $];
    int unsigned          spare           [    $];
    bit                   wr_busy;
    sdr_wr_beat_t         wr_beat;
    sdr_buf_frame         wr_frame;
    sdr_link_t            link_fifo       [    $];
    sdr_buf_frame         link_owner      [    $];
    sdr_release_t         rel_fifo        [    $];
    sdr_buf_frame         rel_owner       [    $];
    int unsigned          ingress_cuts;
    int unsigned          wr_hold_run;
    int unsigned          wr_hold_max;
    longint unsigned      wr_holds;

    bit                   vd_busy;
    sdr_verdict_t         vd;
    sdr_buf_frame         vd_frame;
    longint unsigned      next_vd_cycle;

    bit                   deq_busy;
    sdr_deq_t             deq_cur;
    bit                   deq_follow;
    sdr_deq_t             deq_last;

    int unsigned          fifo_count      [ NCTX];
    longint unsigned      ctx_beats       [ NCTX];

    // free count history for the running bound
    longint unsigned      taken_hist      [   64];
    longint unsigned      used_hist       [   64];
    int unsigned          hist_fill;

    function new(virtual sdr_buf_tb_if vif, sdr_buf_tb_report report);
      this.vif = vif;
      this.report = report;
      model = new(report);
      defaults();
      clear();
    endfunction

    function void defaults();
      take_enable = 1'b1;
      spare_max = 6;
      writers_max = 6;
      write_idle_pct = 0;
      cell_wait_limit = 400;
      wr_hold_limit = 0;
      join_enable = 1'b1;
      join_budget = -1;
      gap_min = 1;
      gap_max = 4;
      delay_min = 8;
      delay_max = 40;
      qcap = NQENTRY - 1024;
      deq_budget = -1;
      deq_idle_pct = 0;
      for (int p = 0; p < NPORT; p++) deq_port_enable[p] = 1'b1;
      for (int x = 0; x < NCTX; x++) begin
        deq_ctx_enable[x] = 1'b1;
        drain_pct[x] = 100;
      end
    endfunction

    // drop all testbench state, as after a reset of the unit
    function void clear();
      to_write.delete();
      writing.delete();
      ready.delete();
      spare.delete();
      link_fifo.delete();
      link_owner.delete();
      rel_fifo.delete();
      rel_owner.delete();
      wr_busy = 1'b0;
      wr_hold_run = 0;
      vd_busy = 1'b0;
      deq_busy = 1'b0;
      deq_follow = 1'b0;
      next_vd_cycle = 0;
      for (int x = 0; x < NCTX; x++) fifo_count[x] = 0;
      hist_fill = 0;
      model.reset();
    endfunction

    function sdr_rcfg_t default_rcfg();
      sdr_rcfg_t r;
      r = '0;
      r.max_frame_len = SDR_LEN_W'(SDR_MAX_FRAME);
      r.rtag_etype = SDR_RTAG_ETYPE_DEFAULT;
      r.pool_limit = LIMIT_MAX;
      for (int p = 0; p < SDR_MAX_PORTS; p++) begin
        r.port[p].ingress_limit = LIMIT_MAX;
        r.port[p].egress_limit  = LIMIT_MAX;
        for (int k = 0; k < SDR_NUM_CLASSES; k++) r.port[p].class_limit[k] = LIMIT_MAX;
      end
      return r;
    endfunction

    function void set_rcfg(sdr_rcfg_t r);
      model.rcfg = r;
      vif.rcfg   = r;
    endfunction

    function sdr_buf_frame new_frame(int unsigned len, logic [SDR_MAX_PORTS-1:0] mask,
                                     int unsigned cls);
      sdr_buf_frame f = new(next_id, len);
      next_id++;
      f.dst_mask = mask;
      f.cls = SDR_CLASS_W'(cls);
      return f;
    endfunction

    // =========================================================================
    // Cycle loop
    // =========================================================================

    // Every decision is made at the falling edge from outputs that are stable
    // until the next rising edge, so a transfer is known when it is offered.
    // Ready and valid outputs are sampled again a little after the inputs
    // change, to catch a ready that follows the same cycle's valid.
    task run();
      logic [6:0] sampled;
      forever begin
        @(negedge vif.clk);
        cycle++;
        report.cycle = cycle;
        if (active && vif.rst_n && !report.failed) begin
          sampled = handshake_outputs();
          step();
          #1;
          if (handshake_outputs() !== sampled) begin
            report.fail($sformatf(
                        "ready or valid outputs %b changed to %b with the inputs",
                        sampled,
                        handshake_outputs()
                        ));
          end
        end else begin
          drive_idle();
        end
      end
    endtask

    function logic [6:0] handshake_outputs();
      return {
        vif.free_valid,
        vif.wr_ready,
        vif.link_ready,
        vif.rel_ready,
        vif.vd_ready,
        vif.deq_ready,
        vif.rd_valid
      };
    endfunction

    function void drive_idle();
      vif.free_take  = 1'b0;
      vif.wr_valid   = 1'b0;
      vif.link_valid = 1'b0;
      vif.rel_valid  = 1'b0;
      vif.vd_valid   = 1'b0;
      vif.deq_valid  = 1'b0;
      vif.eg_credit  = '0;
    endfunction

    function void step();
      check_known();
      if (report.failed) return;
      check_dequeue_follow();
      check_hoq();
      check_idle();
      check_free_cells();
      if (vif.cnt.valid) model.on_drop_event(vif.cnt);
      egress_agent();
      ingress_agent();
      join_agent();
      sched_agent();
    endfunction

    // =========================================================================
    // Output checks
    // =========================================================================

    function void check_known();
      if ($isunknown(
              {
                vif.free_valid,
                vif.wr_ready,
                vif.link_ready,
                vif.rel_ready,
                vif.vd_ready,
                vif.hoq_valid,
                vif.deq_ready,
                vif.ctx_idle,
                vif.rd_valid,
                vif.cnt.valid,
                vif.free_cells
              }
          )) begin
        report.fail("unknown value on a handshake or status output");
        return;
      end
      if (vif.free_valid && $isunknown(vif.free_cell)) report.fail("free_cell_o unknown");
      if (vif.rd_valid && $isunknown(
              {vif.rd.ctx, vif.rd.sof, vif.rd.eof, vif.rd.last_bytes, vif.rd.data}
          )) begin
        report.fail("rd_o unknown while rd_valid_o");
      end
      if (vif.rd_valid && vif.rd.sof && $isunknown(vif.rd.meta)) begin
        report.fail("rd_o meta unknown on a first beat");
      end
      if (vif.cnt.valid && $isunknown({vif.cnt.kind, vif.cnt.drop, vif.cnt.port})) begin
        report.fail("cnt_o unknown while valid");
      end
      for (int q = 0; q < NQ; q++) begin
        if (vif.hoq_valid[q] && $isunknown(vif.hoq[q])) begin
          report.fail($sformatf("hoq_o[%0d] unknown while valid", q));
        end
      end
    endfunction

    function void check_dequeue_follow();
      if (!deq_follow) return;
      deq_follow = 1'b0;
      if (vif.hoq_valid[deq_last.queue]) begin
        report.fail($sformatf("hoq_valid_o[%0d] high in the cycle after its dequeue", deq_last.queue
                    ));
      end
      if (vif.ctx_idle[deq_last.ctx]) begin
        report.fail($sformatf(
                    "ctx_idle_o[%0d] high in the cycle after a dequeue for it", deq_last.ctx));
      end
    endfunction

    function void check_hoq();
      for (int q = 0; q < NQ; q++) begin
        if (vif.hoq_valid[q]) begin
          if (model.queue[q].size() == 0) begin
            report.fail($sformatf("hoq_valid_o[%0d] high with no admitted copy queued", q));
            return;
          end
          if (vif.hoq[q] != model.queue[q][0].frame.hoq()) begin
            report.fail($sformatf(
                        "hoq_o[%0d] = %h, expected %h from %s",
                        q,
                        vif.hoq[q],
                        model.queue[q][0].frame.hoq(),
                        model.queue[q][0].frame.describe()
                        ));
            return;
          end
        end
      end
    endfunction

    // An idle context has issued every read it owes, and each of those holds
    // a credit until its beat leaves the egress FIFO.
    function void check_idle();
      int unsigned owed;
      for (int x = 0; x < NCTX; x++) begin
        if (vif.ctx_idle[x]) begin
          owed = model.beats_owed(x);
          if (owed + fifo_count[x] > ctx_credits(x)) begin
            report.fail($sformatf("ctx_idle_o[%0d] high with %0d beats still to read", x, owed));
            return;
          end
        end
      end
    endfunction

    // The unit may count a take up to 4 cycles late and a release any time
    // after the model decides it, but a copy done can reach the free list
    // before its eof beat is seen here, so the lower bound lags 16 cycles.
    function void check_free_cells();
      int unsigned idx;
      longint unsigned dut_used;
      if (vif.free_cells > NCELL) begin
        report.fail($sformatf("free_cells_o = %0d exceeds the pool", vif.free_cells));
        return;
      end
      dut_used = NCELL - vif.free_cells;
      if (dut_used > model.taken) begin
        report.fail(
            $sformatf(
            "free_cells_o = %0d, but only %0d cells were ever taken", vif.free_cells, model.taken));
        return;
      end
      idx = cycle % 64;
      taken_hist[idx] = model.taken;
      used_hist[idx] = dut_used;
      if (hist_fill < 64) begin
        hist_fill++;
        return;
      end
      if (used_hist[(cycle-16)%64] + model.returned < taken_hist[(cycle-20)%64]) begin
        report.fail($sformatf(
                    "free_cells_o counted %0d cells free that were never released",
                    taken_hist[(cycle-20)%64] - model.returned - used_hist[(cycle-16)%64]
                    ));
      end
    endfunction

    // =========================================================================
    // Egress: per-context FIFOs and credits
    // =========================================================================

    function void egress_agent();
      logic [NCTX-1:0] credit;
      int arrive;
      credit = '0;
      arrive = -1;
      if (vif.rd_valid) begin
        arrive = int'(vif.rd.ctx);
        if (arrive >= NCTX) begin
          report.fail($sformatf("read beat for context %0d, beyond the build", arrive));
          return;
        end
        if (fifo_count[arrive] >= ctx_credits(arrive)) begin
          report.fail($sformatf(
                      "read beat for context %0d with its %0d credits used", arrive, ctx_credits(arrive)));
          return;
        end
        model.on_beat(vif.rd);
        ctx_beats[arrive]++;
      end
      for (int x = 0; x < NCTX; x++) begin
        if (fifo_count[x] > 0 && chance(drain_pct[x])) begin
          fifo_count[x]--;
          credit[x] = 1'b1;
        end
      end
      if (arrive >= 0) fifo_count[arrive]++;
      vif.eg_credit = credit;
    endfunction

    // =========================================================================
    // Ingress: cells, write beats, links and releases
    // =========================================================================

    function bit needs_cell(sdr_buf_frame f);
      return f.next_beat < f.stop_beat && f.next_beat % 2 == 0 && f.cells.size() == f.next_beat / 2;
    endfunction

    function void open_cell(sdr_buf_frame f);
      int unsigned cell_no = spare.pop_front();
      if (f.cells.size() > 0) begin
        link_fifo.push_back('{cell_id: SDR_CELL_W'(f.cells[$]), next: SDR_CELL_W'(cell_no)});
        link_owner.push_back(f);
        f.links_open++;
      end
      model.assign_cell(cell_no, f);
    endfunction

    function void ingress_agent();
      sdr_buf_frame f;
      int unsigned  start;
      int unsigned  cell_no;
      bit           take;

      // finished frames go to the join, cut ones back to the pool
      for (int i = writing.size() - 1; i >= 0; i--) begin
        f = writing[i];
        if (f.next_beat == f.stop_beat && !(wr_busy && wr_frame == f) && f.links_open == 0) begin
          writing.delete(i);
          if (f.cut) begin
            if (f.cells.size() > 0) begin
              rel_fifo.push_back('{head: SDR_CELL_W'(f.cells[0]), tail: SDR_CELL_W'(f.cells[$]),
                                 ncells: SDR_NCELL_W'(f.cells.size())});
              rel_owner.push_back(f);
            end
            ingress_cuts++;
          end else begin
            f.ready_cycle = cycle + pick(delay_min, delay_max);
            ready.push_back(f);
          end
        end
      end

      // a frame that waits too long for a cell is dropped
      foreach (writing[i]) begin
        f = writing[i];
        if (needs_cell(f) && !(wr_busy && wr_frame == f) && spare.size() == 0) begin
          f.cell_wait++;
          if (cell_wait_limit != 0 && f.cell_wait > cell_wait_limit) begin
            f.cut = 1'b1;
            f.stop_beat = f.next_beat;
          end
        end
      end

      while (writing.size() < writers_max && to_write.size() > 0) begin
        writing.push_back(to_write.pop_front());
      end

      // write channel
      if (!wr_busy && writing.size() > 0 && !chance(write_idle_pct)) begin
        start = $urandom_range(writing.size() - 1);
        for (int k = 0; k < writing.size(); k++) begin
          f = writing[(start+k)%writing.size()];
          if (f.next_beat >= f.stop_beat) continue;
          if (needs_cell(f)) begin
            if (spare.size() == 0) continue;
            open_cell(f);
          end
          cell_no = f.cells[f.next_beat/2];
          wr_beat.addr = SDR_BUF_ADDR_W'(cell_no * 2 + f.next_beat % 2);
          wr_beat.data = f.beat_data(f.next_beat);
          wr_busy = 1'b1;
          wr_frame = f;
          break;
        end
      end
      vif.wr_valid = wr_busy;
      vif.wr = wr_beat;

      // cycles a write waits at the buffer port, checked against a limit
      if (wr_busy && !vif.wr_ready) begin
        wr_hold_run++;
        wr_holds++;
        if (wr_hold_run > wr_hold_max) wr_hold_max = wr_hold_run;
        if (wr_hold_limit != 0 && wr_hold_run > wr_hold_limit) begin
          report.fail($sformatf("write held back %0d cycles in a row", wr_hold_run));
          return;
        end
      end else begin
        wr_hold_run = 0;
      end

      if (wr_busy && vif.wr_ready) begin
        wr_frame.next_beat++;
        wr_busy = 1'b0;
      end

      // link channel
      vif.link_valid = link_fifo.size() > 0;
      if (link_fifo.size() > 0) vif.link = link_fifo[0];
      if (link_fifo.size() > 0 && vif.link_ready) begin
        void'(link_fifo.pop_front());
        f = link_owner.pop_front();
        f.links_open--;
      end

      // release channel
      vif.rel_valid = rel_fifo.size() > 0;
      if (rel_fifo.size() > 0) vif.rel = rel_fifo[0];
      if (rel_fifo.size() > 0 && vif.rel_ready) begin
        void'(rel_fifo.pop_front());
        f = rel_owner.pop_front();
        model.on_ingress_release(f);
      end

      // cells taken now are used from the next cycle
      take = vif.free_valid && take_enable && spare.size() < spare_max;
      vif.free_take = take;
      if (take) begin
        model.on_take(int'(vif.free_cell));
        spare.push_back(int'(vif.free_cell));
      end
    endfunction

    // hand spare cells back as linked chains of up to 32 cells
    function void release_spares();
      sdr_buf_frame f;
      int unsigned  n;
      while (spare.size() > 0) begin
        n = pick(1, 32);
        if (n > spare.size()) n = spare.size();
        f = new_frame(SDR_MIN_FRAME, '0, 0);
        repeat (n) open_cell(f);
        f.cut = 1'b1;
        f.stop_beat = 0;
        writing.push_back(f);
      end
    endfunction

    // =========================================================================
    // Join: verdicts in completion order
    // =========================================================================

    function void join_agent();
      sdr_buf_frame f;
      if (!vd_busy && join_enable && join_budget != 0 && ready.size() > 0 &&
          cycle >= next_vd_cycle && ready[0].ready_cycle <= cycle) begin
        f = ready[0];
        if (f.verdict_drop || model.entries + ones(f.dst_mask) <= qcap) begin
          void'(ready.pop_front());
          vd_frame = f;
          vd_busy = 1'b1;
          vd.drop = f.verdict_drop;
          vd.head = SDR_CELL_W'(f.cells[0]);
          vd.tail = SDR_CELL_W'(f.cells[$]);
          vd.ncells = SDR_NCELL_W'(f.ncells);
          vd.cls = f.cls;
          vd.dst_mask = f.dst_mask;
          vd.meta = f.meta;
        end
      end
      vif.vd_valid = vd_busy;
      vif.vd = vd;
      if (vd_busy && vif.vd_ready) begin
        model.on_verdict(vd_frame);
        vd_busy = 1'b0;
        next_vd_cycle = cycle + pick(gap_min, gap_max);
        if (join_budget > 0) join_budget--;
      end
    endfunction

    // =========================================================================
    // Scheduler: dequeue ready heads onto idle contexts
    // =========================================================================

    function void contexts_of(int unsigned port, ref int unsigned list[$]);
      list.delete();
      if (port == TB_CFG.cpu_port) begin
        list.push_back(2 * port);
      end else begin
        list.push_back(2 * port);
        list.push_back(2 * port + 1);
      end
    endfunction

    function void sched_agent();
      int unsigned cand[$];
      int unsigned ctxs[$];
      int unsigned idle[$];
      int unsigned q;
      int unsigned k;
      if (!deq_busy && deq_budget != 0 && !chance(deq_idle_pct)) begin
        for (int i = 0; i < NQ; i++) begin
          if (vif.hoq_valid[i] && deq_port_enable[port_of_queue(i)]) cand.push_back(i);
        end
        while (cand.size() > 0 && !deq_busy) begin
          k = $urandom_range(cand.size() - 1);
          q = cand[k];
          cand.delete(k);
          contexts_of(port_of_queue(q), ctxs);
          idle.delete();
          foreach (ctxs[j])
          if (vif.ctx_idle[ctxs[j]] && deq_ctx_enable[ctxs[j]]) idle.push_back(ctxs[j]);
          if (idle.size() > 0) begin
            deq_cur = '0;
            deq_cur.queue = SDR_QUEUE_W'(q);
            deq_cur.ctx = SDR_CTX_W'(idle[$urandom_range(idle.size()-1)]);
            deq_busy = 1'b1;
          end
        end
      end
      vif.deq_valid = deq_busy;
      vif.deq = deq_cur;
      if (deq_busy && vif.deq_ready) begin
        model.on_dequeue(deq_cur.queue, deq_cur.ctx);
        deq_busy   = 1'b0;
        deq_follow = 1'b1;
        deq_last   = deq_cur;
        if (deq_budget > 0) deq_budget--;
      end
    endfunction

    // =========================================================================
    // Waits for test sequences
    // =========================================================================

    function bit ingress_idle();
      return to_write.size() == 0 && writing.size() == 0 && !wr_busy && link_fifo.size() == 0 &&
          rel_fifo.size() == 0;
    endfunction

    function bit all_idle();
      if (!ingress_idle() || ready.size() != 0 || vd_busy || deq_busy || !model.quiet()) begin
        return 1'b0;
      end
      for (int x = 0; x < NCTX; x++) if (fifo_count[x] != 0) return 1'b0;
      return 1'b1;
    endfunction

    task wait_cycles(int unsigned n);
      repeat (n) @(posedge vif.clk);
    endtask

    task wait_idle(int unsigned timeout, string what);
      int unsigned n = 0;
      while (!all_idle() && !report.failed) begin
        @(posedge vif.clk);
        n++;
        if (n > timeout) begin
          report.fail($sformatf(
                      {
                        "%s: no progress to idle in %0d cycles (to write %0d, writing %0d, ready %0d, ",
                        "queued copies %0d, drops owed %0d, verdict held %0d, dequeue held %0d)"
                      },
                      what,
                      timeout,
                      to_write.size(),
                      writing.size(),
                      ready.size(),
                      model.queued_copies(),
                      model.expected_drops.size(),
                      vd_busy,
                      deq_busy
                      ));
        end
      end
    endtask

    task wait_written(int unsigned timeout, string what);
      int unsigned n = 0;
      while (!ingress_idle() && !report.failed) begin
        @(posedge vif.clk);
        n++;
        if (n > timeout) begin
          report.fail($sformatf("%s: frames not written in %0d cycles", what, timeout));
        end
      end
    endtask

    task wait_verdicts(int unsigned timeout, string what);
      int unsigned n = 0;
      while ((!ingress_idle() || ready.size() != 0 || vd_busy) && !report.failed) begin
        @(posedge vif.clk);
        n++;
        if (n > timeout)
          report.fail($sformatf("%s: verdicts not taken in %0d cycles", what, timeout));
      end
    endtask

    // Wait until free_cells_o agrees with the model and holds for 8 cycles.
    // Admission reads the count of cells in use, so exact checks wait here.
    task settle(int unsigned timeout, string what);
      int unsigned n = 0;
      int unsigned stable = 0;
      while (stable < 8 && !report.failed) begin
        @(posedge vif.clk);
        n++;
        if (vif.free_cells == NCELL - model.used() && rel_fifo.size() == 0) stable++;
        else stable = 0;
        if (n > timeout) begin
          report.fail(
              $sformatf(
              "%s: free_cells_o = %0d, expected %0d", what, vif.free_cells, NCELL - model.used()));
        end
      end
    endtask

  endclass

endpackage
