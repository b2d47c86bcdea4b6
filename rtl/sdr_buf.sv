// =============================================================================
// sdr_buf.sv : shared buffer, cell store and queue manager
// =============================================================================

module sdr_buf
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    localparam int unsigned NCTX = CFG.num_ctx,
    localparam int unsigned NQ = CFG.num_queues
) (
    input  logic                              clk,
    input  logic                              rst_n,
    output logic                              init_done_o,
    input  sdr_rcfg_t                         rcfg_i,
    // cells and writes from ingress
    output logic                              free_valid_o,
    output logic         [    SDR_CELL_W-1:0] free_cell_o,
    input  logic                              free_take_i,
    input  logic                              wr_valid_i,
    output logic                              wr_ready_o,
    input  sdr_wr_beat_t                      wr_i,
    input  logic                              link_valid_i,
    output logic                              link_ready_o,
    input  sdr_link_t                         link_i,
    input  logic                              rel_valid_i,
    output logic                              rel_ready_o,
    input  sdr_release_t                      rel_i,
    // verdicts from the join
    input  logic                              vd_valid_i,
    output logic                              vd_ready_o,
    input  sdr_verdict_t                      vd_i,
    // queues and dispatch
    output logic         [            NQ-1:0] hoq_valid_o,
    output sdr_hoq_t     [            NQ-1:0] hoq_o,
    input  logic                              deq_valid_i,
    output logic                              deq_ready_o,
    input  sdr_deq_t                          deq_i,
    output logic         [          NCTX-1:0] ctx_idle_o,
    // read beats to egress
    output logic                              rd_valid_o,
    output sdr_rd_beat_t                      rd_o,
    input  logic         [          NCTX-1:0] eg_credit_i,
    // status and counters
    output logic         [SDR_CELL_CNT_W-1:0] free_cells_o,
    output sdr_cnt_evt_t                      cnt_o
);

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  logic [SDR_CELL_CNT_W-1:0] used_cells;

  logic start_valid;
  logic start_ready;
  sdr_rd_start_t start;
  logic done_valid;
  logic done_ready;
  sdr_rd_done_t done;
  logic [NCTX-1:0] eng_idle;

  logic qm_rel_valid;
  logic qm_rel_ready;
  sdr_release_t qm_rel;

  logic succ_valid;
  logic succ_ready;
  logic [SDR_CTX_W-1:0] succ_ctx;
  logic [SDR_CELL_W-1:0] succ_cell;
  logic succ_rsp_valid;
  logic [SDR_CTX_W-1:0] succ_rsp_ctx;
  logic [SDR_CELL_W-1:0] succ_rsp_next;

  logic [NCTX-1:0] beat_req;
  logic [NCTX-1:0] beat_first;
  logic [NCTX-1:0] beat_eof;
  logic [NCTX-1:0][SDR_BUF_ADDR_W-1:0] beat_addr;
  logic [NCTX-1:0][4:0] beat_last_bytes;
  sdr_meta_t [NCTX-1:0] beat_meta;
  logic [NCTX-1:0] beat_gnt;

  // ===========================================================================
  // Queue manager
  // ===========================================================================

  sdr_buf_qm #(
      .CFG(CFG)
  ) u_qm (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done_o  (init_done_o),
      .rcfg_i       (rcfg_i),
      .vd_valid_i   (vd_valid_i),
      .vd_ready_o   (vd_ready_o),
      .vd_i         (vd_i),
      .used_cells_i (used_cells),
      .hoq_valid_o  (hoq_valid_o),
      .hoq_o        (hoq_o),
      .deq_valid_i  (deq_valid_i),
      .deq_ready_o  (deq_ready_o),
      .deq_i        (deq_i),
      .ctx_idle_o   (ctx_idle_o),
      .eng_idle_i   (eng_idle),
      .start_valid_o(start_valid),
      .start_ready_i(start_ready),
      .start_o      (start),
      .done_valid_i (done_valid),
      .done_ready_o (done_ready),
      .done_i       (done),
      .rel_valid_o  (qm_rel_valid),
      .rel_ready_i  (qm_rel_ready),
      .rel_o        (qm_rel),
      .cnt_o        (cnt_o)
  );

  // ===========================================================================
  // Cell allocation and links
  // ===========================================================================

  sdr_buf_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .free_valid_o    (free_valid_o),
      .free_cell_o     (free_cell_o),
      .free_take_i     (free_take_i),
      .link_valid_i    (link_valid_i),
      .link_ready_o    (link_ready_o),
      .link_i          (link_i),
      .rel_valid_i     (rel_valid_i),
      .rel_ready_o     (rel_ready_o),
      .rel_i           (rel_i),
      .qm_rel_valid_i  (qm_rel_valid),
      .qm_rel_ready_o  (qm_rel_ready),
      .qm_rel_i        (qm_rel),
      .succ_valid_i    (succ_valid),
      .succ_ready_o    (succ_ready),
      .succ_ctx_i      (succ_ctx),
      .succ_cell_i     (succ_cell),
      .succ_rsp_valid_o(succ_rsp_valid),
      .succ_rsp_ctx_o  (succ_rsp_ctx),
      .succ_rsp_next_o (succ_rsp_next),
      .used_cells_o    (used_cells),
      .free_cells_o    (free_cells_o)
  );

  // ===========================================================================
  // Read engines
  // ===========================================================================

  sdr_buf_rd #(
      .CFG(CFG)
  ) u_rd (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid_i   (start_valid),
      .start_ready_o   (start_ready),
      .start_i         (start),
      .done_valid_o    (done_valid),
      .done_ready_i    (done_ready),
      .done_o          (done),
      .eng_idle_o      (eng_idle),
      .eg_credit_i     (eg_credit_i),
      .req_o           (beat_req),
      .first_o         (beat_first),
      .eof_o           (beat_eof),
      .addr_o          (beat_addr),
      .last_bytes_o    (beat_last_bytes),
      .meta_o          (beat_meta),
      .gnt_i           (beat_gnt),
      .succ_valid_o    (succ_valid),
      .succ_ready_i    (succ_ready),
      .succ_ctx_o      (succ_ctx),
      .succ_cell_o     (succ_cell),
      .succ_rsp_valid_i(succ_rsp_valid),
      .succ_rsp_ctx_i  (succ_rsp_ctx),
      .succ_rsp_next_i (succ_rsp_next)
  );

  // ===========================================================================
  // Data RAM and port arbiter
  // ===========================================================================

  sdr_buf_port #(
      .CFG(CFG)
  ) u_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_valid_i     (wr_valid_i),
      .wr_ready_o     (wr_ready_o),
      .wr_i           (wr_i),
      .rd_req_i       (beat_req),
      .rd_first_i     (beat_first),
      .rd_eof_i       (beat_eof),
      .rd_addr_i      (beat_addr),
      .rd_last_bytes_i(beat_last_bytes),
      .rd_meta_i      (beat_meta),
      .rd_gnt_o       (beat_gnt),
      .rd_valid_o     (rd_valid_o),
      .rd_o           (rd_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_rd_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rd_valid_o))
  else $error("sdr_buf: unknown read valid");
  a_rd_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid_o |-> 32'(rd_o.ctx) < NCTX)
  else $error("sdr_buf: read beat for context %0d", rd_o.ctx);
  a_pool_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(free_cells_o) + 32'(used_cells) == SDR_NUM_CELLS)
  else $error("sdr_buf: free plus used cells is not %0d", SDR_NUM_CELLS);
`endif

endmodule
