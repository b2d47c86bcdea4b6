// =============================================================================
// sdr_psfp_mul.sv : pipelined saturating rate by elapsed time multiply
// =============================================================================

module sdr_psfp_mul #(
    parameter  int unsigned RATE_W  = 24,
    localparam int unsigned TIME_W  = 48,
    localparam int unsigned HALF_W  = 32,
    localparam int unsigned CHUNK_W = 16
) (
    input  logic               clk,
    input  logic [ RATE_W-1:0] rate_i,
    // elapsed time as the two raw halves of a 64-bit subtract
    input  logic [ HALF_W-1:0] dt_low_i,
    input  logic [CHUNK_W-1:0] dt_high_i,
    input  logic               borrow_i,
    input  logic               zero_i,
    input  logic               huge_i,
    output logic [ TIME_W-1:0] prod_o
);

  // The time is {dt_high_i - borrow_i, dt_low_i}. The borrow is taken off the
  // third row instead of the time, so the partial products start on the raw
  // halves. huge_i (2^47 ns or more) saturates any rate but zero, and zero_i
  // gives 0. Products at or above 2^TIME_W saturate to all ones.
  localparam int unsigned RATE_CHUNK = RATE_W / 2;
  localparam int unsigned PART_W = RATE_CHUNK + CHUNK_W;
  localparam int unsigned ROW_W = RATE_W + CHUNK_W;

  if (RATE_W != 2 * RATE_CHUNK) begin : g_bad_width
    $error("sdr_psfp_mul: RATE_W must be even");
  end

  logic [2:0][CHUNK_W-1:0] chunk;

  assign chunk = {dt_high_i, dt_low_i};

  // ===========================================================================
  // Partial products
  // ===========================================================================

  logic [2:0][1:0][PART_W-1:0] part_q;
  logic [RATE_W-1:0] rate1_q;
  logic borrow1_q;
  logic zero1_q;
  logic sat1_q;

  always_ff @(posedge clk) begin
    for (int t = 0; t < 3; t++) begin
      for (int r = 0; r < 2; r++) begin
        part_q[t][r] <= PART_W'(rate_i[r*RATE_CHUNK+:RATE_CHUNK]) * PART_W'(chunk[t]);
      end
    end
    rate1_q   <= rate_i;
    borrow1_q <= borrow_i;
    zero1_q   <= zero_i || (rate_i == '0);
    sat1_q    <= huge_i;
  end

  // ===========================================================================
  // Rows per time chunk
  // ===========================================================================

  logic [2:0][ROW_W-1:0] row_q;
  logic zero2_q;
  logic sat2_q;

  always_ff @(posedge clk) begin
    for (int t = 0; t < 2; t++) begin
      row_q[t] <= ROW_W'(part_q[t][0]) + (ROW_W'(part_q[t][1]) << RATE_CHUNK);
    end
    row_q[2] <= ROW_W'(part_q[2][0]) + (ROW_W'(part_q[2][1]) << RATE_CHUNK) -
        (borrow1_q ? ROW_W'(rate1_q) : '0);
    zero2_q <= zero1_q;
    sat2_q <= sat1_q;
  end

  // ===========================================================================
  // Sum and saturation
  // ===========================================================================

  logic               over_q;
  logic [   TIME_W:0] low_q;
  logic [CHUNK_W-1:0] top_q;
  logic [ TIME_W+1:0] sum;

  // Row 1 sits at CHUNK_W and row 2 at 2 x CHUNK_W, so any of their bits at
  // or above TIME_W already saturates the product. A zero product clears
  // both parts here.
  always_ff @(posedge clk) begin
    if (zero2_q) begin
      over_q <= 1'b0;
      low_q  <= '0;
      top_q  <= '0;
    end else begin
      over_q <= sat2_q || (row_q[1][ROW_W-1:2*CHUNK_W] != '0) || (row_q[2][ROW_W-1:CHUNK_W] != '0);
      low_q  <= (TIME_W + 1)'(row_q[0]) + (TIME_W + 1)'({row_q[1][2*CHUNK_W-1:0], {CHUNK_W{1'b0}}});
      top_q  <= row_q[2][CHUNK_W-1:0];
    end
  end

  assign sum = (TIME_W + 2)'(low_q) + (TIME_W + 2)'({top_q, {(2 * CHUNK_W) {1'b0}}});

  always_ff @(posedge clk) begin
    prod_o <= (over_q || (sum[TIME_W+1:TIME_W] != '0)) ? '1 : sum[TIME_W-1:0];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam int unsigned FULL_W = RATE_W + TIME_W + 1;

  // The check starts once the model pipeline has filled. warm_q is sim-only
  // and has no reset port to use, so it starts from an initial value.
  /* verilator lint_off PROCASSINIT */
  logic [3:0] warm_q = '0;
  /* verilator lint_on PROCASSINIT */
  logic [3:0][RATE_W-1:0] rate_q;
  logic [3:0][TIME_W:0] time_q;
  logic [3:0] zero_q;
  logic [3:0] huge_q;
  logic [FULL_W-1:0] expect_full;
  logic [TIME_W-1:0] expect_prod;

  always_ff @(posedge clk) begin
    warm_q <= {warm_q[2:0], 1'b1};
    rate_q <= {rate_q[2:0], rate_i};
    time_q <= {
      time_q[2:0], {1'b0, dt_high_i, dt_low_i} - (TIME_W + 1)'({borrow_i, {HALF_W{1'b0}}})
    };
    zero_q <= {zero_q[2:0], zero_i};
    huge_q <= {huge_q[2:0], huge_i};
  end

  assign expect_full = FULL_W'(rate_q[3]) * FULL_W'(time_q[3]);
  assign expect_prod = zero_q[3] || rate_q[3] == '0 ? '0 :
      (huge_q[3] || expect_full[FULL_W-1:TIME_W] != '0) ? '1 : expect_full[TIME_W-1:0];

  // without huge_i the time must not have wrapped below zero
  a_product :
  assert property (@(posedge clk) warm_q[3] && !$isunknown(
      {rate_q[3], time_q[3], zero_q[3], huge_q[3]}
  ) && (zero_q[3] || huge_q[3] || !time_q[3][TIME_W]) |-> prod_o == expect_prod)
  else $error("sdr_psfp_mul: product differs from the saturated rate x time");
`endif

endmodule
