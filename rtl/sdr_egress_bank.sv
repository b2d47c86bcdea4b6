// =============================================================================
// sdr_egress_bank.sv : shared beat slots of the slow egress contexts
// =============================================================================

module sdr_egress_bank
  import sdr_pkg::*;
  import sdr_egress_pkg::*;
#(
    parameter int unsigned NUM = 16,
    parameter int unsigned SLOTS = 2,
    localparam int unsigned IDX_W = (NUM > 1) ? $clog2(NUM) : 1,
    localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     wr_valid_i,
    input  logic [         IDX_W-1:0]                wr_index_i,
    input  logic [           NUM-1:0][   SLOT_W-1:0] wr_slot_i,
    input  logic [    SDR_BEAT_W-1:0]                wr_data_i,
    input  logic [           NUM-1:0]                req_i,
    input  logic [           NUM-1:0][   SLOT_W-1:0] rd_slot_i,
    input  logic [           NUM-1:0][EG_WORD_W-1:0] rd_word_i,
    output logic [           NUM-1:0]                gnt_o,
    output logic [SDR_MAC_DATA_W-1:0]                rdata_o
);

  localparam int unsigned DEPTH = NUM * SLOTS;
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  // ===========================================================================
  // Port arbitration
  // ===========================================================================

  // A beat from the buffer cannot wait, so it takes the port, and a word
  // read goes round-robin to the contexts in the other cycles.
  logic [NUM-1:0] arb_gnt;
  logic [IDX_W-1:0] gnt_index;
  logic gnt_valid;
  logic read;

  sdr_rr_arb #(
      .N(NUM)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (req_i),
      .take_i     (!wr_valid_i),
      .gnt_o      (arb_gnt),
      .gnt_idx_o  (gnt_index),
      .gnt_valid_o(gnt_valid)
  );

  assign read  = gnt_valid && !wr_valid_i;
  assign gnt_o = wr_valid_i ? '0 : arb_gnt;

  // ===========================================================================
  // Slot RAM
  // ===========================================================================

  logic [ADDR_W-1:0] addr;
  logic [SDR_BEAT_W-1:0] rdata;
  logic [EG_WORD_W-1:0] word_q;

  always_comb begin
    if (wr_valid_i) begin
      addr = ADDR_W'(32'(wr_index_i) * SLOTS + 32'(wr_slot_i[wr_index_i]));
    end else begin
      addr = ADDR_W'(32'(gnt_index) * SLOTS + 32'(rd_slot_i[gnt_index]));
    end
  end

  sdr_ram_sp #(
      .WIDTH       (SDR_BEAT_W),
      .DEPTH       (DEPTH),
      .READ_LATENCY(1)
  ) u_ram (
      .clk    (clk),
      .req_i  (wr_valid_i || read),
      .we_i   (wr_valid_i),
      .addr_i (addr),
      .wdata_i(wr_data_i),
      .rdata_o(rdata)
  );

  always_ff @(posedge clk) begin
    if (read) begin
      word_q <= rd_word_i[gnt_index];
    end
  end

  assign rdata_o = rdata[SDR_MAC_DATA_W*word_q+:SDR_MAC_DATA_W];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_wr_index :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid_i |-> 32'(wr_index_i) < NUM)
  else $error("sdr_egress_bank: write for a context that does not exist");
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt_o))
  else $error("sdr_egress_bank: two reads granted in one cycle");
`endif

endmodule
