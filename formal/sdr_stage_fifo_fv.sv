// =============================================================================
// sdr_stage_fifo_fv.sv : tracked-entry proof harness for sdr_stage_fifo
// =============================================================================

module sdr_stage_fifo_fv #(
    parameter int unsigned DEPTH = 3,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic       in_marker,
    input logic [1:0] in_data,
    input logic       drop,
    input logic       out_ready,
    input logic       mark,
    input logic [1:0] tracked
);

  typedef struct packed {
    logic       marker;
    logic [1:0] data;
  } entry_t;

  entry_t in_entry;
  entry_t out_entry;
  logic in_ready;
  logic out_valid;
  logic [CNT_W-1:0] count;

  assign in_entry = '{marker: in_marker, data: in_data};

  sdr_stage_fifo #(
      .T    (entry_t),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_i       (in_entry),
      .drop_i     (drop),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_o      (out_entry),
      .count_o    (count)
  );

  // ===========================================================================
  // Entries kept by a drop
  // ===========================================================================

  // entries up to and including the last marker, counted from the ports
  logic push;
  logic pop;
  logic [CNT_W-1:0] owned_q;
  logic [CNT_W-1:0] owned_after_pop;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign owned_after_pop = owned_q - CNT_W'(pop && (owned_q != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else if (push && in_marker) begin
      owned_q <= count - CNT_W'(pop) + CNT_W'(1);
    end else begin
      owned_q <= owned_after_pop;
    end
  end

  // ===========================================================================
  // Tracked entry
  // ===========================================================================

  logic mark_push;
  logic token_out;
  logic token_q;
  logic kept_q;
  logic gone_q;
  logic [CNT_W-1:0] ahead_q;

  assign mark_push = push && mark && !token_q && !gone_q;
  assign token_out = pop && token_q && (ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_q <= 1'b0;
      kept_q  <= 1'b0;
      gone_q  <= 1'b0;
      ahead_q <= '0;
    end else if (token_out) begin
      token_q <= 1'b0;
      gone_q  <= 1'b1;
    end else if (drop && token_q && !kept_q) begin
      token_q <= 1'b0;
      gone_q  <= 1'b1;
    end else if (mark_push) begin
      token_q <= 1'b1;
      kept_q  <= in_marker;
      ahead_q <= count - CNT_W'(pop);
    end else if (token_q) begin
      kept_q  <= kept_q || (push && in_marker);
      ahead_q <= ahead_q - CNT_W'(pop);
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic started_q;
  logic [1:0] tracked_q;
  logic full_read_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q   <= 1'b1;
    tracked_q   <= tracked;
    full_read_q <= rst_n && (count == CNT_W'(DEPTH)) && out_ready;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (tracked == tracked_q);
    end
    // every other entry differs from the tracked one
    if (push) begin
      assume ((in_data == tracked) == mark_push);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (started_q && rst_n) begin
      // tracked entry still inside
      if (token_q) begin
        assert (ahead_q < count);
      end
      // leaves in order, unchanged, once
      if (token_out) begin
        assert (out_entry.data == tracked);
      end
      if (pop && !token_out) begin
        assert (out_entry.data != tracked);
      end
      // a drop keeps exactly the entries up to the last marker
      assert (owned_q <= count);
      // a full FIFO that is read is not full in the next cycle
      if (full_read_q) begin
        assert (count != CNT_W'(DEPTH));
      end
    end
  end

  logic drop_q;
  logic owned_left_q;
  logic [CNT_W-1:0] owned_after_pop_q;

  always_ff @(posedge clk) begin
    drop_q            <= rst_n && drop;
    owned_left_q      <= rst_n && (owned_after_pop != '0);
    owned_after_pop_q <= owned_after_pop;
  end

  always_comb begin
    if (started_q && rst_n && drop_q) begin
      assert (count == owned_after_pop_q);
    end
    // owned entries are offered in every cycle, drop or not
    if (started_q && rst_n && owned_left_q) begin
      assert (out_valid);
    end
  end

endmodule
