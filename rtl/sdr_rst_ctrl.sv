// =============================================================================
// sdr_rst_ctrl.sv : core and host reset sequencing with domain fences
// =============================================================================

module sdr_rst_ctrl #(
    parameter int unsigned FENCE_CYCLES = 4
) (
    input  logic clk,
    input  logic rst_core_ni,
    input  logic rst_host_ni,
    output logic core_rst_no,
    output logic host_rst_no,
    // signals leaving a fenced domain are ignored by the other one
    output logic core_fence_o,
    output logic host_fence_o
);

  localparam int unsigned CNT_W = $clog2(FENCE_CYCLES + 1);

  // ===========================================================================
  // Power-on: both pins low
  // ===========================================================================

  // Only when both domains are in reset may a reset reach flops without a
  // fence first, because then no running logic can see the edge.
  logic por_n;

  sdr_rst_sync u_por_sync (
      .clk   (clk),
      .rst_ni(rst_core_ni | rst_host_ni),
      .rst_no(por_n)
  );

  // ===========================================================================
  // Per-domain request, fence, then reset from a flop
  // ===========================================================================

  logic [1:0] pin_n;
  logic [1:0] rst_n_q;
  logic [1:0] fence_q;

  assign pin_n = {rst_host_ni, rst_core_ni};

  for (genvar d = 0; d < 2; d++) begin : g_domain
    logic [1:0] req_sync_q;
    logic [CNT_W-1:0] hold_q;
    logic req;

    // a single pin is an asynchronous input here, so it is synchronized first
    always_ff @(posedge clk or negedge por_n) begin
      if (!por_n) begin
        req_sync_q <= 2'b11;
      end else begin
        req_sync_q <= {req_sync_q[0], ~pin_n[d]};
      end
    end

    assign req = req_sync_q[1];

    always_ff @(posedge clk or negedge por_n) begin
      if (!por_n) begin
        fence_q[d] <= 1'b1;
        rst_n_q[d] <= 1'b0;
        hold_q     <= CNT_W'(FENCE_CYCLES);
      end else if (req) begin
        fence_q[d] <= 1'b1;
        rst_n_q[d] <= !fence_q[d];
        hold_q     <= CNT_W'(FENCE_CYCLES);
      end else begin
        rst_n_q[d] <= 1'b1;
        if (hold_q != '0) begin
          hold_q <= hold_q - CNT_W'(1);
        end else begin
          fence_q[d] <= 1'b0;
        end
      end
    end
  end

  // The power-on reset also reaches the domains directly, so both are held
  // in reset while both pins are low whatever state the flops came up in.
  assign core_rst_no  = rst_n_q[0] && por_n;
  assign host_rst_no  = rst_n_q[1] && por_n;
  assign core_fence_o = fence_q[0];
  assign host_fence_o = fence_q[1];

`ifndef SYNTHESIS
  a_fence_before_reset :
  assert property (@(posedge clk) disable iff (!por_n) $fell(rst_n_q[0]) |-> $past(fence_q[0]))
  else $error("sdr_rst_ctrl: core reset without fence");
  a_fence_before_host_reset :
  assert property (@(posedge clk) disable iff (!por_n) $fell(rst_n_q[1]) |-> $past(fence_q[1]))
  else $error("sdr_rst_ctrl: host reset without fence");
`endif

endmodule
