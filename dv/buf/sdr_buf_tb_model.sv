// =============================================================================
// sdr_buf_tb_model.sv : reference model of cells, queues and admission
// =============================================================================

package sdr_buf_tb_model_pkg;

  import sdr_pkg::*;
  import sdr_buf_tb_pkg::*;

  class sdr_buf_tb_model;

    sdr_buf_tb_report report;
    sdr_rcfg_t        rcfg;
    bit               trace;

    // cell ownership
    cell_state_e      state            [        NCELL];
    sdr_buf_frame     owner            [        NCELL];
    longint unsigned  taken;
    longint unsigned  returned;

    // queues and reads in progress
    sdr_buf_copy      queue            [           NQ] [              $];
    sdr_buf_copy      reading          [         NCTX] [              $];
    drop_rec_t        expected_drops   [            $];
    int unsigned      port_cells       [        NPORT];
    int unsigned      class_cells      [        NPORT] [SDR_NUM_CLASSES];
    int unsigned      entries;

    // statistics
    int unsigned      verdicts;
    int unsigned      verdict_drops;
    int unsigned      ingress_releases;
    int unsigned      copies_admitted;
    int unsigned      copies_read;
    int unsigned      multicast_frames;
    longint unsigned  beats_read;
    int unsigned      early_reuse;
    int unsigned      refusals         [SDR_NUM_DROPS];

    function new(sdr_buf_tb_report report);
      this.report = report;
      reset();
    endfunction

    function void reset();
      for (int c = 0; c < NCELL; c++) begin
        state[c] = CELL_FREE;
        owner[c] = null;
      end
      for (int q = 0; q < NQ; q++) queue[q].delete();
      for (int x = 0; x < NCTX; x++) reading[x].delete();
      expected_drops.delete();
      for (int p = 0; p < NPORT; p++) begin
        port_cells[p] = 0;
        for (int k = 0; k < SDR_NUM_CLASSES; k++) class_cells[p][k] = 0;
      end
      entries  = 0;
      taken    = 0;
      returned = 0;
    endfunction

    function int unsigned used();
      return int'(taken - returned);
    endfunction

    // =========================================================================
    // Cells
    // =========================================================================

    // A cell may come back from the allocator before the last eof of its
    // frame is seen, because the read engine reports a copy done when it
    // issues the last read. That is accepted once every copy is dequeued.
    function void on_take(int unsigned cell_no);
      sdr_buf_frame f;
      if (cell_no >= NCELL) begin
        report.fail($sformatf("allocator handed out cell %0d, beyond the pool", cell_no));
        return;
      end
      f = owner[cell_no];
      case (state[cell_no])
        CELL_FREE, CELL_RELEASED: ;
        CELL_FRAME: begin
          if (f != null && f.admitted > 0 && f.dequeued == f.admitted && !f.released) begin
            early_reuse++;
          end else begin
            report.fail($sformatf(
                        "allocator handed out cell %0d still held by %s",
                        cell_no,
                        (f != null) ? f.describe() : "a released chain"
                        ));
            return;
          end
        end
        default: begin
          report.fail($sformatf("allocator handed out cell %0d already held by ingress", cell_no));
          return;
        end
      endcase
      state[cell_no] = CELL_SPARE;
      owner[cell_no] = null;
      taken++;
    endfunction

    function void assign_cell(int unsigned cell_no, sdr_buf_frame f);
      if (state[cell_no] != CELL_SPARE) begin
        report.fail($sformatf("testbench used cell %0d that it does not hold", cell_no));
      end
      state[cell_no] = CELL_FRAME;
      owner[cell_no] = f;
      f.cells.push_back(cell_no);
    endfunction

    function void release_frame(sdr_buf_frame f);
      if (f.released) begin
        report.fail($sformatf("%s released twice by the model", f.describe()));
        return;
      end
      f.released = 1'b1;
      foreach (f.cells[i]) begin
        if (owner[f.cells[i]] == f) begin
          state[f.cells[i]] = CELL_RELEASED;
          owner[f.cells[i]] = null;
        end
      end
      returned += f.cells.size();
    endfunction

    function void on_ingress_release(sdr_buf_frame f);
      ingress_releases++;
      release_frame(f);
    endfunction

    // =========================================================================
    // Admission
    // =========================================================================

    function sdr_drop_e admission(sdr_buf_frame f, int unsigned p);
      if (used() > rcfg.pool_limit) return SDR_DROP_POOL;
      if (port_cells[p] + f.ncells > rcfg.port[p].egress_limit) return SDR_DROP_PORT_LIMIT;
      if (class_cells[p][f.cls] + f.ncells > rcfg.port[p].class_limit[f.cls]) begin
        return SDR_DROP_CLASS_LIMIT;
      end
      if (entries >= NQENTRY) return SDR_DROP_NO_QENTRY;
      return SDR_DROP_NONE;
    endfunction

    function void on_verdict(sdr_buf_frame f);
      sdr_drop_e reason;
      verdicts++;
      if (f.verdict_drop) begin
        verdict_drops++;
        release_frame(f);
        return;
      end
      for (int p = 0; p < NPORT; p++) begin
        if (f.dst_mask[p]) begin
          reason = admission(f, p);
          if (reason == SDR_DROP_NONE) begin
            sdr_buf_copy copy = new(f, p);
            queue[copy.queue].push_back(copy);
            port_cells[p] += f.ncells;
            class_cells[p][f.cls] += f.ncells;
            entries++;
            f.admitted++;
            copies_admitted++;
          end else begin
            expected_drops.push_back('{drop: reason, port: p});
            refusals[reason]++;
          end
        end
      end
      if (trace) begin
        report.note($sformatf(
                    "verdict %s: %0d admitted, %0d entries, %0d cells in use",
                    f.describe(),
                    f.admitted,
                    entries,
                    used()
                    ));
      end
      if (f.admitted == 0) begin
        release_frame(f);
      end else if (f.admitted > 1) begin
        multicast_frames++;
      end
    endfunction

    function void on_drop_event(sdr_cnt_evt_t evt);
      drop_rec_t expect_rec;
      if (evt.kind != SDR_EVT_DROP) begin
        report.fail($sformatf("cnt_o event of kind %0d, only admission drops expected", evt.kind));
        return;
      end
      if (expected_drops.size() == 0) begin
        report.fail($sformatf("unexpected drop event %s against port %0d", evt.drop.name(), evt.port
                    ));
        return;
      end
      expect_rec = expected_drops.pop_front();
      if (trace) report.note($sformatf("drop event %s port %0d", evt.drop.name(), evt.port));
      if (evt.drop != expect_rec.drop || evt.port != expect_rec.port) begin
        report.fail($sformatf(
                    "drop event %s against port %0d, expected %s against port %0d (%0d entries queued)",
                    evt.drop.name(),
                    evt.port,
                    expect_rec.drop.name(),
                    expect_rec.port,
                    entries
                    ));
      end
    endfunction

    // =========================================================================
    // Dequeue and read
    // =========================================================================

    function void on_dequeue(int unsigned q, int unsigned ctx);
      sdr_buf_copy copy;
      if (queue[q].size() == 0) begin
        report.fail($sformatf("dequeue of queue %0d accepted with no admitted copy", q));
        return;
      end
      copy = queue[q].pop_front();
      copy.ctx = ctx;
      copy.frame.dequeued++;
      reading[ctx].push_back(copy);
      entries--;
    endfunction

    function void on_beat(sdr_rd_beat_t rd);
      sdr_buf_copy                   copy;
      sdr_buf_frame                  f;
      int unsigned                   b;
      int unsigned                   nbytes;
      logic         [SDR_BEAT_W-1:0] want;
      logic         [SDR_BEAT_W-1:0] mask;
      if (rd.ctx >= NCTX || reading[rd.ctx].size() == 0) begin
        report.fail($sformatf("read beat for context %0d, which has no dequeued copy", rd.ctx));
        return;
      end
      copy = reading[rd.ctx][0];
      f = copy.frame;
      b = copy.beat;
      if (rd.sof != (b == 0) || rd.eof != (b == f.nbeats - 1)) begin
        report.fail($sformatf(
                    "context %0d beat %0d of %s has sof %0d eof %0d",
                    rd.ctx,
                    b,
                    f.describe(),
                    rd.sof,
                    rd.eof
                    ));
        return;
      end
      if (rd.sof && rd.meta != f.meta) begin
        report.fail($sformatf(
                    "context %0d %s meta %h, expected %h", rd.ctx, f.describe(), rd.meta, f.meta));
        return;
      end
      nbytes = rd.eof ? f.len - b * SDR_BEAT_BYTES : SDR_BEAT_BYTES;
      mask   = (nbytes == SDR_BEAT_BYTES) ? '1 : ((SDR_BEAT_W'(1) << (8 * nbytes)) - 1);
      want   = f.beat_data(b);
      if (rd.eof && rd.last_bytes != 5'(nbytes - 1)) begin
        report.fail($sformatf(
                    "context %0d %s last_bytes %0d, expected %0d",
                    rd.ctx,
                    f.describe(),
                    rd.last_bytes,
                    nbytes - 1
                    ));
        return;
      end
      if (((rd.data ^ want) & mask) != '0) begin
        report.fail($sformatf(
                    "context %0d beat %0d of %s data %h, expected %h",
                    rd.ctx,
                    b,
                    f.describe(),
                    rd.data & mask,
                    want & mask
                    ));
        return;
      end
      beats_read++;
      copy.beat++;
      if (rd.eof) begin
        void'(reading[rd.ctx].pop_front());
        port_cells[copy.port] -= f.ncells;
        class_cells[copy.port][f.cls] -= f.ncells;
        copies_read++;
        f.done++;
        if (f.done == f.admitted) release_frame(f);
      end
    endfunction

    // beats still to come on a context
    function int unsigned beats_owed(int unsigned ctx);
      int unsigned n = 0;
      foreach (reading[ctx][i]) n += reading[ctx][i].frame.nbeats - reading[ctx][i].beat;
      return n;
    endfunction

    function int unsigned queued_copies();
      int unsigned n = 0;
      for (int q = 0; q < NQ; q++) n += queue[q].size();
      return n;
    endfunction

    function bit quiet();
      if (expected_drops.size() != 0 || queued_copies() != 0) return 1'b0;
      for (int x = 0; x < NCTX; x++) if (reading[x].size() != 0) return 1'b0;
      return 1'b1;
    endfunction

    function string summary();
      return $sformatf(
          {
            "verdicts %0d, verdict drops %0d, ingress releases %0d, copies %0d admitted %0d read, ",
            "multicast frames %0d, beats read %0d, refusals pool %0d port %0d class %0d ",
            "qentry %0d, early reuse %0d"
          },
          verdicts,
          verdict_drops,
          ingress_releases,
          copies_admitted,
          copies_read,
          multicast_frames,
          beats_read,
          refusals[SDR_DROP_POOL],
          refusals[SDR_DROP_PORT_LIMIT],
          refusals[SDR_DROP_CLASS_LIMIT],
          refusals[SDR_DROP_NO_QENTRY],
          early_reuse
      );
    endfunction

  endclass

endpackage
