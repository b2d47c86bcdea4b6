// =============================================================================
// sdr_buf_queue.sv : queue entries, queue heads and frame metadata
// =============================================================================

module sdr_buf_queue
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned NQ = CFG.num_queues,
    localparam int unsigned NCTX = CFG.num_ctx,
    localparam int unsigned COPY_W = $clog2(SDR_MAX_PORTS + 1)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           enable_i,
    // decided frames, dst_mask holding the admitted ports
    input  logic                           frm_valid_i,
    output logic                           frm_ready_o,
    input  sdr_verdict_t                   frm_i,
    input  logic          [    COPY_W-1:0] frm_copies_i,
    // reference count of a frame with several copies
    output logic                           init_valid_o,
    input  logic                           init_ready_i,
    output logic          [SDR_CELL_W-1:0] init_head_o,
    output logic          [    COPY_W-1:0] init_count_o,
    // head of queue for the scheduler
    output logic          [        NQ-1:0] hoq_valid_o,
    output sdr_hoq_t      [        NQ-1:0] hoq_o,
    // dequeue and read start
    input  logic                           deq_valid_i,
    output logic                           deq_ready_o,
    input  sdr_deq_t                       deq_i,
    output logic          [      NCTX-1:0] ctx_idle_o,
    input  logic          [      NCTX-1:0] eng_idle_i,
    output logic                           start_valid_o,
    input  logic                           start_ready_i,
    output sdr_rd_start_t                  start_o,
    // a queue entry went back to the free entries
    output logic                           qe_free_o
);

  localparam int unsigned QE_W = SDR_QENTRY_W;
  localparam int unsigned DEPTH_W = SDR_QENTRY_W + 1;
  // queue and context numbers narrowed to the build
  localparam int unsigned QIDX_W = $clog2(NQ);
  localparam int unsigned CIDX_W = $clog2(NCTX);
  localparam int unsigned START_DEPTH = 4;
  localparam int unsigned START_CNT_W = $clog2(START_DEPTH + 1);

  typedef struct packed {
    logic [SDR_CELL_W-1:0] tail;
    logic [SDR_NCELL_W-1:0] ncells;
    logic multi;
    logic [SDR_CLASS_W-1:0] cls;
    sdr_meta_t meta;
  } meta_rec_t;

  typedef struct packed {
    logic [SDR_CELL_W-1:0] head;
    meta_rec_t rec;
  } head_rec_t;

  localparam int unsigned META_W = $bits(meta_rec_t);
  localparam int unsigned HC_W = $bits(head_rec_t);
  // head cache columns that stay within the flop RAM size
  localparam int unsigned HC_TILE_W = 4096 / NQ;
  localparam int unsigned HC_TILES = (HC_W + HC_TILE_W - 1) / HC_TILE_W;

  logic [QIDX_W-1:0] deq_queue;
  logic [CIDX_W-1:0] deq_ctx;
  logic [CIDX_W-1:0] start_ctx;

  assign deq_queue = QIDX_W'(deq_i.queue);
  assign deq_ctx   = CIDX_W'(deq_i.ctx);
  assign start_ctx = CIDX_W'(start_o.ctx);

  function automatic logic [NP-1:0] lowest(input logic [NP-1:0] mask);
    return mask & (~mask + NP'(1));
  endfunction

  function automatic logic [SDR_PORT_W-1:0] index_of(input logic [NP-1:0] onehot);
    logic [SDR_PORT_W-1:0] idx;
    idx = '0;
    for (int i = 0; i < NP; i++) begin
      if (onehot[i]) begin
        idx = idx | SDR_PORT_W'(i);
      end
    end
    return idx;
  endfunction

  // ===========================================================================
  // Queue state
  // ===========================================================================

  logic [NQ-1:0][QE_W-1:0] head_entry_q;
  logic [NQ-1:0][QE_W-1:0] tail_entry_q;
  logic [NQ-1:0][DEPTH_W-1:0] depth_q;
  logic [NQ-1:0] empty_q;
  logic [NQ-1:0] hc_valid_q;
  sdr_hoq_t [NQ-1:0] hoq_q;

  assign hoq_valid_o = hc_valid_q;
  assign hoq_o = hoq_q;

  // ===========================================================================
  // RAMs
  // ===========================================================================

  logic next_req;
  logic next_we;
  logic [QE_W-1:0] next_addr;
  logic [QE_W-1:0] next_wdata;
  logic [QE_W-1:0] next_rdata;

  logic frame_req;
  logic frame_we;
  logic [QE_W-1:0] frame_addr;
  logic [SDR_CELL_W-1:0] frame_wdata;
  logic [SDR_CELL_W-1:0] frame_rdata;

  logic meta_req;
  logic meta_we;
  logic [SDR_CELL_W-1:0] meta_addr;
  meta_rec_t meta_wdata;
  meta_rec_t meta_rdata;

  sdr_ram_sp #(
      .WIDTH       (QE_W),
      .DEPTH       (SDR_NUM_QENTRIES),
      .READ_LATENCY(1)
  ) u_next_ram (
      .clk    (clk),
      .req_i  (next_req),
      .we_i   (next_we),
      .addr_i (next_addr),
      .wdata_i(next_wdata),
      .rdata_o(next_rdata)
  );

  sdr_ram_sp #(
      .WIDTH       (SDR_CELL_W),
      .DEPTH       (SDR_NUM_QENTRIES),
      .READ_LATENCY(1)
  ) u_frame_ram (
      .clk    (clk),
      .req_i  (frame_req),
      .we_i   (frame_we),
      .addr_i (frame_addr),
      .wdata_i(frame_wdata),
      .rdata_o(frame_rdata)
  );

  sdr_ram_sp #(
      .WIDTH       (META_W),
      .DEPTH       (SDR_NUM_CELLS),
      .READ_LATENCY(1)
  ) u_meta_ram (
      .clk    (clk),
      .req_i  (meta_req),
      .we_i   (meta_we),
      .addr_i (meta_addr),
      .wdata_i(meta_wdata),
      .rdata_o(meta_rdata)
  );

  // head cache, one record per queue in flop RAM columns
  logic hc_we;
  logic [QIDX_W-1:0] hc_waddr;
  head_rec_t hc_wdata;
  logic hc_re;
  head_rec_t hc_rdata;
  logic [HC_TILES*HC_TILE_W-1:0] hc_wdata_pad;
  // verilator lint_off UNUSEDSIGNAL
  // the last column is padded past the record
  logic [HC_TILES*HC_TILE_W-1:0] hc_rdata_pad;
  // verilator lint_on UNUSEDSIGNAL

  assign hc_wdata_pad = (HC_TILES * HC_TILE_W)'(hc_wdata);
  assign hc_rdata = hc_rdata_pad[HC_W-1:0];

  for (genvar t = 0; t < HC_TILES; t++) begin : g_hc
    sdr_ram_1r1w #(
        .WIDTH(HC_TILE_W),
        .DEPTH(NQ)
    ) u_hc_ram (
        .clk    (clk),
        .we_i   (hc_we),
        .waddr_i(hc_waddr),
        .wdata_i(hc_wdata_pad[t*HC_TILE_W+:HC_TILE_W]),
        .re_i   (hc_re),
        .raddr_i(deq_queue),
        .rdata_o(hc_rdata_pad[t*HC_TILE_W+:HC_TILE_W])
    );
  end

  // ===========================================================================
  // Free entries
  // ===========================================================================

  logic ent_valid;
  logic [QE_W-1:0] ent;
  logic ent_take;
  logic ret_room;
  logic free_slot;
  logic free_req;
  logic free_we;
  logic [QE_W-1:0] free_addr;
  logic [QE_W-1:0] free_wdata;
  logic [DEPTH_W-1:0] free_count;

  logic d0_valid_q;
  logic [QIDX_W-1:0] d0_queue_q;
  logic [SDR_CTX_W-1:0] d0_ctx_q;
  logic d0_discard_q;
  logic e_valid_q;

  // Free-list work gets the next RAM only when neither a dequeue nor a ready
  // enqueue could use it. An enqueue waiting for an entry leaves it free.
  assign free_slot = !d0_valid_q && !(e_valid_q && ent_valid);

  sdr_buf_qfree u_free (
      .clk         (clk),
      .rst_n       (rst_n),
      .ent_valid_o (ent_valid),
      .ent_o       (ent),
      .ent_take_i  (ent_take),
      .enq_busy_i  (e_valid_q),
      .ret_valid_i (d0_valid_q),
      .ret_i       (head_entry_q[d0_queue_q]),
      .ret_room_o  (ret_room),
      .slot_i      (free_slot),
      .ram_req_o   (free_req),
      .ram_we_o    (free_we),
      .ram_addr_o  (free_addr),
      .ram_wdata_o (free_wdata),
      .ram_rdata_i (next_rdata),
      .free_count_o(free_count)
  );

  assign qe_free_o = d0_valid_q;

  // ===========================================================================
  // Enqueue: one copy per cycle
  // ===========================================================================

  logic e_first_q;
  logic e_init_sent_q;
  // verilator lint_off UNUSEDSIGNAL
  // drop and the port mask are used when the frame is taken
  sdr_verdict_t e_vd_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [COPY_W-1:0] e_copies_q;
  logic [NP-1:0] e_rem_q;
  logic [NP-1:0] e_sel_q;
  logic [QIDX_W-1:0] e_queue_q;

  logic e_multi;
  logic e_last;
  logic e_empty;
  logic e_fire;
  logic e_init_wait;
  logic frm_take;
  logic [NP-1:0] e_rem_next;
  logic [NP-1:0] e_sel_next;
  logic [NP-1:0] frm_sel;
  meta_rec_t e_rec;

  logic f1_valid_q;
  logic f2_valid_q;
  logic f3_valid_q;

  assign e_multi = (e_copies_q > COPY_W'(1));
  assign e_rem_next = e_rem_q & ~e_sel_q;
  assign e_sel_next = lowest(e_rem_next);
  assign e_last = (e_rem_next == '0);
  assign e_empty = empty_q[e_queue_q];
  assign frm_sel = lowest(frm_i.dst_mask[NP-1:0]);

  assign e_rec = '{
          tail: e_vd_q.tail,
          ncells: e_vd_q.ncells,
          multi: e_multi,
          cls: e_vd_q.cls,
          meta: e_vd_q.meta
      };

  // The count of a frame with several copies enters the reference count
  // engine no later than the cycle its first copy is queued. No copy can be
  // read, let alone finish, before it is queued, and the engine handles its
  // events in order with a bypass of the write in flight, so every done
  // event of the frame finds the full count and none can release it early.
  assign init_valid_o = e_valid_q && e_first_q && e_multi && !e_init_sent_q;
  assign init_head_o = e_vd_q.head;
  assign init_count_o = e_copies_q;
  assign e_init_wait = init_valid_o && !init_ready_i;

  // Dequeue reads own the RAM cycles they need, so an enqueue waits for any
  // RAM or head cache write that a dequeue in flight is about to use.
  assign e_fire = e_valid_q && ent_valid && !d0_valid_q && !f1_valid_q && !(e_first_q && f2_valid_q)
      && !(e_empty && f3_valid_q) && !e_init_wait;
  assign ent_take = e_fire;

  assign frm_take = frm_valid_i && frm_ready_o;
  assign frm_ready_o = enable_i && (!e_valid_q || (e_fire && e_last));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_valid_q     <= 1'b0;
      e_first_q     <= 1'b0;
      e_init_sent_q <= 1'b0;
      e_rem_q       <= '0;
      e_sel_q       <= '0;
    end else if (frm_take) begin
      e_valid_q     <= 1'b1;
      e_first_q     <= 1'b1;
      e_init_sent_q <= 1'b0;
      e_rem_q       <= frm_i.dst_mask[NP-1:0];
      e_sel_q       <= frm_sel;
    end else begin
      if (e_fire) begin
        e_valid_q <= !e_last;
        e_first_q <= 1'b0;
        e_rem_q   <= e_rem_next;
        e_sel_q   <= e_sel_next;
      end
      if (init_valid_o && init_ready_i) begin
        e_init_sent_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (frm_take) begin
      e_vd_q     <= frm_i;
      e_copies_q <= frm_copies_i;
      e_queue_q  <= QIDX_W'(sdr_queue_of(index_of(frm_sel), frm_i.cls));
    end else if (e_fire) begin
      e_queue_q <= QIDX_W'(sdr_queue_of(index_of(e_sel_next), e_vd_q.cls));
    end
  end

  // ===========================================================================
  // Dequeue and head refill
  // ===========================================================================

  // D0 pops the head and starts the refill. F1 reads the next entry's frame,
  // F2 that frame's metadata, and F3 writes the new head record.
  logic deq_accept;
  logic [START_CNT_W-1:0] start_count;
  logic [DEPTH_W-1:0] d0_depth;
  logic d0_more;
  logic [QIDX_W-1:0] f1_queue_q;
  logic [QIDX_W-1:0] f2_queue_q;
  logic [QIDX_W-1:0] f3_queue_q;
  logic [SDR_CELL_W-1:0] f3_cell_q;
  logic [NCTX-1:0] pending_q;

  assign deq_ready_o = enable_i && (start_count <= START_CNT_W'(START_DEPTH - 2)) && ret_room;
  assign deq_accept = deq_valid_i && deq_ready_o;
  assign hc_re = deq_valid_i;
  assign d0_depth = depth_q[d0_queue_q];
  assign d0_more = (d0_depth != DEPTH_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d0_valid_q <= 1'b0;
      f1_valid_q <= 1'b0;
      f2_valid_q <= 1'b0;
      f3_valid_q <= 1'b0;
    end else begin
      d0_valid_q <= deq_accept;
      f1_valid_q <= d0_valid_q && d0_more;
      f2_valid_q <= f1_valid_q;
      f3_valid_q <= f2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (deq_accept) begin
      d0_queue_q <= deq_queue;
      d0_ctx_q   <= deq_i.ctx;
      d0_discard_q <= deq_i.discard;
    end
    f1_queue_q <= d0_queue_q;
    f2_queue_q <= f1_queue_q;
    f3_queue_q <= f2_queue_q;
    f3_cell_q  <= frame_rdata;
  end

  // ===========================================================================
  // RAM ports
  // ===========================================================================

  always_comb begin
    next_req   = 1'b0;
    next_we    = 1'b0;
    next_addr  = free_addr;
    next_wdata = free_wdata;
    if (d0_valid_q) begin
      next_req  = 1'b1;
      next_addr = head_entry_q[d0_queue_q];
    end else if (e_fire && !e_empty) begin
      next_req   = 1'b1;
      next_we    = 1'b1;
      next_addr  = tail_entry_q[e_queue_q];
      next_wdata = ent;
    end else begin
      next_req = free_req;
      next_we  = free_we;
    end
  end

  always_comb begin
    frame_req   = f1_valid_q || e_fire;
    frame_we    = !f1_valid_q;
    frame_addr  = f1_valid_q ? next_rdata : ent;
    frame_wdata = e_vd_q.head;
  end

  always_comb begin
    meta_req   = f2_valid_q || (e_fire && e_first_q);
    meta_we    = !f2_valid_q;
    meta_addr  = f2_valid_q ? frame_rdata : e_vd_q.head;
    meta_wdata = e_rec;
  end

  always_comb begin
    hc_we = f3_valid_q || (e_fire && e_empty);
    if (f3_valid_q) begin
      hc_waddr = f3_queue_q;
      hc_wdata = '{head: f3_cell_q, rec: meta_rdata};
    end else begin
      hc_waddr = e_queue_q;
      hc_wdata = '{head: e_vd_q.head, rec: e_rec};
    end
  end

  // ===========================================================================
  // Queue state updates
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth_q    <= '0;
      empty_q    <= '1;
      hc_valid_q <= '0;
      hoq_q      <= '0;
    end else begin
      if (e_fire) begin
        depth_q[e_queue_q] <= depth_q[e_queue_q] + DEPTH_W'(1);
        empty_q[e_queue_q] <= 1'b0;
      end else if (d0_valid_q) begin
        depth_q[d0_queue_q] <= d0_depth - DEPTH_W'(1);
        empty_q[d0_queue_q] <= !d0_more;
      end
      if (deq_accept) begin
        hc_valid_q[deq_queue] <= 1'b0;
      end
      if (hc_we) begin
        hc_valid_q[hc_waddr] <= 1'b1;
        hoq_q[hc_waddr] <= '{
            len: hc_wdata.rec.meta.len,
            vlan_tagged: hc_wdata.rec.meta.edit.vlan_tagged,
            rtag_push: hc_wdata.rec.meta.edit.rtag_push,
            rtag_pop: hc_wdata.rec.meta.edit.rtag_pop
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (e_fire) begin
      tail_entry_q[e_queue_q] <= ent;
      if (e_empty) begin
        head_entry_q[e_queue_q] <= ent;
      end
    end
    if (f1_valid_q) begin
      head_entry_q[f1_queue_q] <= next_rdata;
    end
  end

  // ===========================================================================
  // Read starts and context status
  // ===========================================================================

  sdr_rd_start_t start_in;

  assign start_in = '{
          ctx: d0_ctx_q,
          head: hc_rdata.head,
          tail: hc_rdata.rec.tail,
          ncells: hc_rdata.rec.ncells,
          multi: hc_rdata.rec.multi,
          cls: hc_rdata.rec.cls,
          discard: d0_discard_q,
          meta: hc_rdata.rec.meta
      };

  // unused FIFO status left open
  /* verilator lint_off PINCONNECTEMPTY */
  sdr_fifo #(
      .T    (sdr_rd_start_t),
      .DEPTH(START_DEPTH)
  ) u_start_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (d0_valid_q),
      .in_ready_o (),
      .in_data_i  (start_in),
      .out_valid_o(start_valid_o),
      .out_ready_i(start_ready_i),
      .out_data_o (start_o),
      .count_o    (start_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      if (start_valid_o && start_ready_i) begin
        pending_q[start_ctx] <= 1'b0;
      end
      if (deq_accept) begin
        pending_q[deq_ctx] <= 1'b1;
      end
    end
  end

  assign ctx_idle_o = eng_idle_i & ~pending_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // disable iff reads the reset as a condition, not as a synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  // queues whose head record is being fetched after a dequeue
  logic [NQ-1:0] refill_q;
  logic [DEPTH_W+7:0] depth_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_q <= '0;
    end else begin
      if (deq_accept) begin
        refill_q[deq_queue] <= 1'b1;
      end
      if (d0_valid_q && !d0_more) begin
        refill_q[d0_queue_q] <= 1'b0;
      end
      if (f3_valid_q) begin
        refill_q[f3_queue_q] <= 1'b0;
      end
    end
  end

  always_comb begin
    depth_sum = '0;
    for (int q = 0; q < NQ; q++) begin
      depth_sum = depth_sum + (DEPTH_W + 8)'(depth_q[q]);
    end
  end

  for (genvar q = 0; q < NQ; q++) begin : g_queue_check
    a_empty_flag :
    assert property (@(posedge clk) disable iff (!rst_n) empty_q[q] == (depth_q[q] == '0))
    else $error("sdr_buf_queue: queue %0d empty flag and depth disagree", q);
    a_head_nonempty :
    assert property (@(posedge clk) disable iff (!rst_n) hc_valid_q[q] |-> !empty_q[q])
    else $error("sdr_buf_queue: queue %0d head valid while empty", q);
    a_head_or_refill :
    assert property (@(posedge clk) disable iff (!rst_n)
        !empty_q[q] |-> (hc_valid_q[q] != refill_q[q]))
    else $error("sdr_buf_queue: queue %0d has entries but no head and no refill", q);
    a_empty_no_refill :
    assert property (@(posedge clk) disable iff (!rst_n) empty_q[q] |-> !refill_q[q] && !hc_valid_q[q])
    else $error("sdr_buf_queue: queue %0d empty with a head or a refill", q);
  end

  a_entries_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      depth_sum + (DEPTH_W + 8)'(free_count) == (DEPTH_W + 8)'(SDR_NUM_QENTRIES))
  else $error("sdr_buf_queue: queued plus free entries differ from %0d", SDR_NUM_QENTRIES);

  // dequeue handshake and its preconditions
  a_deq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid_i && !deq_ready_o |=> deq_valid_i && $stable(
      deq_i
  ))
  else $error("sdr_buf_queue: dequeue withdrawn or changed while stalled");
  a_deq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(deq_valid_i))
  else $error("sdr_buf_queue: unknown dequeue valid");
  a_deq_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid_i |-> (int'(deq_i.queue) < NQ) && hc_valid_q[deq_queue])
  else $error("sdr_buf_queue: dequeue of a queue without a head");
  a_deq_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid_i |-> (int'(deq_i.ctx) < NCTX) && ctx_idle_o[deq_ctx])
  else $error("sdr_buf_queue: dequeue for a busy context");
  a_deq_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid_i |-> deq_i.queue[SDR_QUEUE_W-1:SDR_CLASS_W] == SDR_PORT_W'(deq_i.ctx >> 1))
  else $error("sdr_buf_queue: dequeue for a context of another port");
  a_deq_hoq_low :
  assert property (@(posedge clk) disable iff (!rst_n) deq_accept |=> !hc_valid_q[$past(deq_queue)])
  else $error("sdr_buf_queue: head still valid after its dequeue");
  a_deq_ctx_low :
  assert property (@(posedge clk) disable iff (!rst_n) deq_accept |=> !ctx_idle_o[$past(deq_ctx)])
  else $error("sdr_buf_queue: context idle after its dequeue");

  // start, init and frame handshakes
  a_start_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid_o && !start_ready_i |=> start_valid_o && $stable(
      start_o
  ))
  else $error("sdr_buf_queue: read start withdrawn");
  a_start_room :
  assert property (@(posedge clk) disable iff (!rst_n) d0_valid_q |-> start_count != START_CNT_W'(START_DEPTH))
  else $error("sdr_buf_queue: read start FIFO overflow");
  a_start_pending :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid_o |-> pending_q[start_ctx])
  else $error("sdr_buf_queue: read start for a context without a dequeue");
  a_init_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_valid_o && !init_ready_i |=> init_valid_o && $stable(
      {init_head_o, init_count_o}
  ))
  else $error("sdr_buf_queue: reference count init withdrawn");
  a_frm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      frm_valid_i && !frm_ready_o |=> frm_valid_i && $stable(
      frm_i
  ))
  else $error("sdr_buf_queue: decided frame withdrawn");
  a_frm_copies :
  assert property (@(posedge clk) disable iff (!rst_n) frm_take |-> frm_i.dst_mask[NP-1:0] != '0)
  else $error("sdr_buf_queue: decided frame without an admitted port");
  a_init_before_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      e_fire && e_first_q && e_multi |-> e_init_sent_q || init_ready_i)
  else $error("sdr_buf_queue: copy queued before its reference count");

  // RAM port sharing
  a_next_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {d0_valid_q, e_fire && !e_empty, free_req}
  ))
  else $error("sdr_buf_queue: next RAM claimed twice");
  a_frame_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(f1_valid_q && e_fire))
  else $error("sdr_buf_queue: frame RAM claimed twice");
  a_meta_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(f2_valid_q && e_fire && e_first_q))
  else $error("sdr_buf_queue: metadata RAM claimed twice");
  a_hc_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(f3_valid_q && e_fire && e_empty))
  else $error("sdr_buf_queue: head cache written twice");
  a_hc_write_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) hc_we |-> !hc_valid_q[hc_waddr])
  else $error("sdr_buf_queue: head record written over a valid head");
  a_hc_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid_i && hc_we |-> hc_waddr != deq_queue)
  else $error("sdr_buf_queue: head record read while written");
  a_enq_refill :
  assert property (@(posedge clk) disable iff (!rst_n) e_fire && e_empty |-> !refill_q[e_queue_q])
  else $error("sdr_buf_queue: enqueue to an empty queue during a refill");
  a_depth_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      e_fire |-> depth_q[e_queue_q] < DEPTH_W'(SDR_NUM_QENTRIES))
  else $error("sdr_buf_queue: queue depth overflow");
  a_enq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {e_fire, d0_valid_q, f1_valid_q}
  ))
  else $error("sdr_buf_queue: unknown enqueue or dequeue control");

  // Each copy once, in order

  logic [NP-1:0] chk_enq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_enq_q <= '0;
    end else if (frm_take) begin
      chk_enq_q <= '0;
    end else if (e_fire) begin
      chk_enq_q <= chk_enq_q | e_sel_q;
    end
  end

  a_enq_queue :
  assert property (@(posedge clk) disable iff (!rst_n) e_fire |-> $onehot(
      e_sel_q
  ) && ((e_sel_q & chk_enq_q) == '0) && (32'(e_queue_q) == 32'(sdr_queue_of(
      index_of(e_sel_q), e_vd_q.cls
  ))))
  else $error("sdr_buf_queue: copy queued twice for one port or into another queue");
  a_enq_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      e_fire && e_last |-> (chk_enq_q | e_sel_q) == e_vd_q.dst_mask[NP-1:0])
  else $error("sdr_buf_queue: frame left enqueue without a copy for every admitted port");
  /* verilator lint_on SYNCASYNCNET */

  // Shadow of every queue and of the entries in use. The head cells in queue
  // order are held by no flop, so this model exists in simulation only.
  logic [SDR_CELL_W-1:0] chk_order[NQ][$];
  logic chk_entry_used[int unsigned];

  // The model is updated in order within the cycle.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NQ; q++) begin
        chk_order[q].delete();
      end
      chk_entry_used.delete();
    end else begin
      // dequeue pops the head, which the read start carries
      if (d0_valid_q) begin
        a_deq_order :
        assert ((chk_order[d0_queue_q].size() != 0) && (chk_order[d0_queue_q][0] == start_in.head))
        else
          $error(
              "sdr_buf_queue: queue %0d gave cell %0d out of order or from nothing",
              d0_queue_q,
              start_in.head
          );
        if (chk_order[d0_queue_q].size() != 0) begin
          void'(chk_order[d0_queue_q].pop_front());
        end
        a_entry_read_once :
        assert (chk_entry_used.exists(int'(head_entry_q[d0_queue_q])))
        else $error("sdr_buf_queue: entry %0d dequeued while free", head_entry_q[d0_queue_q]);
        chk_entry_used.delete(int'(head_entry_q[d0_queue_q]));
      end
      if (e_fire) begin
        a_entry_free :
        assert (!chk_entry_used.exists(int'(ent)))
        else $error("sdr_buf_queue: entry %0d taken while in use", ent);
        chk_entry_used[int'(ent)] = 1'b1;
        chk_order[e_queue_q].push_back(e_vd_q.head);
      end
      for (int q = 0; q < NQ; q++) begin
        a_order_depth :
        assert (32'(chk_order[q].size()) == 32'(depth_q[q]) + 32'(e_fire && (e_queue_q == QIDX_W'(q)))
                - 32'(d0_valid_q && (d0_queue_q == QIDX_W'(q))))
        else
          $error(
              "sdr_buf_queue: queue %0d depth %0d, model %0d", q, depth_q[q], chk_order[q].size()
          );
      end
    end
  end
  /* verilator lint_on BLKSEQ */
`endif

  // ===========================================================================
  // Tracked copy
  // ===========================================================================

`ifndef SYNTHESIS
  // disable iff reads the reset as a condition, not as a synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  // The copy enqueued while none is tracked is followed to its dequeue, as
  // in the formal proof of this unit.
  logic trk_valid_q;
  logic [QIDX_W-1:0] trk_queue_q;
  logic [DEPTH_W-1:0] trk_ahead_q;
  logic [SDR_CELL_W-1:0] trk_head_q;
  logic [QE_W-1:0] trk_entry_q;
  logic [2:0] trk_wait_q;
  logic trk_start;
  logic trk_deq;
  logic trk_out;

  assign trk_start = e_fire && !trk_valid_q;
  assign trk_deq   = d0_valid_q && trk_valid_q && (d0_queue_q == trk_queue_q);
  assign trk_out   = trk_deq && (trk_ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_valid_q <= 1'b0;
      trk_wait_q  <= '0;
    end else begin
      if (trk_start) begin
        trk_valid_q <= 1'b1;
      end else if (trk_out) begin
        trk_valid_q <= 1'b0;
      end
      if (trk_valid_q && (trk_ahead_q == '0) && !hc_valid_q[trk_queue_q]) begin
        trk_wait_q <= trk_wait_q + 3'd1;
      end else begin
        trk_wait_q <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (trk_start) begin
      trk_queue_q <= e_queue_q;
      trk_ahead_q <= depth_q[e_queue_q];
      trk_head_q  <= e_vd_q.head;
      trk_entry_q <= ent;
    end else if (trk_deq) begin
      trk_ahead_q <= trk_ahead_q - DEPTH_W'(1);
    end
  end

  a_trk_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_valid_q |-> trk_ahead_q < depth_q[trk_queue_q])
  else $error("sdr_buf_queue: tracked copy lost from queue %0d", trk_queue_q);
  a_trk_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_out |-> (start_in.head == trk_head_q) && (head_entry_q[d0_queue_q] == trk_entry_q))
  else
    $error(
        "sdr_buf_queue: queue %0d gave cell %0d for tracked cell %0d",
        trk_queue_q,
        start_in.head,
        trk_head_q
    );
  a_trk_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_deq && (trk_ahead_q != '0) |-> start_in.head != trk_head_q)
  else $error("sdr_buf_queue: tracked cell %0d dequeued early", trk_head_q);
  a_trk_head_bound :
  assert property (@(posedge clk) disable iff (!rst_n) trk_wait_q <= 3'd4)
  else $error("sdr_buf_queue: queue %0d head record late", trk_queue_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
