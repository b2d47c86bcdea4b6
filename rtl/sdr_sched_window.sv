// =============================================================================
// sdr_sched_window.sv : head frames that fit no window of their class
// =============================================================================

module sdr_sched_window
  import sdr_pkg::*;
#(
    parameter  int unsigned LAT_W = 20,
    localparam int unsigned NCLS  = SDR_NUM_CLASSES,
    localparam int unsigned TX_W  = SDR_LEN_W + 7
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [  NCLS-1:0][SDR_WIN_W-1:0] window_i,
    input  logic [  NCLS-1:0][SDR_WIN_W-1:0] hold_window_i,
    input  logic                             pmac_active_i,
    input  logic [  NCLS-1:0]                pre_map_i,
    input  logic [ LAT_W-1:0]                lat_i,
    input  logic [  NCLS-1:0]                tx_valid_i,
    input  logic [  NCLS-1:0][     TX_W-1:0] tx_ns_i,
    input  logic [  TX_W-1:0]                tail_ns_i,
    output logic [  NCLS-1:0]                never_o
);

  localparam int unsigned NEED_W = LAT_W + 1;

  // The time to close that a fit check sees may trail by up to 64 ns, so a
  // frame within that much of the longest window may never pass the check
  // and counts as too long.
  localparam int unsigned AGE_NS = 64;

  function automatic logic in_window(input logic [SDR_WIN_W-1:0] window,
                                     input logic [NEED_W-1:0] need_ns);
    return (&window) || (NEED_W'(window) >= need_ns);
  endfunction

  // ===========================================================================
  // Time each head needs
  // ===========================================================================

  logic [LAT_W-1:0] base_q;
  logic [NCLS-1:0][NEED_W-1:0] need_q;
  logic [NCLS-1:0][NEED_W-1:0] part_q;
  logic [NCLS-1:0] need_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q       <= '1;
      need_q       <= '1;
      part_q       <= '1;
      need_valid_q <= '0;
    end else begin
      base_q <= lat_i + LAT_W'(AGE_NS);
      for (int c = 0; c < NCLS; c++) begin
        need_q[c] <= NEED_W'(base_q) + NEED_W'(tx_ns_i[c]);
        part_q[c] <= NEED_W'(base_q) + NEED_W'((tx_ns_i[c] < tail_ns_i) ? tx_ns_i[c] : tail_ns_i);
        need_valid_q[c] <= tx_valid_i[c];
      end
    end
  end

  // ===========================================================================
  // Window checks
  // ===========================================================================

  // A class whose gate never opens keeps its frames. A preemptable frame
  // that fits a window closing at a set-and-hold entry in part is sent.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      never_o <= '0;
    end else begin
      for (int c = 0; c < NCLS; c++) begin
        never_o[c] <= need_valid_q[c] && tx_valid_i[c] && (window_i[c] != '0)
            && !in_window(window_i[c], need_q[c])
            && !(pmac_active_i && pre_map_i[c] && in_window(hold_window_i[c], part_q[c]));
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar c = 0; c < NCLS; c++) begin : g_class_assert
    a_unlimited_fits :
    assert property (@(posedge clk) disable iff (!rst_n) (&window_i[c]) |=> !never_o[c])
    else $error("sdr_sched_window: class %0d too long for a gate that never closes", c);
  end
  a_never_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(never_o))
  else $error("sdr_sched_window: unknown result");
`endif

endmodule
