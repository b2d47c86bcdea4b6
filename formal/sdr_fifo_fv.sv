// =============================================================================
// sdr_fifo_fv.sv : tracked-word proof harness for sdr_fifo
// =============================================================================

module sdr_fifo_fv #(
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       in_valid,
    input logic [1:0] in_data,
    input logic       out_ready,
    input logic       mark,
    input logic [1:0] tracked
);

  logic in_ready;
  logic out_valid;
  logic [1:0] out_data;
  logic [CNT_W-1:0] count;

  sdr_fifo #(
      .T    (logic [1:0]),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // ===========================================================================
  // Tracked word
  // ===========================================================================

  logic push;
  logic pop;
  logic mark_push;
  logic token_out;
  logic token_q;
  logic gone_q;
  logic [CNT_W-1:0] ahead_q;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign mark_push = push && mark && !flush && !token_q && !gone_q;
  assign token_out = pop && token_q && (ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_q <= 1'b0;
      gone_q  <= 1'b0;
      ahead_q <= '0;
    end else if (flush || token_out) begin
      token_q <= 1'b0;
      gone_q  <= gone_q || token_q;
    end else if (mark_push) begin
      token_q <= 1'b1;
      ahead_q <= count - CNT_W'(pop);
    end else if (token_q && pop) begin
      ahead_q <= ahead_q - CNT_W'(1);
    end
  end

  // Every other word differs from the tracked one, so a lost, repeated or
  // early word shows up as a data mismatch.
  always_comb begin
    if (push) begin
      assume ((in_data == tracked) == mark_push);
    end
  end

  // ===========================================================================
  // Reset and progress history
  // ===========================================================================

  logic started_q;
  logic full_read_q;
  logic [1:0] tracked_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q   <= 1'b1;
    full_read_q <= rst_n && !in_ready && out_ready;
    tracked_q   <= tracked;
  end

  // tracked value fixed for the whole run
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (tracked == tracked_q);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (started_q && rst_n) begin
      // tracked word still inside
      if (token_q) begin
        assert (ahead_q < count);
      end
      // leaves after every earlier word, unchanged
      if (token_out) begin
        assert (out_data == tracked);
      end
      // leaves once and never early
      if (pop && !token_out) begin
        assert (out_data != tracked);
      end
      // full FIFO read leaves full
      if (full_read_q) begin
        assert (in_ready);
      end
      assert (32'(count) <= DEPTH);
    end
  end

endmodule
