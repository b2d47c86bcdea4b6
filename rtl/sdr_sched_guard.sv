// =============================================================================
// sdr_sched_guard.sv : express check against preemptable closes
// =============================================================================

module sdr_sched_guard
  import sdr_pkg::*;
#(
    parameter  int unsigned WIRE_W = 24,
    parameter  int unsigned LAT_W  = 20,
    localparam int unsigned NCLS   = SDR_NUM_CLASSES,
    localparam int unsigned TX_W   = SDR_LEN_W + 7
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [  NCLS-1:0]                open_i,
    input  logic [  NCLS-1:0][SDR_TTC_W-1:0] ttc_i,
    input  logic [  NCLS-1:0]                pre_mask_i,
    input  logic [ LAT_W-1:0]                lat_gap_i,
    input  logic [WIRE_W-1:0]                left_i,
    input  logic [  NCLS-1:0]                tx_valid_i,
    input  logic [  NCLS-1:0][     TX_W-1:0] tx_ns_i,
    input  logic [  TX_W-1:0]                max_ns_i,
    output logic [  NCLS-1:0]                ok_o
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  // Closes further ahead than 2^(SLACK_W - 2) ns are all alike here, because
  // no frame is that long.
  localparam int unsigned SLACK_W = WIRE_W + 2;
  localparam int unsigned TTC_SAT_W = SLACK_W - 2;

  localparam logic signed [SLACK_W-1:0] SLACK_MAX = {1'b0, {(SLACK_W - 1) {1'b1}}};

  typedef logic signed [SLACK_W-1:0] slack_t;

  function automatic slack_t smaller(input slack_t a, input slack_t b);
    return (a < b) ? a : b;
  endfunction

  // ===========================================================================
  // Close per class
  // ===========================================================================

  // A closed class counts as closing now, so a preemptable frame of it that
  // is still in flight keeps every express frame waiting.
  logic [NCLS-1:0][TTC_SAT_W-1:0] close_q;
  logic [SLACK_W-1:0] end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_q <= '0;
      end_q   <= '1;
    end else begin
      for (int c = 0; c < NCLS; c++) begin
        if (!open_i[c]) begin
          close_q[c] <= '0;
        end else if (ttc_i[c][SDR_TTC_W-1:TTC_SAT_W] != '0) begin
          close_q[c] <= '1;
        end else begin
          close_q[c] <= ttc_i[c][TTC_SAT_W-1:0];
        end
      end
      end_q <= SLACK_W'(lat_gap_i) + SLACK_W'(left_i);
    end
  end

  // ===========================================================================
  // Slack of the preemptable frames in flight
  // ===========================================================================

  // The slack of a class is its close less the end of every preemptable
  // frame in flight, which delays with each preemption by T(0).
  slack_t [NCLS-1:0] slack_q;
  slack_t [1:0] least_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slack_q <= '{default: SLACK_MAX};
      least_q <= '{default: SLACK_MAX};
    end else begin
      for (int c = 0; c < NCLS; c++) begin
        slack_q[c] <= pre_mask_i[c] ? $signed(SLACK_W'(close_q[c])) - $signed(end_q) : SLACK_MAX;
      end
      for (int h = 0; h < 2; h++) begin
        least_q[h] <=
            smaller(smaller(slack_q[4*h], slack_q[4*h+1]), smaller(slack_q[4*h+2], slack_q[4*h+3]));
      end
    end
  end

  // ===========================================================================
  // Express frames that fit the slack
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ok_o <= '0;
    end else begin
      for (int c = 0; c < NCLS; c++) begin
        slack_t need;
        need = $signed(SLACK_W'(tx_valid_i[c] ? tx_ns_i[c] : max_ns_i));
        ok_o[c] <= (least_q[0] >= need) && (least_q[1] >= need);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pre_mask_i))
  else $error("sdr_sched_guard: unknown in-flight mask");
  a_no_flight_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_mask_i == '0 |-> ##2 (least_q[0] == SLACK_MAX) && (least_q[1] == SLACK_MAX))
  else $error("sdr_sched_guard: slack left without a preemptable frame in flight");
`endif

endmodule
