// =============================================================================
// sdr_sched_cbs.sv : credit-based shapers of one port
// =============================================================================

module sdr_sched_cbs
  import sdr_pkg::*;
#(
    localparam int unsigned NCLS = SDR_NUM_CLASSES,
    localparam int unsigned TX_W = SDR_LEN_W + 7
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic [       NCLS-1:0]                  enable_i,
    input  logic [       NCLS-1:0][SDR_SLOPE_W-1:0] idle_slope_i,
    input  logic [            7:0]                  elapsed_ns_i,
    input  logic [       NCLS-1:0]                  waiting_i,
    input  logic [       NCLS-1:0]                  open_i,
    input  logic                                    dispatch_i,
    input  logic [SDR_CLASS_W-1:0]                  dispatch_class_i,
    input  logic                                    sent_valid_i,
    input  logic [SDR_CLASS_W-1:0]                  sent_class_i,
    input  logic [       TX_W-1:0]                  sent_ns_i,
    input  logic [  SDR_LEN_W-1:0]                  sent_bytes_i,
    output logic [       NCLS-1:0]                  ready_o
);

  // ===========================================================================
  // Widths and units
  // ===========================================================================

  // Credit is kept in units of 1,024 microbits with a 10-bit fraction below,
  // so that IDLE_SLOPE (kbit/s) times elapsed ns (microbits) adds exactly.
  localparam int unsigned FRAC_W = 10;
  localparam int unsigned CREDIT_W = 32;
  localparam int unsigned INC_W = SDR_SLOPE_W + 8;
  localparam int unsigned HALF_W = SDR_SLOPE_W / 2;
  localparam int unsigned PART_W = HALF_W + TX_W;
  localparam int unsigned SLOPE_T_W = PART_W + HALF_W - 9;
  localparam int unsigned WIRE_W = SDR_LEN_W + 14;
  localparam int unsigned CHARGE_W = SLOPE_T_W + 2;
  localparam int unsigned QUIET_W = TX_W;
  localparam int unsigned SINCE_W = 8;

  // 8 x 10^6 microbits per byte, in units of 512 microbits
  localparam int unsigned BYTE_UNITS = 15625;

  localparam logic [CREDIT_W-1:0] CREDIT_MAX = {1'b0, {(CREDIT_W - 1) {1'b1}}};
  localparam logic [CREDIT_W-1:0] CREDIT_MIN = {1'b1, {(CREDIT_W - 1) {1'b0}}};

  // ===========================================================================
  // Growth per cycle
  // ===========================================================================

  // The growth of a cycle counts only the ns after a hold ends, so a hold
  // that ends inside a cycle costs no credit. The ns are registered ahead of
  // the multiply, which puts the growth two cycles behind the time.
  logic [NCLS-1:0][QUIET_W-1:0] quiet_q;
  logic [NCLS-1:0][7:0] grow_ns_q;
  logic [NCLS-1:0][INC_W-1:0] inc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grow_ns_q <= '0;
      inc_q     <= '0;
    end else begin
      for (int c = 0; c < NCLS; c++) begin
        if (quiet_q[c][QUIET_W-1:8] != '0 || quiet_q[c][7:0] >= elapsed_ns_i) begin
          grow_ns_q[c] <= '0;
        end else begin
          grow_ns_q[c] <= elapsed_ns_i - quiet_q[c][7:0];
        end
        inc_q[c] <= INC_W'(idle_slope_i[c]) * INC_W'(grow_ns_q[c]);
      end
    end
  end

  // ===========================================================================
  // Dispatch charge
  // ===========================================================================

  // The charge is IDLE_SLOPE x T(L_e) - 8 x (L_e + 24) bits, formed over five
  // registered stages so that no multiply is wider than 12 x 19 bits and the
  // credit add is no wider than the credit.

  localparam int unsigned CHARGE_STAGES = 5;
  localparam int unsigned CLIP_W = CREDIT_W + 1;

  logic [CHARGE_STAGES-1:0] charge_valid_q;
  logic [CHARGE_STAGES-1:0][SDR_CLASS_W-1:0] charge_class_q;
  logic [SDR_SLOPE_W-1:0] slope_q;
  logic [TX_W-1:0] tx_ns_q;
  logic [SDR_LEN_W-1:0] bytes_q;
  logic [PART_W-1:0] part_lo_q;
  logic [PART_W-1:0] part_hi_q;
  logic [WIRE_W-1:0] wire_q;
  logic [WIRE_W-1:0] wire_d_q;
  logic [SLOPE_T_W-1:0] slope_t_q;
  logic signed [CHARGE_W-1:0] diff_q;
  logic signed [CHARGE_W-1:0] charge;
  logic [CLIP_W-1:0] charge_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_valid_q <= '0;
      charge_class_q <= '0;
    end else begin
      charge_valid_q <= {charge_valid_q[CHARGE_STAGES-2:0], sent_valid_i};
      charge_class_q <= {charge_class_q[CHARGE_STAGES-2:0], sent_class_i};
    end
  end

  always_ff @(posedge clk) begin
    // operands
    slope_q   <= idle_slope_i[sent_class_i];
    tx_ns_q   <= sent_ns_i;
    bytes_q   <= sent_bytes_i;

    // partial products
    part_lo_q <= PART_W'(slope_q[HALF_W-1:0]) * PART_W'(tx_ns_q);
    part_hi_q <= PART_W'(slope_q[SDR_SLOPE_W-1:HALF_W]) * PART_W'(tx_ns_q);
    wire_q    <= WIRE_W'(bytes_q) * WIRE_W'(BYTE_UNITS);

    // slope times time in units of 512 microbits
    slope_t_q <= SLOPE_T_W'(part_lo_q >> 9) + (SLOPE_T_W'(part_hi_q) << (HALF_W - 9));
    wire_d_q  <= wire_q;

    // send slope over the frame
    diff_q    <= $signed(CHARGE_W'(slope_t_q)) - $signed(CHARGE_W'(wire_d_q));
  end

  // floor to units of 1,024 microbits, clipped to one bit above the credit
  assign charge = diff_q >>> 1;

  always_ff @(posedge clk) begin
    if (charge[CHARGE_W-1:CLIP_W-1] == '0 || charge[CHARGE_W-1:CLIP_W-1] == '1) begin
      charge_q <= charge[CLIP_W-1:0];
    end else begin
      charge_q <= {charge[CHARGE_W-1], {(CLIP_W - 1) {!charge[CHARGE_W-1]}}};
    end
  end

  // ===========================================================================
  // Credits
  // ===========================================================================

  // A dispatched class holds its credit from the dispatch until its charge is
  // applied (busy), then for the rest of its transmission time (quiet),
  // because the charge already contains the growth over the frame. Growth is
  // applied two cycles late, so the hold drops the growth of the dispatch
  // cycle and of the one before it.

  logic [NCLS-1:0] busy_q;
  logic [NCLS-1:0][SINCE_W-1:0] since_q;
  logic [NCLS-1:0][CREDIT_W-1:0] credit_q;
  logic [NCLS-1:0][FRAC_W-1:0] frac_q;

  logic apply;
  logic [SDR_CLASS_W-1:0] apply_class;

  assign apply = charge_valid_q[CHARGE_STAGES-1];
  assign apply_class = charge_class_q[CHARGE_STAGES-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= '0;
      quiet_q  <= '0;
      since_q  <= '0;
      credit_q <= '0;
      frac_q   <= '0;
    end else begin
      for (int c = 0; c < NCLS; c++) begin
        logic [FRAC_W:0] frac_sum;
        logic signed [CREDIT_W:0] grown;
        logic [CLIP_W:0] charged;
        logic grow;

        frac_sum = (FRAC_W + 1)'(frac_q[c]) + (FRAC_W + 1)'(inc_q[c][FRAC_W-1:0]);
        grown = $signed({credit_q[c][CREDIT_W-1], credit_q[c]}) +
            $signed({1'b0, CREDIT_W'(inc_q[c][INC_W-1:FRAC_W])}) +
            $signed({{CREDIT_W{1'b0}}, frac_sum[FRAC_W]});
        charged = {credit_q[c][CREDIT_W-1], credit_q[c][CREDIT_W-1], credit_q[c]} +
            {charge_q[CLIP_W-1], charge_q};
        grow = enable_i[c] && open_i[c] && !busy_q[c] && (quiet_q[c] == '0);

        // hold over the transmission
        if (quiet_q[c] != '0) begin
          quiet_q[c] <= (quiet_q[c] > QUIET_W'(elapsed_ns_i)) ? quiet_q[c] - QUIET_W'(elapsed_ns_i) : '0;
        end
        if (busy_q[c]) begin
          since_q[c] <= (since_q[c] > ~elapsed_ns_i) ? '1 : since_q[c] + elapsed_ns_i;
        end
        if (sent_valid_i && sent_class_i == SDR_CLASS_W'(c)) begin
          quiet_q[c] <= (sent_ns_i > QUIET_W'(since_q[c]) + QUIET_W'(elapsed_ns_i)) ?
              sent_ns_i - QUIET_W'(since_q[c]) - QUIET_W'(elapsed_ns_i) : '0;
        end
        if (dispatch_i && dispatch_class_i == SDR_CLASS_W'(c)) begin
          busy_q[c]  <= 1'b1;
          since_q[c] <= elapsed_ns_i;
        end else if (apply && apply_class == SDR_CLASS_W'(c)) begin
          busy_q[c] <= 1'b0;
        end

        // credit
        if (!enable_i[c]) begin
          credit_q[c] <= '0;
          frac_q[c]   <= '0;
        end else if (apply && apply_class == SDR_CLASS_W'(c)) begin
          if (charged[CLIP_W:CREDIT_W-1] == '0 || charged[CLIP_W:CREDIT_W-1] == '1) begin
            credit_q[c] <= charged[CREDIT_W-1:0];
          end else begin
            credit_q[c] <= charged[CLIP_W] ? CREDIT_MIN : CREDIT_MAX;
          end
        end else if (grow && !waiting_i[c] && !credit_q[c][CREDIT_W-1]) begin
          credit_q[c] <= '0;
          frac_q[c]   <= '0;
        end else if (grow && !waiting_i[c] && !grown[CREDIT_W]) begin
          credit_q[c] <= '0;
          frac_q[c]   <= '0;
        end else if (grow) begin
          credit_q[c] <= (grown[CREDIT_W] != grown[CREDIT_W-1]) ? CREDIT_MAX : CREDIT_W'(grown);
          frac_q[c]   <= frac_sum[FRAC_W-1:0];
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      ready_o[c] = !enable_i[c] || (!busy_q[c] && !credit_q[c][CREDIT_W-1]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({dispatch_i, sent_valid_i}))
  else $error("sdr_sched_cbs: unknown dispatch or result valid");
  a_dispatch_ready :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_i |-> ready_o[dispatch_class_i])
  else $error("sdr_sched_cbs: dispatch of a class with negative credit");
  for (genvar c = 0; c < NCLS; c++) begin : g_assert
    a_sent_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        sent_valid_i && sent_class_i == SDR_CLASS_W'(c) |-> busy_q[c])
    else $error("sdr_sched_cbs: class %0d result without a dispatch", c);
    a_no_growth_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy_q[c] && !(apply && apply_class == SDR_CLASS_W'(c)) && enable_i[c]
        |=> $stable(
        credit_q[c]
    ))
    else $error("sdr_sched_cbs: class %0d credit changed while its charge was pending", c);
  end
`endif

endmodule
