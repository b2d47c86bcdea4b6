// =============================================================================
// sdr_psfp_mcolour.sv : meter thresholds, colour and new buckets
// =============================================================================

module sdr_psfp_mcolour
  import sdr_pkg::*;
#(
    parameter int unsigned INDEX_W  = 9,
    parameter int unsigned BUCKET_W = 48
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  valid_i,
    // stage 4: the buckets after the bypass and the configuration
    input  logic                  used_i,
    input  logic [SDR_TIME_W-1:0] last_i,
    input  logic [   INDEX_W-1:0] index_i,
    input  logic                  red_i,
    input  logic [  BUCKET_W-1:0] tc_i,
    input  logic [  BUCKET_W-1:0] te_i,
    input  logic [  BUCKET_W-1:0] bits_i,
    input  logic [  BUCKET_W-1:0] cap_c_i,
    input  logic [  BUCKET_W-1:0] cap_e_i,
    input  logic                  mark_red_en_i,
    input  logic                  drop_yellow_i,
    input  logic                  coupling_i,
    // stage 6: the rate products
    input  logic [  BUCKET_W-1:0] prod_c_i,
    input  logic [  BUCKET_W-1:0] prod_e_i,
    input  logic [  BUCKET_W-1:0] prod_ce_i,
    output logic                  used_o,
    output logic [SDR_TIME_W-1:0] last_o,
    output logic [   INDEX_W-1:0] index_o,
    output logic                  drop_o,
    output logic                  yellow_o,
    output logic                  red_state_o,
    output logic [  BUCKET_W-1:0] tc_o,
    output logic [  BUCKET_W-1:0] te_o
);

  localparam int unsigned SUM_W = BUCKET_W + 2;

  function automatic logic signed [SUM_W-1:0] wide(input logic [BUCKET_W-1:0] value);
    return SUM_W'(value);
  endfunction

  // ===========================================================================
  // Thresholds (stages 4 and 5)
  // ===========================================================================

  // Each colour test becomes a compare of a product with a threshold formed
  // from the buckets ahead of it, so the colour is known in the cycle the
  // products arrive. base is the coupled excess fill without its products,
  // Te + Tc - CBS.
  logic signed [SUM_W-1:0] over_c5_q;
  logic signed [SUM_W-1:0] green5_q;
  logic signed [SUM_W-1:0] fit_e5_q;
  logic signed [SUM_W-1:0] over_e5_q;
  logic signed [SUM_W-1:0] tc_left5_q;
  logic signed [SUM_W-1:0] te_left5_q;
  logic signed [SUM_W-1:0] both5_q;
  logic signed [SUM_W-1:0] bits_cap5_q;
  logic signed [SUM_W-1:0] caps5_q;
  logic [BUCKET_W-1:0] cap_c_left5_q;
  logic [BUCKET_W-1:0] cap_e_left5_q;
  logic fit_cap_c5_q;
  logic fit_cap_e5_q;
  logic used5_q;
  logic [SDR_TIME_W-1:0] last5_q;
  logic [INDEX_W-1:0] index5_q;
  logic red5_q;
  logic [BUCKET_W-1:0] tc5_q;
  logic [BUCKET_W-1:0] te5_q;
  logic [BUCKET_W-1:0] cap_c5_q;
  logic [BUCKET_W-1:0] cap_e5_q;
  logic mark_red_en5_q;
  logic drop_yellow5_q;
  logic coupling5_q;

  always_ff @(posedge clk) begin
    over_c5_q      <= wide(cap_c_i) - wide(tc_i);
    green5_q       <= wide(bits_i) - wide(tc_i);
    fit_e5_q       <= wide(bits_i) - wide(te_i);
    over_e5_q      <= wide(cap_e_i) - wide(te_i);
    tc_left5_q     <= wide(tc_i) - wide(bits_i);
    te_left5_q     <= wide(te_i) - wide(bits_i);
    both5_q        <= wide(tc_i) + wide(te_i);
    bits_cap5_q    <= wide(bits_i) + wide(cap_c_i);
    caps5_q        <= wide(cap_e_i) + wide(cap_c_i);
    cap_c_left5_q  <= cap_c_i - bits_i;
    cap_e_left5_q  <= cap_e_i - bits_i;
    fit_cap_c5_q   <= bits_i <= cap_c_i;
    fit_cap_e5_q   <= bits_i <= cap_e_i;
    used5_q        <= used_i;
    last5_q        <= last_i;
    index5_q       <= index_i;
    red5_q         <= red_i;
    tc5_q          <= tc_i;
    te5_q          <= te_i;
    cap_c5_q       <= cap_c_i;
    cap_e5_q       <= cap_e_i;
    mark_red_en5_q <= mark_red_en_i;
    drop_yellow5_q <= drop_yellow_i;
    coupling5_q    <= coupling_i;
  end

  logic signed [SUM_W-1:0] over_c6_q;
  logic signed [SUM_W-1:0] green6_q;
  logic signed [SUM_W-1:0] fit_e6_q;
  logic signed [SUM_W-1:0] over_e6_q;
  logic signed [SUM_W-1:0] tc_left6_q;
  logic signed [SUM_W-1:0] te_left6_q;
  logic signed [SUM_W-1:0] base6_q;
  logic signed [SUM_W-1:0] base_left6_q;
  logic signed [SUM_W-1:0] fit_ce6_q;
  logic signed [SUM_W-1:0] over_ce6_q;
  logic [BUCKET_W-1:0] cap_c_left6_q;
  logic [BUCKET_W-1:0] cap_e_left6_q;
  logic fit_cap_c6_q;
  logic fit_cap_e6_q;
  logic used6_q;
  logic [SDR_TIME_W-1:0] last6_q;
  logic [INDEX_W-1:0] index6_q;
  logic red6_q;
  logic [BUCKET_W-1:0] tc6_q;
  logic [BUCKET_W-1:0] te6_q;
  logic [BUCKET_W-1:0] cap_c6_q;
  logic [BUCKET_W-1:0] cap_e6_q;
  logic mark_red_en6_q;
  logic drop_yellow6_q;
  logic coupling6_q;

  always_ff @(posedge clk) begin
    over_c6_q      <= over_c5_q;
    green6_q       <= green5_q;
    fit_e6_q       <= fit_e5_q;
    over_e6_q      <= over_e5_q;
    tc_left6_q     <= tc_left5_q;
    te_left6_q     <= te_left5_q;
    base6_q        <= both5_q - wide(cap_c5_q);
    base_left6_q   <= both5_q - bits_cap5_q;
    fit_ce6_q      <= bits_cap5_q - both5_q;
    over_ce6_q     <= caps5_q - both5_q;
    cap_c_left6_q  <= cap_c_left5_q;
    cap_e_left6_q  <= cap_e_left5_q;
    fit_cap_c6_q   <= fit_cap_c5_q;
    fit_cap_e6_q   <= fit_cap_e5_q;
    used6_q        <= used5_q;
    last6_q        <= last5_q;
    index6_q       <= index5_q;
    red6_q         <= red5_q;
    tc6_q          <= tc5_q;
    te6_q          <= te5_q;
    cap_c6_q       <= cap_c5_q;
    cap_e6_q       <= cap_e5_q;
    mark_red_en6_q <= mark_red_en5_q;
    drop_yellow6_q <= drop_yellow5_q;
    coupling6_q    <= coupling5_q;
  end

  // ===========================================================================
  // Colour and new buckets (stage 6)
  // ===========================================================================

  logic signed [SUM_W-1:0] prod_c6;
  logic signed [SUM_W-1:0] prod_e6;
  logic signed [SUM_W-1:0] prod_ce6;
  logic over6;
  logic green6;
  logic yellow6;
  logic red6;
  logic red_state6;
  logic signed [SUM_W-1:0] keep_c6;
  logic signed [SUM_W-1:0] take_c6;
  logic signed [SUM_W-1:0] keep_e6;
  logic signed [SUM_W-1:0] take_e6;
  logic signed [SUM_W-1:0] keep_ce6;
  logic signed [SUM_W-1:0] take_ce6;
  logic [BUCKET_W-1:0] tc_new6;
  logic [BUCKET_W-1:0] te_new6;

  assign prod_c6 = wide(prod_c_i);
  assign prod_e6 = wide(prod_e_i);
  assign prod_ce6 = wide(prod_ce_i);

  assign over6 = prod_c6 > over_c6_q;

  // Every sum is formed beside the colour tests and picked after them, so no
  // add waits for a compare. A sum is used only where the bucket stays below
  // its burst size.
  assign keep_c6 = wide(tc6_q) + prod_c6;
  assign take_c6 = tc_left6_q + prod_c6;
  assign keep_e6 = wide(te6_q) + prod_e6;
  assign take_e6 = te_left6_q + prod_e6;
  assign keep_ce6 = base6_q + prod_ce6;
  assign take_ce6 = base_left6_q + prod_ce6;

  // The colour and the buckets are worked out for each outcome of the
  // committed-bucket overflow and picked by it last, so that compare does not
  // sit in series with the colour ahead of the bucket registers.
  logic green_under6;
  logic yellow_under6;
  logic over_e_under6;
  logic green_over6;
  logic yellow_over6;
  logic over_e_over6;
  logic signed [SUM_W-1:0] fill_c6;
  logic signed [SUM_W-1:0] fill_e_under6;
  logic signed [SUM_W-1:0] fill_e_over6;
  logic signed [SUM_W-1:0] fill_e6;
  logic [BUCKET_W-1:0] te_under6;
  logic [BUCKET_W-1:0] te_over6;

  assign green_under6 = !red6_q && (prod_c6 >= green6_q);
  assign over_e_under6 = prod_e6 > over_e6_q;
  assign yellow_under6 = !red6_q && !green_under6 &&
      (over_e_under6 ? fit_cap_e6_q : (prod_e6 >= fit_e6_q));

  assign green_over6 = !red6_q && fit_cap_c6_q;
  assign over_e_over6 = coupling6_q ? (prod_ce6 > over_ce6_q) : over_e_under6;
  assign yellow_over6 = !red6_q && !green_over6 && (over_e_over6 ? fit_cap_e6_q :
      (coupling6_q ? (prod_ce6 >= fit_ce6_q) : (prod_e6 >= fit_e6_q)));

  assign green6 = over6 ? green_over6 : green_under6;
  assign yellow6 = over6 ? yellow_over6 : yellow_under6;
  assign red6 = !green6 && !yellow6;
  assign red_state6 = red6_q || (red6 && mark_red_en6_q);

  always_comb begin
    fill_c6 = green_under6 ? take_c6 : keep_c6;
    fill_e_under6 = yellow_under6 ? take_e6 : keep_e6;
    if (coupling6_q) begin
      fill_e_over6 = yellow_over6 ? take_ce6 : keep_ce6;
    end else begin
      fill_e_over6 = yellow_over6 ? take_e6 : keep_e6;
    end
    fill_e6 = over6 ? fill_e_over6 : fill_e_under6;

    if (over_e_under6) begin
      te_under6 = yellow_under6 ? cap_e_left6_q : cap_e6_q;
    end else begin
      te_under6 = BUCKET_W'(fill_e_under6);
    end
    if (over_e_over6) begin
      te_over6 = yellow_over6 ? cap_e_left6_q : cap_e6_q;
    end else begin
      te_over6 = BUCKET_W'(fill_e_over6);
    end

    if (over6) begin
      tc_new6 = green_over6 ? cap_c_left6_q : cap_c6_q;
      te_new6 = te_over6;
    end else begin
      tc_new6 = BUCKET_W'(fill_c6);
      te_new6 = te_under6;
    end
  end

  assign used_o      = used6_q;
  assign last_o      = last6_q;
  assign index_o     = index6_q;
  assign drop_o      = red6 || (yellow6 && drop_yellow6_q);
  assign yellow_o    = yellow6 && !drop_yellow6_q;
  assign red_state_o = red_state6;
  assign tc_o        = tc_new6;
  assign te_o        = te_new6;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_buckets_capped :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_i && used6_q |-> (tc_new6 <= cap_c6_q) && (te_new6 <= cap_e6_q) &&
      (over6 || fill_c6 >= 0) &&
      ((over6 ? over_e_over6 : over_e_under6) || fill_e6 >= 0))
  else $error("sdr_psfp_mcolour: bucket above its burst size or below zero");

  a_one_colour :
  assert property (@(posedge clk) disable iff (!rst_n) !(green6 && yellow6))
  else $error("sdr_psfp_mcolour: frame both green and yellow");
`endif

endmodule
