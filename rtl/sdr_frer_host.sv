// =============================================================================
// sdr_frer_host.sv : FRER table reads for the host
// =============================================================================

module sdr_frer_host
  import sdr_pkg::*;
  import sdr_frer_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter type rd_req_t = sdr_tbl_rd_req_t,
    parameter type rd_rsp_t = sdr_tbl_rd_rsp_t,
    localparam int unsigned HANDLE_W = $clog2(CFG.num_handles),
    localparam int unsigned FUNC_W = $clog2(CFG.num_recovery)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       init_done_i,
    // no reads while a commit applies its entries, and each table only
    // where no frame uses its port
    input  logic                       open_i,
    input  logic                       map_free_i,
    input  logic                       gen_free_i,
    input  logic                       func_free_i,
    input  logic                       hrd_valid_i,
    output logic                       hrd_ready_o,
    input  rd_req_t                    hrd_i,
    // RAM reads in their slots
    output logic                       map_o,
    output logic                       gen_o,
    output logic                       func_o,
    output logic       [ HANDLE_W-1:0] index_o,
    input  frer_map_t                  map_rdata_i,
    input  logic       [SDR_SEQ_W-1:0] gen_rdata_i,
    // the host sees the parameters, RECOV_SEQ and TAKE_ANY
    /* verilator lint_off UNUSEDSIGNAL */
    input  frer_func_t                 func_rdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [   FUNC_W-1:0] func_index_o,
    input  logic                       func_take_i,
    output logic                       hrd_rsp_valid_o,
    output rd_rsp_t                    hrd_rsp_o
);

  // ===========================================================================
  // Request
  // ===========================================================================

  logic hrd_valid_q;
  rd_req_t hrd_q;
  logic slot;
  logic none;

  assign hrd_ready_o = init_done_i && !hrd_valid_q;
  assign slot = hrd_valid_q && open_i;
  assign map_o = slot && (hrd_q.tbl == SDR_TBL_FRER_MAP) && map_free_i;
  assign gen_o = slot && (hrd_q.tbl == SDR_TBL_SEQGEN) && gen_free_i;
  assign func_o = slot && (hrd_q.tbl == SDR_TBL_RECOVERY) && func_free_i;
  assign none = slot && (hrd_q.tbl == 2'd3);
  assign index_o = hrd_q.index[HANDLE_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hrd_valid_q <= 1'b0;
    end else if (hrd_valid_i && hrd_ready_o) begin
      hrd_valid_q <= 1'b1;
    end else if (map_o || gen_o || func_o || none) begin
      hrd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (hrd_valid_i && hrd_ready_o) begin
      hrd_q <= hrd_i;
    end
  end

  // ===========================================================================
  // Response
  // ===========================================================================

  logic map_rsp_q;
  logic gen_rsp_q;
  logic func_rsp_q;
  logic none_rsp_q;
  logic [FUNC_W-1:0] func_index_q;

  assign func_index_o = func_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_rsp_q       <= 1'b0;
      gen_rsp_q       <= 1'b0;
      func_rsp_q      <= 1'b0;
      none_rsp_q      <= 1'b0;
      hrd_rsp_valid_o <= 1'b0;
    end else begin
      map_rsp_q       <= map_o;
      gen_rsp_q       <= gen_o;
      func_rsp_q      <= func_o;
      none_rsp_q      <= none;
      hrd_rsp_valid_o <= map_rsp_q || gen_rsp_q || func_rsp_q || none_rsp_q;
    end
  end

  always_ff @(posedge clk) begin
    if (func_o) begin
      func_index_q <= hrd_q.index[FUNC_W-1:0];
    end
    hrd_rsp_o <= '0;
    if (map_rsp_q) begin
      hrd_rsp_o.data[0]                 <= map_rdata_i.gen_en;
      hrd_rsp_o.data[15:8]              <= map_rdata_i.gen;
      hrd_rsp_o.data[16]                <= map_rdata_i.pop;
      hrd_rsp_o.data[32]                <= map_rdata_i.ind_en;
      hrd_rsp_o.data[47:40]             <= map_rdata_i.ind;
      hrd_rsp_o.data[48]                <= map_rdata_i.rcvy_en;
      hrd_rsp_o.data[63:56]             <= map_rdata_i.rcvy;
      hrd_rsp_o.data[64+:SDR_MAX_PORTS] <= map_rdata_i.split_mask;
      hrd_rsp_o.data[95]                <= map_rdata_i.split_en;
    end else if (gen_rsp_q) begin
      hrd_rsp_o.data[SDR_SEQ_W-1:0] <= gen_rdata_i;
    end else if (func_rsp_q) begin
      hrd_rsp_o.data[0]                  <= func_rdata_i.valid;
      hrd_rsp_o.data[1]                  <= func_rdata_i.match;
      hrd_rsp_o.data[2]                  <= func_rdata_i.latent_en;
      hrd_rsp_o.data[13:8]               <= func_rdata_i.history;
      hrd_rsp_o.data[19:16]              <= func_rdata_i.paths;
      hrd_rsp_o.data[32+:FRER_TIMEOUT_W] <= func_rdata_i.reset_timeout;
      hrd_rsp_o.data[79:64]              <= func_rdata_i.latent_diff;
      hrd_rsp_o.data[95:80]              <= func_rdata_i.latent_period;
      hrd_rsp_o.data[111:96]             <= func_rdata_i.recov_seq;
      hrd_rsp_o.data[112]                <= func_rdata_i.take_any || func_take_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({map_o, gen_o, func_o, none}))
  else $error("sdr_frer_host: two reads in one cycle");

`endif

endmodule
