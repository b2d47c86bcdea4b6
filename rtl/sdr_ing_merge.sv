// =============================================================================
// sdr_ing_merge.sv : round-robin merge of ingress streams
// =============================================================================

module sdr_ing_merge #(
    parameter type T = logic [31:0],
    parameter int unsigned N = 4,
    parameter int unsigned DEPTH = 2,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] in_valid_i,
    output logic [    N-1:0] in_ready_o,
    input  T     [    N-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output T                 out_data_o,
    output logic [IDX_W-1:0] out_src_o
);

  typedef struct packed {
    logic [IDX_W-1:0] src;
    T data;
  } entry_t;

  logic [N-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx;
  logic gnt_valid;
  logic slot_ready;
  logic push;
  entry_t entry_in;
  entry_t entry_out;

  // ===========================================================================
  // Arbitration into the output FIFO
  // ===========================================================================

  assign push = gnt_valid && slot_ready;
  assign in_ready_o = slot_ready ? gnt : '0;
  assign entry_in.src = gnt_idx;
  assign entry_in.data = in_data_i[gnt_idx];

  sdr_rr_arb #(
      .N(N)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (in_valid_i),
      .take_i     (push),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  // the fill level is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  sdr_fifo #(
      .T    (entry_t),
      .DEPTH(DEPTH)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (slot_ready),
      .in_data_i  (entry_in),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (entry_out),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign out_data_o = entry_out.data;
  assign out_src_o  = entry_out.src;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic out_stall;

  assign out_stall = out_valid_o && !out_ready_i;

  a_ready_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(in_ready_o))
  else $error("sdr_ing_merge: more than one input served");
  a_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (in_ready_o & ~in_valid_i) == '0)
  else $error("sdr_ing_merge: input served without valid");
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_stall |=> out_valid_o)
  else $error("sdr_ing_merge: output withdrawn while stalled");
  a_out_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_stall |=> $stable(out_data_o))
  else $error("sdr_ing_merge: out_data_o changed while stalled");
  a_out_src_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_stall |=> $stable(out_src_o))
  else $error("sdr_ing_merge: out_src_o changed while stalled");
`endif

endmodule
