// =============================================================================
// sdr_sched_txtime.sv : pipelined wire bytes to transmission time
// =============================================================================

module sdr_sched_txtime #(
    parameter type TAG_T = logic [3:0],
    parameter int unsigned BYTES_W = 12,
    localparam int unsigned TIME_W = BYTES_W + 7
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [       15:0] ps_per_byte_i,
    input  logic               in_valid_i,
    input  logic [BYTES_W-1:0] in_bytes_i,
    input  TAG_T               in_tag_i,
    output logic               out_valid_o,
    output logic [ TIME_W-1:0] out_ns_o,
    output TAG_T               out_tag_o
);

  localparam int unsigned PROD_W = BYTES_W + 16;
  localparam int unsigned SCALED_W = PROD_W + 11;

  // The ps to ns step multiplies by 1049 / 2^20, which is 0.04 % above
  // 1/1000, and rounds up, so the result never undershoots the wire time.

  logic [4:0] valid_q;
  TAG_T tag_q[5];

  logic [BYTES_W-1:0] bytes_q;
  logic [BYTES_W+7:0] part_lo_q;
  logic [BYTES_W+7:0] part_hi_q;
  logic [PROD_W-1:0] prod_q;
  logic [SCALED_W-1:0] scaled_a_q;
  logic [SCALED_W-1:0] scaled_b_q;
  // the low 20 bits are the fraction below 1 ns
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SCALED_W-1:0] scaled_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TIME_W-1:0] ns_q;

  // valid and tag chain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[3:0], in_valid_i};
    end
  end

  always_ff @(posedge clk) begin
    tag_q[0] <= in_tag_i;
    for (int i = 1; i < 5; i++) begin
      tag_q[i] <= tag_q[i-1];
    end
  end

  // byte count times ps per byte, in two halves
  always_ff @(posedge clk) begin
    bytes_q   <= in_bytes_i;
    part_lo_q <= bytes_q * ps_per_byte_i[7:0];
    part_hi_q <= bytes_q * ps_per_byte_i[15:8];
    prod_q    <= PROD_W'(part_lo_q) + (PROD_W'(part_hi_q) << 8);
  end

  // ps to ns
  assign scaled_sum = scaled_a_q + scaled_b_q;

  always_ff @(posedge clk) begin
    scaled_a_q <= (SCALED_W'(prod_q) << 10) + (SCALED_W'(prod_q) << 4);
    scaled_b_q <= (SCALED_W'(prod_q) << 3) + SCALED_W'(prod_q) + (SCALED_W'(1) << 20);
    ns_q       <= scaled_sum[SCALED_W-1:20];
  end

  assign out_valid_o = valid_q[4];
  assign out_ns_o = ns_q;
  assign out_tag_o = tag_q[4];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_known_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid_i))
  else $error("sdr_sched_txtime: unknown input valid");
`endif

endmodule
