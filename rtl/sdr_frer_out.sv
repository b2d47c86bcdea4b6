// =============================================================================
// sdr_frer_out.sv : FRER verdict edit, output FIFO and events
// =============================================================================

module sdr_frer_out
  import sdr_pkg::*;
  import sdr_frer_pkg::*;
#(
    parameter type cdesc_t = sdr_cdesc_t,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned STAT_DEPTH = 16,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // stage b
    input  logic                          b_valid_i,
    input  logic                          b_active_i,
    input  cdesc_t                        b_desc_i,
    // only the tag and split fields are edited in
    /* verilator lint_off UNUSEDSIGNAL */
    input  frer_map_t                     b_map_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [SDR_SEQ_W-1:0] b_seq_i,
    input  logic                          discard_i,
    input  sdr_drop_e                     reason_i,
    // the commit token leaves when the commit ends
    input  logic                          token_i,
    input  cdesc_t                        token_desc_i,
    output logic                          out_valid_o,
    input  logic                          out_ready_i,
    output cdesc_t                        out_o,
    output logic          [    CNT_W-1:0] count_o,
    // recovery counter events
    input  sdr_stat_evt_t                 ind_stat_i,
    input  sdr_stat_evt_t                 rcvy_stat_i,
    input  sdr_stat_evt_t                 scan_stat_i,
    output logic                          scan_room_o,
    output sdr_stat_evt_t                 rf_stat_o,
    output sdr_cnt_evt_t                  cnt_o
);

  // ===========================================================================
  // Verdict edit
  // ===========================================================================

  logic   out_push;
  logic   out_ready;
  cdesc_t out_data;

  always_comb begin
    out_data = b_desc_i;
    if (token_i) begin
      out_data = token_desc_i;
    end else if (b_active_i) begin
      if (discard_i) begin
        out_data.stream.drop = 1'b1;
        out_data.stream.drop_reason = reason_i;
      end else begin
        if (b_map_i.gen_en) begin
          out_data.stream.seq = b_seq_i;
          out_data.stream.rtag_push = !b_desc_i.desc.rtag;
          out_data.stream.rtag_rewrite = b_desc_i.desc.rtag;
        end else if (b_map_i.pop && b_desc_i.desc.rtag) begin
          out_data.stream.rtag_pop = 1'b1;
        end
        if (b_map_i.split_en) begin
          out_data.stream.split_valid = 1'b1;
          out_data.stream.split_mask  = b_map_i.split_mask;
        end
      end
    end
  end

  assign out_push = b_valid_i || token_i;

  // ===========================================================================
  // Output FIFO
  // ===========================================================================

  sdr_fifo #(
      .T    (cdesc_t),
      .DEPTH(DEPTH)
  ) u_out_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (out_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (count_o)
  );

  // drop count at the ingress port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_o <= '0;
    end else begin
      cnt_o <= '{
          valid: b_valid_i && b_active_i && discard_i,
          kind: SDR_EVT_DROP,
          drop: reason_i,
          port: b_desc_i.desc.src_port,
          bytes: b_desc_i.desc.len
      };
    end
  end

  // ===========================================================================
  // Recovery statistics
  // ===========================================================================

  sdr_frer_stat #(
      .DEPTH(STAT_DEPTH)
  ) u_stat (
      .clk        (clk),
      .rst_n      (rst_n),
      .ind_i      (ind_stat_i),
      .rcvy_i     (rcvy_stat_i),
      .scan_i     (scan_stat_i),
      .scan_room_o(scan_room_o),
      .stat_o     (rf_stat_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_ready)
  else $error("sdr_frer_out: output FIFO overflow");

  a_token_alone :
  assert property (@(posedge clk) disable iff (!rst_n) token_i |-> !b_valid_i)
  else $error("sdr_frer_out: token and frame at the output together");

  a_discard_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid_i && b_active_i && discard_i |-> out_push && out_data.stream.drop &&
      ((out_data.stream.drop_reason == SDR_DROP_FRER_DUP) ||
      (out_data.stream.drop_reason == SDR_DROP_FRER_ROGUE)))
  else $error("sdr_frer_out: discarded frame leaves without its drop flag");
`endif

endmodule
