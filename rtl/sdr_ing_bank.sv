// =============================================================================
// sdr_ing_bank.sv : receive write banks and link queue
// =============================================================================

module sdr_ing_bank
  import sdr_pkg::*;
#(
    // one bank for a 1 GbE context, two for a 10 GbE one
    parameter int unsigned BANKS = 2,
    parameter int unsigned OUT_W = 3
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // words packed into the fill bank, push offers it to the merge
    input  logic                      store_i,
    input  logic                      push_i,
    input  logic [               2:0] word_i,
    input  logic [    SDR_CELL_W-1:0] cell_i,
    input  logic [SDR_MAC_DATA_W-1:0] data_i,
    output logic                      busy_o,
    // buffer writes
    output logic                      wr_valid_o,
    input  logic                      wr_ready_i,
    output sdr_wr_beat_t              wr_o,
    // cell links
    input  logic                      link_push_i,
    input  sdr_link_t                 link_i,
    output logic                      link_room_o,
    output logic                      link_valid_o,
    input  logic                      link_ready_i,
    output sdr_link_t                 link_o,
    // writes and links pushed and not yet taken at the unit outputs
    input  logic                      wr_done_i,
    input  logic                      link_done_i,
    output logic      [    OUT_W-1:0] wr_out_o,
    output logic      [    OUT_W-1:0] link_out_o
);

  localparam int unsigned WORDS = SDR_BEAT_W / SDR_MAC_DATA_W;

  // ===========================================================================
  // Write banks
  // ===========================================================================

  // Words are packed in place into a bank, which is offered to the write
  // merge once it holds a whole beat. A 10 GbE context fills one bank while
  // the other waits for the merge.
  logic [BANKS-1:0][WORDS-1:0][SDR_MAC_DATA_W-1:0] bank_q;
  logic [BANKS-1:0][SDR_BUF_ADDR_W-1:0] bank_addr_q;
  logic [BANKS-1:0][WORDS-1:1] bank_keep_q;
  logic [BANKS-1:0] bank_full_q;
  logic bank_fill_q;
  logic bank_drain_q;
  logic bank_taken;

  assign busy_o     = bank_full_q[bank_fill_q];
  assign bank_taken = wr_valid_o && wr_ready_i;

  always_ff @(posedge clk) begin
    if (store_i) begin
      bank_q[bank_fill_q][word_i[1:0]] <= data_i;
    end
    if (push_i) begin
      bank_addr_q[bank_fill_q] <= {cell_i, word_i[2]};
      for (int i = 1; i < WORDS; i++) begin
        bank_keep_q[bank_fill_q][i] <= (i <= 32'(word_i[1:0]));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_full_q  <= '0;
      bank_fill_q  <= 1'b0;
      bank_drain_q <= 1'b0;
    end else begin
      if (push_i) begin
        bank_full_q[bank_fill_q] <= 1'b1;
        bank_fill_q <= (BANKS > 1) ? !bank_fill_q : 1'b0;
      end
      if (bank_taken) begin
        bank_full_q[bank_drain_q] <= 1'b0;
        bank_drain_q <= (BANKS > 1) ? !bank_drain_q : 1'b0;
      end
    end
  end

  // words past the last one of a frame are written as zero
  always_comb begin
    wr_o.addr = bank_addr_q[bank_drain_q];
    wr_o.data[SDR_MAC_DATA_W-1:0] = bank_q[bank_drain_q][0];
    for (int i = 1; i < WORDS; i++) begin
      wr_o.data[i*SDR_MAC_DATA_W+:SDR_MAC_DATA_W] =
          bank_keep_q[bank_drain_q][i] ? bank_q[bank_drain_q][i] : '0;
    end
  end

  assign wr_valid_o = bank_full_q[bank_drain_q];

  // ===========================================================================
  // Link queue
  // ===========================================================================

  // a frame opens a cell at most every eight beats, so one link slot is enough
  sdr_fifo #(
      .T    (sdr_link_t),
      .DEPTH(1)
  ) u_link_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (link_push_i),
      .in_ready_o (link_room_o),
      .in_data_i  (link_i),
      .out_valid_o(link_valid_o),
      .out_ready_i(link_ready_i),
      .out_data_o (link_o),
      .count_o    ()
  );

  // ===========================================================================
  // Output tracking
  // ===========================================================================

  logic [OUT_W-1:0] wr_out_q;
  logic [OUT_W-1:0] link_out_q;

  assign wr_out_o   = wr_out_q + OUT_W'(push_i) - OUT_W'(wr_done_i);
  assign link_out_o = link_out_q + OUT_W'(link_push_i) - OUT_W'(link_done_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_out_q   <= '0;
      link_out_q <= '0;
    end else begin
      wr_out_q   <= wr_out_o;
      link_out_q <= link_out_o;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) store_i |-> !bank_full_q[bank_fill_q])
  else $error("sdr_ing_bank: word packed into a bank still waiting for the merge");
  a_push_stored :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> store_i)
  else $error("sdr_ing_bank: bank offered without its last word");
  a_link_queue_push :
  assert property (@(posedge clk) disable iff (!rst_n) link_push_i |-> link_room_o)
  else $error("sdr_ing_bank: link queue overflow");
  a_wr_out_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(wr_done_i && (wr_out_q == '0) && !push_i) && (wr_out_q <= OUT_W'(4)))
  else $error("sdr_ing_bank: write tracking out of range");
  a_link_out_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(link_done_i && (link_out_q == '0) && !link_push_i) && (link_out_q <= OUT_W'(4)))
  else $error("sdr_ing_bank: link tracking out of range");
`endif

endmodule
