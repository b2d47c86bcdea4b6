// =============================================================================
// sdr_gcl_due.sv : event time against the schedule time
// =============================================================================

module sdr_gcl_due
  import sdr_pkg::*;
#(
    // due_o rises LEAD_NS ahead of at_i
    parameter int unsigned LEAD_NS = 0
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [SDR_TIME_W-1:0] sched_i,
    // at_i holds from the cycle after load_i while valid_i is high
    input  logic                  valid_i,
    input  logic                  load_i,
    input  logic [SDR_TIME_W-1:0] at_i,
    output logic                  known_o,
    output logic                  due_o
);

  // The 64-bit difference to the schedule time of two cycles back is
  // registered in halves. The current cycle then only compares its low bits
  // with the time elapsed since, so due_o is high from exactly the first
  // cycle whose schedule time is at or after at_i. The elapsed time of two
  // cycles must stay below 1,024 ns.

  localparam int unsigned NEAR_W = $clog2(LEAD_NS + 1024) + 1;

  logic [      31:0] low_q;
  logic              borrow_q;
  logic [      31:0] at_high_q;
  logic [      31:0] now_high_q;
  logic [       9:0] ref_q;
  logic              valid_q;

  logic              past_q;
  logic              far_q;
  logic [NEAR_W-1:0] near_q;
  logic [       9:0] ref2_q;
  logic              known_q;

  logic [      31:0] high;
  logic [       9:0] since;
  logic [NEAR_W-1:0] elapsed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      known_q <= 1'b0;
    end else begin
      valid_q <= valid_i && !load_i;
      known_q <= valid_q && valid_i && !load_i;
    end
  end

  assign high = at_high_q - now_high_q - 32'(borrow_q);

  always_ff @(posedge clk) begin
    {borrow_q, low_q} <= {1'b0, at_i[31:0]} - {1'b0, sched_i[31:0]};
    at_high_q <= at_i[63:32];
    now_high_q <= sched_i[63:32];
    ref_q <= sched_i[9:0];

    past_q <= high[31];
    far_q <= !high[31] && ((high != '0) || (low_q[31:NEAR_W] != '0));
    near_q <= low_q[NEAR_W-1:0];
    ref2_q <= ref_q;
  end

  // the 10-bit difference wraps on its own before the lead is added
  assign since   = sched_i[9:0] - ref2_q;
  assign elapsed = NEAR_W'(since) + NEAR_W'(LEAD_NS);
  assign known_o = known_q;
  assign due_o   = known_q && (past_q || (!far_q && (near_q <= elapsed)));

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_known_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid_i))
  else $error("sdr_gcl_due: unknown valid");
`endif

endmodule
