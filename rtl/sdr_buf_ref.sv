// =============================================================================
// sdr_buf_ref.sv : multicast reference counts with merging read-modify-write
// =============================================================================

module sdr_buf_ref
  import sdr_pkg::*;
#(
    parameter int unsigned DONE_DEPTH = 8,
    parameter int unsigned REL_DEPTH = 4,
    localparam int unsigned COPY_W = $clog2(SDR_MAX_PORTS + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // count of a newly queued frame with several copies
    input  logic                          init_valid_i,
    output logic                          init_ready_o,
    input  logic         [SDR_CELL_W-1:0] init_head_i,
    input  logic         [    COPY_W-1:0] init_count_i,
    // last beat of one multicast copy read
    input  logic                          done_valid_i,
    output logic                          done_ready_o,
    input  sdr_release_t                  done_i,
    // frames whose count reached zero
    output logic                          rel_valid_o,
    input  logic                          rel_ready_i,
    output sdr_release_t                  rel_o
);

  localparam int unsigned REL_CNT_W = $clog2(REL_DEPTH + 1);

  typedef struct packed {
    logic init;
    sdr_release_t frame;
    // copies finished, or the copy count of an init
    logic [COPY_W-1:0] amount;
  } event_t;

  // ===========================================================================
  // Done FIFO
  // ===========================================================================

  logic fifo_valid;
  logic fifo_pop;
  sdr_release_t fifo_out;

  // unused FIFO status left open
  /* verilator lint_off PINCONNECTEMPTY */
  sdr_fifo #(
      .T    (sdr_release_t),
      .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (done_valid_i),
      .in_ready_o (done_ready_o),
      .in_data_i  (done_i),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_out),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Issue stage: merge events of one frame, read on even cycles
  // ===========================================================================

  // The RAM port alternates: reads on read cycles, the write of the event
  // computed one cycle earlier on the others.
  logic read_cycle_q;
  logic a_valid_q;
  event_t a_q;
  logic b_valid_q;
  event_t b_q;
  logic c_valid_q;
  event_t c_q;
  logic [COPY_W-1:0] c_rdata_q;
  logic [REL_CNT_W-1:0] rel_count;
  logic [COPY_W-1:0] ram_rdata;

  logic a_issue;
  logic merge;
  logic load_init;
  logic load_done;
  event_t a_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_cycle_q <= 1'b1;
    end else begin
      read_cycle_q <= !read_cycle_q;
    end
  end

  // room in the release FIFO for the event computed now and the one issued
  assign a_issue = a_valid_q && read_cycle_q && (rel_count <= REL_CNT_W'(REL_DEPTH - 2));
  assign init_ready_o = !a_valid_q || (read_cycle_q && (rel_count <= REL_CNT_W'(REL_DEPTH - 2)));
  assign load_init = init_valid_i && init_ready_o;
  assign merge = a_valid_q && !a_q.init && fifo_valid && (fifo_out.head == a_q.frame.head);
  assign load_done = !load_init && !merge && fifo_valid && (!a_valid_q || a_issue);
  assign fifo_pop = merge || load_done;

  always_comb begin
    a_next = a_q;
    if (merge) begin
      a_next.amount = a_q.amount + COPY_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else begin
      a_valid_q <= load_init || load_done || (a_valid_q && !a_issue);
      b_valid_q <= a_issue;
      c_valid_q <= b_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (load_init) begin
      a_q <= '{
          init: 1'b1,
          frame: '{head: init_head_i, tail: '0, ncells: '0},
          amount: init_count_i
      };
    end else if (load_done) begin
      a_q <= '{init: 1'b0, frame: fifo_out, amount: COPY_W'(1)};
    end else if (merge) begin
      a_q <= a_next;
    end
    if (a_issue) begin
      b_q <= a_next;
    end
    c_q <= b_q;
    c_rdata_q <= ram_rdata;
  end

  // ===========================================================================
  // Count RAM
  // ===========================================================================

  logic ram_req;
  logic ram_we;
  logic [SDR_CELL_W-1:0] ram_addr;
  logic [COPY_W-1:0] ram_wdata;

  logic w_valid_q;
  logic [SDR_CELL_W-1:0] w_head_q;
  logic [COPY_W-1:0] w_count_q;
  logic l_valid_q;
  logic [SDR_CELL_W-1:0] l_head_q;
  logic [COPY_W-1:0] l_count_q;

  assign ram_req = (a_issue && !a_q.init) || w_valid_q;
  assign ram_we = w_valid_q;
  assign ram_addr = w_valid_q ? w_head_q : a_q.frame.head;
  assign ram_wdata = w_count_q;

  sdr_ram_sp #(
      .WIDTH       (COPY_W),
      .DEPTH       (SDR_NUM_CELLS),
      .READ_LATENCY(1)
  ) u_count_ram (
      .clk    (clk),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Compute: new count, bypass, release at zero
  // ===========================================================================

  // A read issued two cycles ago missed the write made one cycle ago, so
  // that write is taken from L when it was for the same frame.
  logic [COPY_W-1:0] base;
  logic [COPY_W-1:0] count_new;
  logic bypass;
  logic rel_push;
  logic c_read;

  assign c_read = c_valid_q && !c_q.init;
  assign bypass = l_valid_q && (l_head_q == c_q.frame.head);
  assign base = c_q.init ? c_q.amount : (bypass ? l_count_q : c_rdata_q);
  assign count_new = c_q.init ? base : base - c_q.amount;
  assign rel_push = c_read && (count_new == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      l_valid_q <= 1'b0;
    end else begin
      w_valid_q <= c_valid_q;
      l_valid_q <= w_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (c_valid_q) begin
      w_head_q  <= c_q.frame.head;
      w_count_q <= count_new;
    end
    l_head_q  <= w_head_q;
    l_count_q <= w_count_q;
  end

  // unused FIFO status left open
  /* verilator lint_off PINCONNECTEMPTY */
  sdr_fifo #(
      .T    (sdr_release_t),
      .DEPTH(REL_DEPTH)
  ) u_rel_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (rel_push),
      .in_ready_o (),
      .in_data_i  (c_q.frame),
      .out_valid_o(rel_valid_o),
      .out_ready_i(rel_ready_i),
      .out_data_o (rel_o),
      .count_o    (rel_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // disable iff reads the reset as a condition, not as a synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  a_init_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_valid_i && !init_ready_o |=> init_valid_i && $stable(
      {init_head_i, init_count_i}
  ))
  else $error("sdr_buf_ref: init withdrawn or changed while stalled");
  a_init_count :
  assert property (@(posedge clk) disable iff (!rst_n) init_valid_i |-> init_count_i > COPY_W'(1))
  else $error("sdr_buf_ref: count init for a frame with fewer than two copies");
  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid_i && !done_ready_o |=> done_valid_i && $stable(
      done_i
  ))
  else $error("sdr_buf_ref: done event withdrawn while stalled");
  a_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_req |-> (ram_we ? !read_cycle_q : read_cycle_q))
  else $error("sdr_buf_ref: count RAM access off its cycle");
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) c_read |-> base >= c_q.amount)
  else $error("sdr_buf_ref: more copies finished than counted for frame %0d", c_q.frame.head);
  a_rel_room :
  assert property (@(posedge clk) disable iff (!rst_n) rel_push |-> rel_count != REL_CNT_W'(REL_DEPTH))
  else $error("sdr_buf_ref: release FIFO overflow");
  a_rel_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid_o && !rel_ready_i |=> rel_valid_o && $stable(
      rel_o
  ))
  else $error("sdr_buf_ref: release withdrawn");
  a_merge_bound :
  assert property (@(posedge clk) disable iff (!rst_n) merge |-> a_q.amount < COPY_W'(SDR_MAX_PORTS))
  else $error("sdr_buf_ref: more merged copies than ports");
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({ram_req, rel_push, fifo_pop}))
  else $error("sdr_buf_ref: unknown control");
  /* verilator lint_on SYNCASYNCNET */

  // Count model

  // Copies still out per frame, counted at the ports (chk_open) and as the
  // compute stage has seen them (chk_seen). Both exist in simulation only.
  int unsigned chk_open[int unsigned];
  int unsigned chk_seen[int unsigned];

  // The model is updated in order within the cycle.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_open.delete();
      chk_seen.delete();
    end else begin
      if (init_valid_i && init_ready_o) begin
        a_init_once :
        assert (!chk_open.exists(int'(init_head_i)))
        else $error("sdr_buf_ref: second count for frame %0d", init_head_i);
        chk_open[int'(init_head_i)] = int'(init_count_i);
      end

      // a done event needs a count above zero
      if (done_valid_i && done_ready_o) begin
        a_done_counted :
        assert (chk_open.exists(int'(done_i.head)) && (chk_open[int'(done_i.head)] != 0))
        else
          $error("sdr_buf_ref: copy of frame %0d finished with no copy outstanding", done_i.head);
        if (chk_open.exists(int'(done_i.head)) && (chk_open[int'(done_i.head)] != 0)) begin
          chk_open[int'(done_i.head)] -= 1;
        end
      end

      // the count read or bypassed is the count left by the events before
      if (c_valid_q && c_q.init) begin
        chk_seen[int'(c_q.frame.head)] = int'(c_q.amount);
      end
      if (c_read) begin
        a_count_read :
        assert (chk_seen.exists(
            int'(c_q.frame.head)
        ) && (chk_seen[int'(c_q.frame.head)] == int'(base)))
        else
          $error(
              "sdr_buf_ref: frame %0d read count %0d, expected %0d",
              c_q.frame.head,
              base,
              chk_seen.exists(
                  int'(c_q.frame.head)
              ) ? chk_seen[int'(c_q.frame.head)] : 0
          );
        if (chk_seen.exists(int'(c_q.frame.head))) begin
          chk_seen[int'(c_q.frame.head)] -= int'(c_q.amount);
        end
      end

      // a frame is released exactly when its last copy finished
      if (rel_push) begin
        a_release_at_zero :
        assert (chk_open.exists(int'(c_q.frame.head)) && (chk_open[int'(c_q.frame.head)] == 0))
        else $error("sdr_buf_ref: frame %0d released with copies outstanding", c_q.frame.head);
        chk_open.delete(int'(c_q.frame.head));
        chk_seen.delete(int'(c_q.frame.head));
      end
    end
  end
  /* verilator lint_on BLKSEQ */
`endif

  // ===========================================================================
  // Tracked frame
  // ===========================================================================

`ifndef SYNTHESIS
  // disable iff reads the reset as a condition, not as a synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  // The frame counted while none is tracked is followed to its release, and
  // its head is watched for a second release until the next count.
  logic trk_live_q;
  logic trk_gone_q;
  logic [SDR_CELL_W-1:0] trk_head_q;
  logic [COPY_W-1:0] trk_left_q;
  logic [COPY_W-1:0] trk_count_q;
  logic [COPY_W-1:0] trk_counted_q;
  logic trk_start;
  logic trk_done;
  logic trk_rel;
  logic trk_compute;

  assign trk_start = init_valid_i && init_ready_o && !trk_live_q;
  assign trk_done = done_valid_i && done_ready_o && trk_live_q && (done_i.head == trk_head_q);
  assign trk_rel = rel_valid_o && rel_ready_i && (rel_o.head == trk_head_q);
  assign trk_compute = c_read && trk_live_q && (c_q.frame.head == trk_head_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_live_q <= 1'b0;
      trk_gone_q <= 1'b0;
    end else if (trk_start) begin
      trk_live_q <= 1'b1;
      trk_gone_q <= 1'b0;
    end else if (trk_rel && trk_live_q) begin
      trk_live_q <= 1'b0;
      trk_gone_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (trk_start) begin
      trk_head_q    <= init_head_i;
      trk_left_q    <= init_count_i;
      trk_count_q   <= init_count_i;
      trk_counted_q <= '0;
    end else begin
      if (trk_done) begin
        trk_left_q <= trk_left_q - COPY_W'(1);
      end
      if (trk_compute) begin
        trk_counted_q <= trk_counted_q + c_q.amount;
      end
    end
  end

  a_trk_done_counted :
  assert property (@(posedge clk) disable iff (!rst_n) trk_done |-> trk_left_q != '0)
  else $error("sdr_buf_ref: tracked frame %0d finished a copy it does not have", trk_head_q);
  a_trk_release_last :
  assert property (@(posedge clk) disable iff (!rst_n) trk_rel && trk_live_q |-> trk_left_q == '0)
  else
    $error("sdr_buf_ref: tracked frame %0d released with %0d copies out", trk_head_q, trk_left_q);
  a_trk_zero_at_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_compute |-> rel_push == (trk_counted_q + c_q.amount == trk_count_q))
  else
    $error(
        "sdr_buf_ref: tracked frame %0d count at zero before or after its last copy", trk_head_q
    );
  a_trk_release_once :
  assert property (@(posedge clk) disable iff (!rst_n) trk_rel |-> !trk_gone_q)
  else $error("sdr_buf_ref: tracked frame %0d released twice", trk_head_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
