// =============================================================================
// sdr_buf_queue_fv.sv : tracked-frame proof harness for sdr_buf_queue
// =============================================================================

module sdr_buf_queue_fv
  import sdr_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  enable,
    input logic                  frm_valid,
    input logic [SDR_CELL_W-1:0] frm_head,
    input logic                  frm_queue,
    input logic                  deq_valid,
    input logic                  deq_queue,
    input logic                  deq_ctx,
    input logic [           1:0] eng_idle,
    input logic                  start_ready,
    input logic                  init_ready,
    input logic                  mark,
    input logic [SDR_CELL_W-1:0] tracked
);

  localparam int unsigned NENT = SDR_NUM_QENTRIES;
  localparam int unsigned DEPTH_W = SDR_QENTRY_W + 1;
  localparam int unsigned COPY_W = $clog2(SDR_MAX_PORTS + 1);
  localparam int unsigned NQ = 2;
  localparam int unsigned HEAD_BOUND = 4;

  // the proof's own package copy is cut down to a few entries and cells
  if ((NENT > 8) || (SDR_NUM_CELLS > 8)) begin : g_size
    $error("sdr_buf_queue_fv: package not reduced, %0d entries", NENT);
  end

  // one port, two classes, two contexts
  function automatic sdr_cfg_t small_cfg();
    sdr_cfg_t cfg = SDR_CFG_BACKBONE;
    cfg.num_ports = 1;
    cfg.num_mac_ports = 1;
    cfg.num_queues = NQ;
    cfg.num_ctx = 2;
    return cfg;
  endfunction

  sdr_verdict_t frm;
  sdr_deq_t deq;
  logic frm_ready;
  logic deq_ready;
  logic [NQ-1:0] hoq_valid;
  logic [1:0] ctx_idle;
  logic start_valid;
  sdr_rd_start_t start;

  always_comb begin
    frm          = '0;
    frm.head     = frm_head;
    frm.cls      = SDR_CLASS_W'(frm_queue);
    frm.dst_mask = SDR_MAX_PORTS'(1);
    deq          = '0;
    deq.queue    = SDR_QUEUE_W'(deq_queue);
    deq.ctx      = SDR_CTX_W'(deq_ctx);
  end

  /* verilator lint_off PINCONNECTEMPTY */
  sdr_buf_queue #(
      .CFG(small_cfg())
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable_i     (enable),
      .frm_valid_i  (frm_valid),
      .frm_ready_o  (frm_ready),
      .frm_i        (frm),
      .frm_copies_i (COPY_W'(1)),
      .init_valid_o (),
      .init_ready_i (init_ready),
      .init_head_o  (),
      .init_count_o (),
      .hoq_valid_o  (hoq_valid),
      .hoq_o        (),
      .deq_valid_i  (deq_valid),
      .deq_ready_o  (deq_ready),
      .deq_i        (deq),
      .ctx_idle_o   (ctx_idle),
      .eng_idle_i   (eng_idle),
      .start_valid_o(start_valid),
      .start_ready_i(start_ready),
      .start_o      (start),
      .qe_free_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic started_q;
  logic frm_wait_q;
  logic deq_wait_q;
  logic [SDR_CELL_W-1:0] frm_head_q;
  logic frm_queue_q;
  logic deq_queue_q;
  logic deq_ctx_q;
  logic [SDR_CELL_W-1:0] tracked_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q   <= 1'b1;
    frm_wait_q  <= rst_n && frm_valid && !frm_ready;
    deq_wait_q  <= rst_n && deq_valid && !deq_ready;
    frm_head_q  <= frm_head;
    frm_queue_q <= frm_queue;
    deq_queue_q <= deq_queue;
    deq_ctx_q   <= deq_ctx;
    tracked_q   <= tracked;
  end

  logic frm_take;
  logic mark_take;
  logic tok_enq_q;
  logic tok_queued_q;
  logic gone_q;

  assign frm_take  = frm_valid && frm_ready;
  assign mark_take = frm_take && mark && !tok_enq_q && !tok_queued_q && !gone_q;

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (tracked == tracked_q);
    end
    if (started_q && rst_n) begin
      // the scheduler dequeues only a valid head for an idle context
      if (deq_valid) begin
        assume (hoq_valid[deq_queue] && ctx_idle[deq_ctx]);
      end
      // offers wait unchanged until taken
      if (frm_wait_q) begin
        assume (frm_valid && (frm_head == frm_head_q) && (frm_queue == frm_queue_q));
      end
      if (deq_wait_q) begin
        assume (deq_valid && (deq_queue == deq_queue_q) && (deq_ctx == deq_ctx_q));
      end
      // every other frame has a head cell other than the tracked one
      if (frm_take) begin
        assume ((frm_head == tracked) == mark_take);
      end
    end
  end

  // ===========================================================================
  // Tracked frame
  // ===========================================================================

  logic e_fire;
  logic d0_valid;
  logic d0_queue;
  logic e_queue;
  logic [SDR_CELL_W-1:0] d0_head;
  logic [SDR_CELL_W-1:0] e_head;
  logic tok_queue_q;
  logic [DEPTH_W-1:0] ahead_q;
  logic tok_out;

  assign e_fire   = u_dut.e_fire;
  assign e_queue  = u_dut.e_queue_q;
  assign e_head   = u_dut.e_vd_q.head;
  assign d0_valid = u_dut.d0_valid_q;
  assign d0_queue = u_dut.d0_queue_q;
  assign d0_head  = u_dut.start_in.head;
  assign tok_out  = d0_valid && tok_queued_q && (d0_queue == tok_queue_q) && (ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_enq_q    <= 1'b0;
      tok_queued_q <= 1'b0;
      gone_q       <= 1'b0;
      tok_queue_q  <= 1'b0;
      ahead_q      <= '0;
    end else begin
      if (mark_take) begin
        tok_enq_q <= 1'b1;
      end
      if (e_fire && tok_enq_q) begin
        tok_enq_q    <= 1'b0;
        tok_queued_q <= 1'b1;
        tok_queue_q  <= e_queue;
        ahead_q      <= u_dut.depth_q[e_queue];
      end
      if (tok_out) begin
        tok_queued_q <= 1'b0;
        gone_q       <= 1'b1;
      end else if (d0_valid && tok_queued_q && (d0_queue == tok_queue_q)) begin
        ahead_q <= ahead_q - DEPTH_W'(1);
      end
    end
  end

  // cycles the tracked frame has waited at the head without a head record
  logic [2:0] head_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_wait_q <= '0;
    end else if (tok_queued_q && (ahead_q == '0) && !hoq_valid[tok_queue_q]) begin
      head_wait_q <= head_wait_q + 3'd1;
    end else begin
      head_wait_q <= '0;
    end
  end

  // ===========================================================================
  // Entries in use
  // ===========================================================================

  // An entry is in use from its take by an enqueue to its return by the
  // dequeue that pops it. The sdr_buf_qfree proof shows what the free-entry
  // cache does with this set, and it is assumed here.
  logic [SDR_QENTRY_W-1:0] ent;
  logic [SDR_QENTRY_W-1:0] d0_entry;
  logic [SDR_QENTRY_W-1:0] tail_entry;
  logic [NENT-1:0] used_q;
  logic [DEPTH_W+1:0] used_count;
  logic free_slot;
  logic free_req;
  logic free_we;
  logic [SDR_QENTRY_W-1:0] free_addr;
  logic deq_accept_q;

  assign ent        = u_dut.ent;
  assign d0_entry   = u_dut.head_entry_q[d0_queue];
  assign tail_entry = u_dut.tail_entry_q[e_queue];
  assign free_slot  = u_dut.free_slot;
  assign free_req   = u_dut.free_req;
  assign free_we    = u_dut.free_we;
  assign free_addr  = u_dut.free_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q       <= '0;
      deq_accept_q <= 1'b0;
    end else begin
      for (int index = 0; index < NENT; index++) begin
        if (e_fire && (32'(ent) == index)) begin
          used_q[index] <= 1'b1;
        end else if (d0_valid && (32'(d0_entry) == index)) begin
          used_q[index] <= 1'b0;
        end
      end
      deq_accept_q <= deq_valid && deq_ready;
    end
  end

  always_comb begin
    used_count = '0;
    for (int index = 0; index < NENT; index++) begin
      used_count = used_count + (DEPTH_W + 2)'(used_q[index]);
    end
  end

  // guarantees of the sdr_buf_qfree proof
  always_comb begin
    if (started_q && rst_n) begin
      if (e_fire) begin
        assume ((32'(ent) < NENT) && !used_q[ent]);
      end
      if (free_req) begin
        assume (free_slot);
      end
      if (free_req && free_we) begin
        assume ((32'(free_addr) < NENT) && !used_q[free_addr]);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [DEPTH_W+1:0] used_entries;

  assign used_entries = (DEPTH_W + 2)'(u_dut.depth_q[0]) + (DEPTH_W + 2)'(u_dut.depth_q[1]);

  always_comb begin
    if (started_q && rst_n) begin
      // queued once, in the queue of its class
      if (e_fire) begin
        assert ((e_head == tracked) == tok_enq_q);
      end
      // still queued behind fewer frames than its queue holds
      if (tok_queued_q) begin
        assert (ahead_q < u_dut.depth_q[tok_queue_q]);
      end
      // dequeued once, after every frame queued before it
      if (tok_out) begin
        assert (d0_head == tracked);
      end
      if (d0_valid && !tok_out) begin
        assert (d0_head != tracked);
      end
      // at the head, its record is valid within a bound
      assert (head_wait_q <= 3'(HEAD_BOUND));
      // what the sdr_buf_qfree proof assumes of its user
      if (d0_valid) begin
        assert ((32'(d0_entry) < NENT) && used_q[d0_entry]);
        assert (deq_accept_q);
      end
      if (e_fire && !u_dut.e_empty) begin
        assert ((32'(tail_entry) < NENT) && used_q[tail_entry]);
      end
      if (d0_valid || (e_fire && !u_dut.e_empty)) begin
        assert (!free_slot);
      end
      if (e_fire) begin
        assert (u_dut.e_valid_q && !d0_valid);
      end
      // entries in the queues are the entries in use
      assert (used_entries == used_count);
    end
  end

endmodule
