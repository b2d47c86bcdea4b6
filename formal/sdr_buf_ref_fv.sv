// =============================================================================
// sdr_buf_ref_fv.sv : tracked-frame proof harness for sdr_buf_ref
// =============================================================================

module sdr_buf_ref_fv
  import sdr_pkg::*;
#(
    parameter int unsigned DONE_DEPTH = 2,
    parameter int unsigned REL_DEPTH  = 3,
    parameter int unsigned MAX_COPIES = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          init_valid,
    input logic         [SDR_CELL_W-1:0] init_head,
    input logic         [           3:0] init_count,
    input logic                          done_valid,
    input sdr_release_t                  done,
    input logic                          rel_ready,
    input logic                          mark,
    input logic         [SDR_CELL_W-1:0] tracked
);

  localparam int unsigned COPY_W = $clog2(SDR_MAX_PORTS + 1);
  localparam int unsigned RELEASE_BOUND = 24;

  // the proof's own package copy is cut down to a few cells
  if (SDR_NUM_CELLS > 8) begin : g_size
    $error("sdr_buf_ref_fv: package not reduced, %0d cells", SDR_NUM_CELLS);
  end

  logic init_ready;
  logic done_ready;
  logic rel_valid;
  sdr_release_t rel;

  sdr_buf_ref #(
      .DONE_DEPTH(DONE_DEPTH),
      .REL_DEPTH (REL_DEPTH)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_valid_i(init_valid),
      .init_ready_o(init_ready),
      .init_head_i (init_head),
      .init_count_i(COPY_W'(init_count)),
      .done_valid_i(done_valid),
      .done_ready_o(done_ready),
      .done_i      (done),
      .rel_valid_o (rel_valid),
      .rel_ready_i (rel_ready),
      .rel_o       (rel)
  );

  // ===========================================================================
  // Tracked frame
  // ===========================================================================

  logic init_take;
  logic done_take;
  logic rel_take;
  logic mark_init;
  logic live_q;
  logic gone_q;
  logic [COPY_W-1:0] left_q;
  logic [5:0] wait_q;

  assign init_take = init_valid && init_ready;
  assign done_take = done_valid && done_ready;
  assign rel_take  = rel_valid && rel_ready;
  assign mark_init = init_take && mark && !live_q && !gone_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      gone_q <= 1'b0;
      left_q <= '0;
    end else begin
      if (mark_init) begin
        live_q <= 1'b1;
        left_q <= COPY_W'(init_count);
      end else if (done_take && (done.head == tracked) && live_q) begin
        left_q <= left_q - COPY_W'(1);
      end
      if (rel_take && (rel.head == tracked)) begin
        live_q <= 1'b0;
        gone_q <= 1'b1;
      end
    end
  end

  // copies of the tracked frame that the compute stage has counted
  logic c_tracked;
  logic [COPY_W-1:0] count_q;
  logic [COPY_W-1:0] counted_q;

  assign c_tracked = u_dut.c_valid_q && !u_dut.c_q.init && (u_dut.c_q.frame.head == tracked) &&
      live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q   <= '0;
      counted_q <= '0;
    end else if (mark_init) begin
      count_q   <= COPY_W'(init_count);
      counted_q <= '0;
    end else if (c_tracked) begin
      counted_q <= counted_q + u_dut.c_q.amount;
    end
  end

  // cycles from the last copy done to the release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (live_q && (left_q == '0) && !(rel_take && (rel.head == tracked))) begin
      wait_q <= wait_q + 6'd1;
    end else begin
      wait_q <= '0;
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic started_q;
  logic init_wait_q;
  logic done_wait_q;
  logic [SDR_CELL_W-1:0] init_head_q;
  logic [3:0] init_count_q;
  sdr_release_t done_q;
  logic [SDR_CELL_W-1:0] tracked_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q    <= 1'b1;
    init_wait_q  <= rst_n && init_valid && !init_ready;
    done_wait_q  <= rst_n && done_valid && !done_ready;
    init_head_q  <= init_head;
    init_count_q <= init_count;
    done_q       <= done;
    tracked_q    <= tracked;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (tracked == tracked_q);
    end
    if (started_q && rst_n) begin
      // a count covers two or more copies, up to the proof's limit
      if (init_valid) begin
        assume ((init_count >= 4'd2) && (32'(init_count) <= MAX_COPIES));
      end
      // offers wait unchanged until taken
      if (init_wait_q) begin
        assume (init_valid && (init_head == init_head_q) && (init_count == init_count_q));
      end
      if (done_wait_q) begin
        assume (done_valid && (done == done_q));
      end
      // only the tracked frame has its head cell, and it is counted once
      if (init_take) begin
        assume ((init_head == tracked) == mark_init);
      end
      // its copies finish after its count is taken, one done each
      if (done_valid && (done.head == tracked)) begin
        assume (live_q && (left_q != '0));
      end
`ifdef FV_BOUND
      // From its last copy on, releases drain and no count or copy arrives.
      // Copies that finish later queue behind it and cannot delay it.
      if (live_q && (left_q == '0)) begin
        assume (rel_ready && !init_valid && !done_valid);
      end
`endif
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (started_q && rst_n) begin
`ifdef FV_BOUND
      // released within a bound of its last copy
      assert (wait_q <= 6'(RELEASE_BOUND));
`else
      // released once, and only after its last copy
      if (rel_take && (rel.head == tracked)) begin
        assert (live_q && (left_q == '0));
      end
      // the count reaches zero exactly when its last copy is counted
      if (c_tracked) begin
        assert (u_dut.rel_push == (counted_q + u_dut.c_q.amount == count_q));
      end
`endif
    end
  end

endmodule
