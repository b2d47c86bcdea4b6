// =============================================================================
// sdr_fakeram.sv : selects the ASAP7 fakeram macro for a tile size
// =============================================================================

module sdr_fakeram #(
    parameter  int unsigned BITS   = 256,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [  BITS-1:0] wd_in,
    output logic [  BITS-1:0] rd_out
);

  if (BITS == 256 && DEPTH == 256) begin : g_256x256
    fakeram7_256x256 u_ram (
        .clk    (clk),
        .ce_in  (ce_in),
        .we_in  (we_in),
        .addr_in(addr_in),
        .wd_in  (wd_in),
        .rd_out (rd_out)
    );
  end else if (BITS == 39 && DEPTH == 2048) begin : g_2048x39
    fakeram7_2048x39 u_ram (
        .clk    (clk),
        .ce_in  (ce_in),
        .we_in  (we_in),
        .addr_in(addr_in),
        .wd_in  (wd_in),
        .rd_out (rd_out)
    );
  end else if (BITS == 32 && DEPTH == 256) begin : g_256x32
    fakeram7_256x32 u_ram (
        .clk    (clk),
        .ce_in  (ce_in),
        .we_in  (we_in),
        .addr_in(addr_in),
        .wd_in  (wd_in),
        .rd_out (rd_out)
    );
  end else begin : g_none
    $error("sdr_fakeram: no ASAP7 macro of this size");
  end

endmodule
