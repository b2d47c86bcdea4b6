// =============================================================================
// sdr_psfp_galu.sv : stream gate walker split 64-bit adder
// =============================================================================

module sdr_psfp_galu
  import sdr_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  go_i,
    input  logic [SDR_TIME_W-1:0] a_i,
    input  logic [SDR_TIME_W-1:0] b_i,
    input  logic                  sub_i,
    output logic                  done_o,
    output logic                  ge_o,
    output logic [SDR_TIME_W-1:0] sum_o
);

  localparam int unsigned HALF_W = SDR_TIME_W / 2;

  // Every 64-bit add or subtract runs as a low half and then a high half.
  // After a subtract, carry_q = 1 means a >= b.
  logic [1:0] step_q;
  logic [SDR_TIME_W-1:0] a_q;
  logic [SDR_TIME_W-1:0] b_q;
  logic carry_q;
  logic [SDR_TIME_W-1:0] sum_q;
  logic [HALF_W:0] half;

  assign half = (step_q == 2'd1) ?
      {1'b0, a_q[HALF_W-1:0]} + {1'b0, b_q[HALF_W-1:0]} + (HALF_W + 1)'(carry_q) :
      {1'b0, a_q[SDR_TIME_W-1:HALF_W]} + {1'b0, b_q[SDR_TIME_W-1:HALF_W]} +
      (HALF_W + 1)'(carry_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q  <= '0;
      carry_q <= 1'b0;
    end else if (go_i) begin
      step_q  <= 2'd1;
      carry_q <= sub_i;
    end else if (step_q != 2'd0) begin
      step_q  <= (step_q == 2'd1) ? 2'd2 : 2'd0;
      carry_q <= half[HALF_W];
    end
  end

  always_ff @(posedge clk) begin
    if (go_i) begin
      a_q <= a_i;
      b_q <= sub_i ? ~b_i : b_i;
    end
    if (step_q == 2'd1) begin
      sum_q[HALF_W-1:0] <= half[HALF_W-1:0];
    end
    if (step_q == 2'd2) begin
      sum_q[SDR_TIME_W-1:HALF_W] <= half[HALF_W-1:0];
    end
  end

  assign done_o = (step_q == 2'd2);
  assign ge_o   = carry_q;
  assign sum_o  = sum_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_alu_idle :
  assert property (@(posedge clk) disable iff (!rst_n) go_i |-> (step_q == '0))
  else $error("sdr_psfp_galu: add started while one runs");
`endif

endmodule
