// =============================================================================
// sdr_rr_arb.sv : round-robin arbiter with one-hot grant
// =============================================================================

module sdr_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req_i,
    // advance the priority past the grant when it is taken
    input  logic             take_i,
    output logic [    N-1:0] gnt_o,
    output logic [IDX_W-1:0] gnt_idx_o,
    output logic             gnt_valid_o
);

  // mask of requestors above the last grant
  logic [N-1:0] mask_q;
  logic [N-1:0] req_masked;
  logic [N-1:0] gnt_masked;
  logic [N-1:0] gnt_plain;

  assign req_masked = req_i & mask_q;
  assign gnt_masked = req_masked & (~req_masked + N'(1));
  assign gnt_plain = req_i & (~req_i + N'(1));
  assign gnt_o = (req_masked != '0) ? gnt_masked : gnt_plain;
  assign gnt_valid_o = (req_i != '0);

  always_comb begin
    gnt_idx_o = '0;
    for (int i = 0; i < N; i++) begin
      if (gnt_o[i]) begin
        gnt_idx_o = IDX_W'(i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '0;
    end else if (take_i && gnt_valid_o) begin
      // requestors strictly above the grant keep priority next time
      mask_q <= ~((gnt_o << 1) - N'(1));
    end
  end

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt_o))
  else $error("sdr_rr_arb: grant not one-hot");
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt_o & ~req_i) == '0)
  else $error("sdr_rr_arb: grant without request");
`endif

endmodule
