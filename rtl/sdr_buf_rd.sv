// =============================================================================
// sdr_buf_rd.sv : per-context read engines of the shared buffer
// =============================================================================

module sdr_buf_rd
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    localparam int unsigned NCTX = CFG.num_ctx,
    localparam int unsigned CTX_IDX_W = (NCTX > 1) ? $clog2(NCTX) : 1
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    // frame copies from the queue manager
    input  logic                                               start_valid_i,
    output logic                                               start_ready_o,
    input  sdr_rd_start_t                                      start_i,
    output logic                                               done_valid_o,
    input  logic                                               done_ready_i,
    output sdr_rd_done_t                                       done_o,
    output logic          [      NCTX-1:0]                     eng_idle_o,
    // credits from the egress beat FIFOs
    input  logic          [      NCTX-1:0]                     eg_credit_i,
    // beat requests to the buffer port
    output logic          [      NCTX-1:0]                     req_o,
    output logic          [      NCTX-1:0]                     first_o,
    output logic          [      NCTX-1:0]                     eof_o,
    output logic          [      NCTX-1:0][SDR_BUF_ADDR_W-1:0] addr_o,
    output logic          [      NCTX-1:0][               4:0] last_bytes_o,
    output sdr_meta_t     [      NCTX-1:0]                     meta_o,
    input  logic          [      NCTX-1:0]                     gnt_i,
    // successor link reads
    output logic                                               succ_valid_o,
    input  logic                                               succ_ready_i,
    output logic          [ SDR_CTX_W-1:0]                     succ_ctx_o,
    output logic          [SDR_CELL_W-1:0]                     succ_cell_o,
    input  logic                                               succ_rsp_valid_i,
    input  logic          [ SDR_CTX_W-1:0]                     succ_rsp_ctx_i,
    input  logic          [SDR_CELL_W-1:0]                     succ_rsp_next_i
);

  localparam int unsigned CREDIT_W = $clog2(CFG.eg_fifo_beats + 1);
  localparam int unsigned NBEAT_W = $clog2(SDR_MAX_FRAME / SDR_BEAT_BYTES + 1);

  // ===========================================================================
  // Start acceptance
  // ===========================================================================

  // Starts are taken in any cycle once out of reset. The queue manager only
  // starts an engine that reports idle, which the assertions below check.
  logic run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign start_ready_o = run_q;

  logic start_take;
  logic [NBEAT_W-1:0] start_beats;

  assign start_take = start_valid_i && start_ready_o;
  assign start_beats = NBEAT_W'(start_i.meta.len[SDR_LEN_W-1:5]) +
      NBEAT_W'(start_i.meta.len[4:0] != '0);

  // ===========================================================================
  // Engines
  // ===========================================================================

  logic [NCTX-1:0] busy_q;
  logic [NCTX-1:0] done_pend_q;
  logic [NCTX-1:0] succ_req_q;
  logic [NCTX-1:0] done_take;
  logic [NCTX-1:0] succ_take;
  logic [NCTX-1:0][SDR_CELL_W-1:0] cur_cell_q;
  sdr_rd_done_t [NCTX-1:0] done_info_q;

  for (genvar c = 0; c < NCTX; c++) begin : g_eng
    // 1 GbE contexts have the smaller egress FIFO and as many credits
    localparam bit SLOW = sdr_port_slow(CFG.port_10g, CFG.cpu_port, c / 2);
    localparam int unsigned DEPTH = SLOW ? CFG.eg_fifo_beats_1g : CFG.eg_fifo_beats;

    logic pos_valid_q;
    logic first_q;
    logic beat_q;
    logic next_valid_q;
    logic [SDR_CELL_W-1:0] next_cell_q;
    logic [NBEAT_W-1:0] beats_left_q;
    logic [4:0] last_bytes_q;
    logic [CREDIT_W-1:0] credit_q;
    sdr_meta_t meta_q;

    logic start_hit;
    logic rsp_hit;
    logic next_avail;
    logic [SDR_CELL_W-1:0] next_cell;
    logic last_beat;

    assign start_hit = start_take && (start_i.ctx == SDR_CTX_W'(c));
    assign rsp_hit = succ_rsp_valid_i && (succ_rsp_ctx_i == SDR_CTX_W'(c));
    assign next_avail = next_valid_q || rsp_hit;
    assign next_cell = next_valid_q ? next_cell_q : succ_rsp_next_i;
    assign last_beat = (beats_left_q == NBEAT_W'(1));

    // frame position
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q[c]      <= 1'b0;
        done_pend_q[c] <= 1'b0;
        succ_req_q[c]  <= 1'b0;
        pos_valid_q    <= 1'b0;
        first_q        <= 1'b0;
        beat_q         <= 1'b0;
        next_valid_q   <= 1'b0;
        beats_left_q   <= '0;
      end else begin
        if (done_take[c]) begin
          done_pend_q[c] <= 1'b0;
        end
        if (succ_take[c]) begin
          succ_req_q[c] <= 1'b0;
        end

        // a discarded copy reports done without a beat
        if (start_hit && start_i.discard) begin
          done_pend_q[c] <= 1'b1;
        end else if (start_hit) begin
          busy_q[c]     <= 1'b1;
          pos_valid_q   <= 1'b1;
          first_q       <= 1'b1;
          beat_q        <= 1'b0;
          next_valid_q  <= 1'b0;
          beats_left_q  <= start_beats;
          succ_req_q[c] <= (start_beats > NBEAT_W'(SDR_BEATS_PER_CELL));
        end else if (gnt_i[c]) begin
          first_q <= 1'b0;
          beats_left_q <= beats_left_q - NBEAT_W'(1);
          if (last_beat) begin
            busy_q[c]      <= 1'b0;
            pos_valid_q    <= 1'b0;
            done_pend_q[c] <= 1'b1;
          end else if (!beat_q) begin
            beat_q <= 1'b1;
          end else begin
            // step into the successor cell, or wait for its link
            beat_q <= 1'b0;
            next_valid_q <= 1'b0;
            if (next_avail) begin
              succ_req_q[c] <= (beats_left_q - NBEAT_W'(1) > NBEAT_W'(SDR_BEATS_PER_CELL));
            end else begin
              pos_valid_q <= 1'b0;
            end
          end
        end

        // link arriving outside a cell step
        if (rsp_hit && !(gnt_i[c] && beat_q && !last_beat)) begin
          if (pos_valid_q) begin
            next_valid_q <= 1'b1;
          end else begin
            pos_valid_q   <= 1'b1;
            succ_req_q[c] <= (beats_left_q > NBEAT_W'(SDR_BEATS_PER_CELL));
          end
        end
      end
    end

    // cell pointers
    always_ff @(posedge clk) begin
      if (start_hit) begin
        cur_cell_q[c] <= start_i.head;
      end else if (gnt_i[c] && beat_q && !last_beat && next_avail) begin
        cur_cell_q[c] <= next_cell;
      end else if (rsp_hit && !pos_valid_q) begin
        cur_cell_q[c] <= succ_rsp_next_i;
      end
      if (rsp_hit && pos_valid_q) begin
        next_cell_q <= succ_rsp_next_i;
      end
    end

    // frame record
    always_ff @(posedge clk) begin
      if (start_hit) begin
        meta_q <= start_i.meta;
        last_bytes_q <= 5'(start_i.meta.len - SDR_LEN_W'(1));
        done_info_q[c] <= '{
            ctx: start_i.ctx,
            head: start_i.head,
            tail: start_i.tail,
            ncells: start_i.ncells,
            multi: start_i.multi,
            cls: start_i.cls
        };
      end
    end

    // credits
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q <= CREDIT_W'(DEPTH);
      end else begin
        credit_q <= credit_q - CREDIT_W'(gnt_i[c]) + CREDIT_W'(eg_credit_i[c]);
      end
    end

    assign req_o[c] = busy_q[c] && pos_valid_q && (credit_q != '0);
    assign first_o[c] = first_q;
    assign eof_o[c] = last_beat;
    assign addr_o[c] = {cur_cell_q[c], beat_q};
    assign last_bytes_o[c] = last_bytes_q;
    assign meta_o[c] = meta_q;
    assign eng_idle_o[c] = !busy_q[c] && !done_pend_q[c];

`ifndef SYNTHESIS
    a_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n) credit_q <= CREDIT_W'(DEPTH))
    else $error("sdr_buf_rd: context %0d credit above the FIFO depth", c);
    a_gnt_requested :
    assert property (@(posedge clk) disable iff (!rst_n) gnt_i[c] |-> req_o[c])
    else $error("sdr_buf_rd: context %0d granted without a request", c);
    a_rsp_expected :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_hit |-> busy_q[c] && !next_valid_q)
    else $error("sdr_buf_rd: context %0d got an unexpected link", c);
    a_start_idle :
    assert property (@(posedge clk) disable iff (!rst_n) start_hit |-> eng_idle_o[c])
    else $error("sdr_buf_rd: start for busy context %0d", c);
`endif
  end

  // ===========================================================================
  // Successor link requests
  // ===========================================================================

  logic [NCTX-1:0] succ_take_raw;
  logic [CTX_IDX_W-1:0] succ_idx;
  logic succ_any;
  logic succ_load;

  assign succ_load = !succ_valid_o || succ_ready_i;

  sdr_rr_arb #(
      .N(NCTX)
  ) u_succ_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (succ_req_q),
      .take_i     (succ_load),
      .gnt_o      (succ_take_raw),
      .gnt_idx_o  (succ_idx),
      .gnt_valid_o(succ_any)
  );

  assign succ_take = succ_load ? succ_take_raw : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      succ_valid_o <= 1'b0;
    end else if (succ_load) begin
      succ_valid_o <= succ_any;
    end
  end

  always_ff @(posedge clk) begin
    if (succ_load) begin
      succ_ctx_o  <= SDR_CTX_W'(succ_idx);
      succ_cell_o <= cur_cell_q[succ_idx];
    end
  end

  // ===========================================================================
  // Done reports
  // ===========================================================================

  logic [NCTX-1:0] done_take_raw;
  logic [CTX_IDX_W-1:0] done_idx;
  logic done_any;
  logic done_load;

  assign done_load = !done_valid_o || done_ready_i;
  assign done_take = done_load ? done_take_raw : '0;

  sdr_rr_arb #(
      .N(NCTX)
  ) u_done_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (done_pend_q),
      .take_i     (done_load),
      .gnt_o      (done_take_raw),
      .gnt_idx_o  (done_idx),
      .gnt_valid_o(done_any)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_o <= 1'b0;
    end else if (done_load) begin
      done_valid_o <= done_any;
    end
  end

  always_ff @(posedge clk) begin
    if (done_load) begin
      done_o <= done_info_q[done_idx];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_gnt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt_i))
  else $error("sdr_buf_rd: more than one beat granted");
  a_start_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_take |-> start_i.meta.len >= SDR_LEN_W'(SDR_MIN_FRAME)
      && start_i.meta.len <= SDR_LEN_W'(SDR_MAX_FRAME))
  else $error("sdr_buf_rd: start with frame length %0d", start_i.meta.len);
  a_start_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_take |-> 32'(start_i.ncells) == (32'(start_beats) + 1) / 2)
  else $error("sdr_buf_rd: start cell count does not match the length");
  a_done_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ))
  else $error("sdr_buf_rd: done changed while stalled");
  a_succ_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      succ_valid_o && !succ_ready_i |=> succ_valid_o && $stable(
      {succ_ctx_o, succ_cell_o}
  ))
  else $error("sdr_buf_rd: successor request changed while stalled");
`endif

endmodule
