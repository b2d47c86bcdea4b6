// =============================================================================
// sdr_ram_1r1w.sv : small one-read one-write RAM in flops
// =============================================================================

module sdr_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // No macro of the PDK has two ports, so this wrapper stays below the size
  // that the flow maps to a macro.
  if (WIDTH * DEPTH > 4096) begin : g_too_big
    $error("sdr_ram_1r1w: over 4,096 bits, use sdr_ram_sp");
  end

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  // a read of the address written in the same cycle returns the old word
  always_ff @(posedge clk) begin
    if (we_i) begin
      mem[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_q <= mem[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge clk) we_i |-> (32'(waddr_i) < DEPTH))
  else $error("sdr_ram_1r1w: write address out of range");
  a_raddr_range :
  assert property (@(posedge clk) re_i |-> (32'(raddr_i) < DEPTH))
  else $error("sdr_ram_1r1w: read address out of range");
`endif

endmodule
