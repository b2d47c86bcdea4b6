// =============================================================================
// sdr_fakeram_model.sv : behavioural model of a one-port ASAP7 fakeram
// =============================================================================

module sdr_fakeram_model #(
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

  logic [BITS-1:0] mem[DEPTH];

  // one port and no write mask, output undefined unless the cycle read
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

  a_known :
  assert property (@(posedge clk) !$isunknown(ce_in) && (!ce_in || !$isunknown({we_in, addr_in})))
  else $error("sdr_fakeram_model: unknown control");

endmodule
