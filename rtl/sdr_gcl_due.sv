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

  // The 64-bit difference to the schedule time of two cycles back (R) is
  // registered in halves, so due_o is high from exactly the first cycle whose
  // schedule time S is at or after at_i - LEAD_NS. S - R stays below 1,024 ns
  // for every legal increment but not across a time step, so the users drop
  // their events at a step and take none due in its cycle. When the event
  // lies within 1,024 ns of R, the current cycle only compares the low ten
  // bits of S with those of the event and of R, two compares side by side,
  // because S and the event both lie in the window from R.
  //
  // Both times are unsigned, so an event lies behind R only when the 64-bit
  // subtraction borrows, however far ahead it is.

  localparam int unsigned WIN_W = 10;
  localparam int unsigned NEAR_W = $clog2(LEAD_NS + 2 ** WIN_W) + 1;
  localparam logic [WIN_W-1:0] LEAD_LOW = WIN_W'(LEAD_NS);

  logic [     31:0] low_q;
  logic             borrow_q;
  logic [     31:0] high_q;
  logic             high_borrow_q;
  logic [WIN_W-1:0] ref_q;
  logic [WIN_W-1:0] target_low_q;
  logic             valid_q;

  logic             early_q;
  logic             wait_q;
  logic             wrap_q;
  logic [WIN_W-1:0] target_q;
  logic [WIN_W-1:0] ref2_q;
  logic             known_q;

  logic             behind;
  logic             far;
  logic [ NEAR_W:0] rel;
  logic             reached;
  logic             passed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      known_q <= 1'b0;
    end else begin
      valid_q <= valid_i && !load_i;
      known_q <= valid_q && valid_i && !load_i;
    end
  end

  // at_i - R is (high_q - borrow_q) x 2^32 + low_q, with high_q taken
  // signed by its own borrow
  assign behind = high_borrow_q || ((high_q == '0) && borrow_q);
  assign far = !behind && ((high_q[31:1] != '0) || (high_q[0] && !borrow_q) ||
                           (low_q[31:NEAR_W] != '0));
  assign rel = {1'b0, low_q[NEAR_W-1:0]} - (NEAR_W + 1)'(LEAD_NS);

  always_ff @(posedge clk) begin
    {borrow_q, low_q} <= {1'b0, at_i[31:0]} - {1'b0, sched_i[31:0]};
    {high_borrow_q, high_q} <= {1'b0, at_i[63:32]} - {1'b0, sched_i[63:32]};
    ref_q <= sched_i[WIN_W-1:0];
    target_low_q <= at_i[WIN_W-1:0] - LEAD_LOW;

    early_q <= behind || (!far && rel[NEAR_W]);
    wait_q <= !behind && (far || (!rel[NEAR_W] && (rel[NEAR_W-1:WIN_W] != '0)));
    wrap_q <= (target_low_q < ref_q);
    target_q <= target_low_q;
    ref2_q <= ref_q;
  end

  // Both compares are built as trees of bit pairs, because the flow maps
  // a plain compare to a ripple chain on the path from the schedule time to
  // the gates.
  function automatic logic at_least(input logic [WIN_W-1:0] a, input logic [WIN_W-1:0] b);
    logic [WIN_W-1:0] greater;
    logic [WIN_W-1:0] equal;
    int count;
    greater = a & ~b;
    equal   = ~(a ^ b);
    count   = WIN_W;
    for (int level = 0; level < $clog2(WIN_W); level++) begin
      for (int k = 0; k < (WIN_W + 1) / 2; k++) begin
        if (2 * k + 1 < count) begin
          greater[k] = greater[2*k+1] | (equal[2*k+1] & greater[2*k]);
          equal[k]   = equal[2*k+1] & equal[2*k];
        end else if (2 * k < count) begin
          greater[k] = greater[2*k];
          equal[k]   = equal[2*k];
        end
      end
      count = (count + 1) / 2;
    end
    return greater[0] | equal[0];
  endfunction

  // S passed the window boundary after R, and S reached the event's low bits
  assign passed = !at_least(sched_i[WIN_W-1:0], ref2_q);
  assign reached = at_least(sched_i[WIN_W-1:0], target_q);
  assign known_o = known_q;
  assign due_o   = known_q && (early_q || (!wait_q && (wrap_q ? (passed && reached) :
                                                               (passed || reached))));

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_known_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid_i))
  else $error("sdr_gcl_due: unknown valid");
`endif

endmodule
