// =============================================================================
// sdr_buf_rd_m08_fv.sv : miter of sdr_buf_rd and its mutant M08
// =============================================================================

module sdr_buf_rd_m08_fv
  import sdr_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           start_valid,
    input sdr_rd_start_t                  start,
    input logic                           done_ready,
    input logic          [          1:0] eg_credit,
    input logic          [          1:0] gnt,
    input logic                           succ_ready,
    input logic                           succ_rsp_valid,
    input logic          [SDR_CTX_W-1:0]  succ_rsp_ctx,
    input logic          [SDR_CELL_W-1:0] succ_rsp_next
);

  // two contexts, as the fault stays within its own context
  function automatic sdr_cfg_t small_cfg();
    sdr_cfg_t cfg = SDR_CFG_ZONE;
    cfg.num_ctx = 2;
    return cfg;
  endfunction

  localparam sdr_cfg_t CFG = small_cfg();
  localparam int unsigned NCTX = 2;

  logic          [1:0]                                start_ready;
  logic          [1:0]                                done_valid;
  sdr_rd_done_t  [1:0]                                done;
  logic          [1:0][NCTX-1:0]                      eng_idle;
  logic          [1:0][NCTX-1:0]                      req;
  logic          [1:0][NCTX-1:0]                      first;
  logic          [1:0][NCTX-1:0]                      eof;
  logic          [1:0][NCTX-1:0][SDR_BUF_ADDR_W-1:0]  addr;
  logic          [1:0][NCTX-1:0][               4:0]  last_bytes;
  sdr_meta_t     [1:0][NCTX-1:0]                      meta;
  logic          [1:0]                                succ_valid;
  logic          [1:0][SDR_CTX_W-1:0]                 succ_ctx;
  logic          [1:0][SDR_CELL_W-1:0]                succ_cell;

  sdr_buf_rd #(
      .CFG(CFG)
  ) u_gold (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid_i   (start_valid),
      .start_ready_o   (start_ready[0]),
      .start_i         (start),
      .done_valid_o    (done_valid[0]),
      .done_ready_i    (done_ready),
      .done_o          (done[0]),
      .eng_idle_o      (eng_idle[0]),
      .eg_credit_i     (eg_credit),
      .req_o           (req[0]),
      .first_o         (first[0]),
      .eof_o           (eof[0]),
      .addr_o          (addr[0]),
      .last_bytes_o    (last_bytes[0]),
      .meta_o          (meta[0]),
      .gnt_i           (gnt),
      .succ_valid_o    (succ_valid[0]),
      .succ_ready_i    (succ_ready),
      .succ_ctx_o      (succ_ctx[0]),
      .succ_cell_o     (succ_cell[0]),
      .succ_rsp_valid_i(succ_rsp_valid),
      .succ_rsp_ctx_i  (succ_rsp_ctx),
      .succ_rsp_next_i (succ_rsp_next)
  );

  sdr_buf_rd_mutant #(
      .CFG(CFG)
  ) u_mutant (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid_i   (start_valid),
      .start_ready_o   (start_ready[1]),
      .start_i         (start),
      .done_valid_o    (done_valid[1]),
      .done_ready_i    (done_ready),
      .done_o          (done[1]),
      .eng_idle_o      (eng_idle[1]),
      .eg_credit_i     (eg_credit),
      .req_o           (req[1]),
      .first_o         (first[1]),
      .eof_o           (eof[1]),
      .addr_o          (addr[1]),
      .last_bytes_o    (last_bytes[1]),
      .meta_o          (meta[1]),
      .gnt_i           (gnt),
      .succ_valid_o    (succ_valid[1]),
      .succ_ready_i    (succ_ready),
      .succ_ctx_o      (succ_ctx[1]),
      .succ_cell_o     (succ_cell[1]),
      .succ_rsp_valid_i(succ_rsp_valid),
      .succ_rsp_ctx_i  (succ_rsp_ctx),
      .succ_rsp_next_i (succ_rsp_next)
  );

  // ===========================================================================
  // State of both copies
  // ===========================================================================

  // Registers without reset power up alike in both copies, and every
  // register is equal at all times except the mutated flag, which may differ
  // only while its context is idle. A start, the only way out of idle, sets
  // it in both.
  logic started_q;
  logic same_top;
  logic [NCTX-1:0] same_ctx;

  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign same_top = (u_gold.run_q == u_mutant.run_q) &&
      (u_gold.busy_q == u_mutant.busy_q) &&
      (u_gold.done_pend_q == u_mutant.done_pend_q) &&
      (u_gold.succ_req_q == u_mutant.succ_req_q) &&
      (u_gold.cur_cell_q == u_mutant.cur_cell_q) &&
      (u_gold.done_info_q == u_mutant.done_info_q) &&
      (u_gold.u_succ_arb.mask_q == u_mutant.u_succ_arb.mask_q) &&
      (u_gold.u_done_arb.mask_q == u_mutant.u_done_arb.mask_q) &&
      (u_gold.succ_valid_o == u_mutant.succ_valid_o) &&
      (u_gold.succ_ctx_o == u_mutant.succ_ctx_o) &&
      (u_gold.succ_cell_o == u_mutant.succ_cell_o) &&
      (u_gold.done_valid_o == u_mutant.done_valid_o) &&
      (u_gold.done_o == u_mutant.done_o);

  for (genvar c = 0; c < NCTX; c++) begin : g_ctx
    assign same_ctx[c] = (u_gold.g_eng[c].first_q == u_mutant.g_eng[c].first_q) &&
        (u_gold.g_eng[c].beat_q == u_mutant.g_eng[c].beat_q) &&
        (u_gold.g_eng[c].next_valid_q == u_mutant.g_eng[c].next_valid_q) &&
        (u_gold.g_eng[c].next_cell_q == u_mutant.g_eng[c].next_cell_q) &&
        (u_gold.g_eng[c].beats_left_q == u_mutant.g_eng[c].beats_left_q) &&
        (u_gold.g_eng[c].last_bytes_q == u_mutant.g_eng[c].last_bytes_q) &&
        (u_gold.g_eng[c].credit_q == u_mutant.g_eng[c].credit_q) &&
        (u_gold.g_eng[c].meta_q == u_mutant.g_eng[c].meta_q) &&
        ((u_gold.g_eng[c].pos_valid_q == u_mutant.g_eng[c].pos_valid_q) || !u_gold.busy_q[c]);
  end

  // Grants go only to requesting contexts, and a successor link only to a
  // busy context that waits for one (asserted in sdr_buf_rd on the same nets
  // as a_gnt_requested and a_rsp_expected, in every simulation of sdr_buf).
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
      assume (same_top && (&same_ctx));
    end
    for (int c = 0; c < int'(NCTX); c++) begin
      if (gnt[c]) begin
        assume (req[0][c]);
      end
      if (succ_rsp_valid && (succ_rsp_ctx == SDR_CTX_W'(c))) begin
        assume (u_gold.busy_q[c]);
        assume (!((c == 0) ? u_gold.g_eng[0].next_valid_q : u_gold.g_eng[1].next_valid_q));
      end
    end
  end

  // ===========================================================================
  // Outputs and state
  // ===========================================================================

  always_comb begin
    if (started_q) begin
      assert (start_ready[0] == start_ready[1]);
      assert (done_valid[0] == done_valid[1]);
      assert (done[0] == done[1]);
      assert (eng_idle[0] == eng_idle[1]);
      assert (req[0] == req[1]);
      assert (first[0] == first[1]);
      assert (eof[0] == eof[1]);
      assert (addr[0] == addr[1]);
      assert (last_bytes[0] == last_bytes[1]);
      assert (meta[0] == meta[1]);
      assert (succ_valid[0] == succ_valid[1]);
      assert (succ_ctx[0] == succ_ctx[1]);
      assert (succ_cell[0] == succ_cell[1]);

      // state, which makes the proof inductive
      assert (same_top && (&same_ctx));
    end
  end

endmodule
