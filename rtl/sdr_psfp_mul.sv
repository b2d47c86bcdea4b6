// =============================================================================
// sdr_psfp_mul.sv : pipelined saturating rate by time multiply
// =============================================================================

module sdr_psfp_mul #(
    parameter int unsigned RATE_W = 24,
    parameter int unsigned TIME_W = 48
) (
    input  logic              clk,
    input  logic [RATE_W-1:0] rate_i,
    input  logic [TIME_W-1:0] time_i,
    output logic [TIME_W-1:0] prod_o
);

  // Products at or above 2^TIME_W saturate to all ones. Four stages: 12 x 16
  // partial products, their sums per time chunk, then two adds of at most
  // TIME_W + 1 bits.
  localparam int unsigned RATE_CHUNK = RATE_W / 2;
  localparam int unsigned TIME_CHUNK = TIME_W / 3;
  localparam int unsigned PART_W = RATE_CHUNK + TIME_CHUNK;
  localparam int unsigned ROW_W = RATE_W + TIME_CHUNK;

  if (RATE_W != 2 * RATE_CHUNK || TIME_W != 3 * TIME_CHUNK) begin : g_bad_width
    $error("sdr_psfp_mul: RATE_W must be even and TIME_W a multiple of 3");
  end

  // ===========================================================================
  // Partial products
  // ===========================================================================

  logic [2:0][1:0][PART_W-1:0] part_q;

  always_ff @(posedge clk) begin
    for (int t = 0; t < 3; t++) begin
      for (int r = 0; r < 2; r++) begin
        part_q[t][r] <= PART_W'(rate_i[r*RATE_CHUNK+:RATE_CHUNK]) *
            PART_W'(time_i[t*TIME_CHUNK+:TIME_CHUNK]);
      end
    end
  end

  // ===========================================================================
  // Rows per time chunk
  // ===========================================================================

  logic [2:0][ROW_W-1:0] row_q;

  always_ff @(posedge clk) begin
    for (int t = 0; t < 3; t++) begin
      row_q[t] <= ROW_W'(part_q[t][0]) + (ROW_W'(part_q[t][1]) << RATE_CHUNK);
    end
  end

  // ===========================================================================
  // Sum and saturation
  // ===========================================================================

  logic                  over_q;
  logic [      TIME_W:0] low_q;
  logic [TIME_CHUNK-1:0] top_q;
  logic [    TIME_W+1:0] sum;

  // row 1 sits at TIME_CHUNK and row 2 at 2 x TIME_CHUNK, so any of their
  // bits at or above TIME_W already saturates the product
  always_ff @(posedge clk) begin
    over_q <= (row_q[1][ROW_W-1:2*TIME_CHUNK] != '0) || (row_q[2][ROW_W-1:TIME_CHUNK] != '0);
    low_q  <= (TIME_W + 1)'(row_q[0]) +
        (TIME_W + 1)'({row_q[1][2*TIME_CHUNK-1:0], {TIME_CHUNK{1'b0}}});
    top_q <= row_q[2][TIME_CHUNK-1:0];
  end

  assign sum = (TIME_W + 2)'(low_q) + (TIME_W + 2)'({top_q, {(2 * TIME_CHUNK) {1'b0}}});

  always_ff @(posedge clk) begin
    prod_o <= (over_q || (sum[TIME_W+1:TIME_W] != '0)) ? '1 : sum[TIME_W-1:0];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam int unsigned FULL_W = RATE_W + TIME_W;

  // The check starts once the model pipeline has filled. warm_q is sim-only
  // and has no reset port to use, so it starts from an initial value.
  /* verilator lint_off PROCASSINIT */
  logic [3:0] warm_q = '0;
  /* verilator lint_on PROCASSINIT */
  logic [3:0][RATE_W-1:0] rate_q;
  logic [3:0][TIME_W-1:0] time_q;
  logic [FULL_W-1:0] expect_full;
  logic [TIME_W-1:0] expect_prod;

  always_ff @(posedge clk) begin
    warm_q <= {warm_q[2:0], 1'b1};
    rate_q <= {rate_q[2:0], rate_i};
    time_q <= {time_q[2:0], time_i};
  end

  assign expect_full = FULL_W'(rate_q[3]) * FULL_W'(time_q[3]);
  assign expect_prod = (expect_full[FULL_W-1:TIME_W] != '0) ? '1 : expect_full[TIME_W-1:0];

  a_product :
  assert property (@(posedge clk) warm_q[3] && !$isunknown(
      {rate_q[3], time_q[3]}
  ) |-> prod_o == expect_prod)
  else $error("sdr_psfp_mul: product differs from the saturated rate x time");
`endif

endmodule
