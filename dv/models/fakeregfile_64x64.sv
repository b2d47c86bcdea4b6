// =============================================================================
// fakeregfile_64x64.sv : simulation model of the ASAP7 64 x 64 register file
// =============================================================================

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem[64];

  // A read of the row written in the same cycle is undefined on the macro,
  // so the model returns X for it.
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  a_known :
  assert property (@(posedge rclk) !$isunknown({ren_in, wen_in}))
  else $error("fakeregfile_64x64: unknown enable");

endmodule
