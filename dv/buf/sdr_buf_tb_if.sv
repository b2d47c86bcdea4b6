// =============================================================================
// sdr_buf_tb_if.sv : signals between the buffer testbench and sdr_buf
// =============================================================================

interface sdr_buf_tb_if
  import sdr_pkg::*;
(
    input logic clk
);

  localparam sdr_cfg_t CFG = SDR_CFG_ZONE;
  localparam int unsigned NCTX = CFG.num_ctx;
  localparam int unsigned NQ = CFG.num_queues;

  // reset and configuration
  logic                              rst_n;
  logic                              init_done;
  sdr_rcfg_t                         rcfg;

  // ingress side
  logic                              free_valid;
  logic         [    SDR_CELL_W-1:0] free_cell;
  logic                              free_take;
  logic                              wr_valid;
  logic                              wr_ready;
  sdr_wr_beat_t                      wr;
  logic                              link_valid;
  logic                              link_ready;
  sdr_link_t                         link;
  logic                              rel_valid;
  logic                              rel_ready;
  sdr_release_t                      rel;

  // join side
  logic                              vd_valid;
  logic                              vd_ready;
  sdr_verdict_t                      vd;

  // scheduler side
  logic         [            NQ-1:0] hoq_valid;
  sdr_hoq_t     [            NQ-1:0] hoq;
  logic                              deq_valid;
  logic                              deq_ready;
  sdr_deq_t                          deq;
  logic         [          NCTX-1:0] ctx_idle;

  // egress side
  logic                              rd_valid;
  sdr_rd_beat_t                      rd;
  logic         [          NCTX-1:0] eg_credit;

  // status
  logic         [SDR_CELL_CNT_W-1:0] free_cells;
  sdr_cnt_evt_t                      cnt;

endinterface
