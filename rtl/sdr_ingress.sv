// =============================================================================
// sdr_ingress.sv : receive contexts, cell writes and descriptor issue
// =============================================================================

module sdr_ingress
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter type mac_beat_t = sdr_mac_beat_t,
    parameter type cpu_beat_t = sdr_cpu_rx_beat_t,
    localparam int unsigned NMAC = CFG.num_mac_ports
) (
    input  logic                          clk,
    // assertions sample the asynchronous reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          init_done_i,
    // only the ingress fields of rcfg_i are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdr_rcfg_t                     rcfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sdr_now_t                      now_i,
    // MAC and CPU receive
    input  mac_beat_t    [      NMAC-1:0] rx_exp_i,
    output logic         [      NMAC-1:0] rx_exp_tready_o,
    input  mac_beat_t    [      NMAC-1:0] rx_pre_i,
    output logic         [      NMAC-1:0] rx_pre_tready_o,
    input  cpu_beat_t                     cpu_rx_i,
    output logic                          cpu_rx_tready_o,
    // allocation cache
    input  logic                          free_valid_i,
    input  logic         [SDR_CELL_W-1:0] free_cell_i,
    input  logic                          pool_free_i,
    output logic                          free_take_o,
    // buffer writes, links and releases
    output logic                          wr_valid_o,
    input  logic                          wr_ready_i,
    output sdr_wr_beat_t                  wr_o,
    output logic                          link_valid_o,
    input  logic                          link_ready_i,
    output sdr_link_t                     link_o,
    output logic                          rel_valid_o,
    input  logic                          rel_ready_i,
    output sdr_release_t                  rel_o,
    // descriptors and commit token
    output logic                          desc_valid_o,
    input  logic                          desc_ready_i,
    output sdr_desc_t                     desc_o,
    input  logic                          commit_req_i,
    output logic                          commit_ack_o,
    // count events
    output sdr_cnt_evt_t                  cnt_o,
    input  logic                          cnt_ready_i
);

  localparam int unsigned NCTX = CFG.num_ctx;
  localparam int unsigned NPORT = CFG.num_ports;
  localparam int unsigned CTX_IDX_W = $clog2(NCTX);

  // ===========================================================================
  // Start of reception and shared configuration
  // ===========================================================================

  logic out_of_reset_q;
  logic accept;
  logic [SDR_LEN_W-1:0] max_len_q;

  // frame lengths beyond the cell count of a descriptor are never accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
      max_len_q <= SDR_LEN_W'(SDR_MAX_FRAME);
    end else begin
      out_of_reset_q <= 1'b1;
      if (rcfg_i.max_frame_len > SDR_LEN_W'(SDR_MAX_FRAME)) begin
        max_len_q <= SDR_LEN_W'(SDR_MAX_FRAME);
      end else begin
        max_len_q <= rcfg_i.max_frame_len;
      end
    end
  end

  assign accept = out_of_reset_q && init_done_i;

  // ===========================================================================
  // Receive contexts
  // ===========================================================================

  logic [NCTX-1:0] in_valid;
  logic [NCTX-1:0] in_ready;
  logic [NCTX-1:0][SDR_MAC_DATA_W-1:0] in_data;
  logic [NCTX-1:0][SDR_MAC_KEEP_W-1:0] in_keep;
  logic [NCTX-1:0] in_last;
  logic [NCTX-1:0] in_sof;
  logic [NCTX-1:0] in_err;

  logic [NCTX-1:0] spare_req;
  logic [NCTX-1:0] spare_gnt;
  logic [NCTX-1:0] room;
  logic [NCTX-1:0] room_wait;
  logic [NCTX-1:0] need_cell;
  logic [NCTX-1:0] open;
  logic [NCTX-1:0] frame_end;
  logic [NCTX-1:0][SDR_NCELL_W-1:0] end_cells;

  logic [NCTX-1:0] ctx_wr_valid;
  logic [NCTX-1:0] ctx_wr_ready;
  sdr_wr_beat_t [NCTX-1:0] ctx_wr;
  logic [NCTX-1:0] wr_done;
  logic [NCTX-1:0] ctx_link_valid;
  logic [NCTX-1:0] ctx_link_ready;
  sdr_link_t [NCTX-1:0] ctx_link;
  logic [NCTX-1:0] link_done;
  logic [NCTX-1:0] ctx_rel_valid;
  logic [NCTX-1:0] ctx_rel_ready;
  sdr_release_t [NCTX-1:0] ctx_rel;
  logic [NCTX-1:0] ctx_desc_valid;
  logic [NCTX-1:0] ctx_desc_ready;
  sdr_desc_t [NCTX-1:0] ctx_desc;
  logic [NCTX-1:0] ctx_evt_valid;
  logic [NCTX-1:0] ctx_evt_ready;
  sdr_cnt_evt_t [NCTX-1:0] ctx_evt;

  for (genvar p = 0; p < NMAC; p++) begin : g_mac_in
    assign in_valid[2*p] = rx_exp_i[p].tvalid;
    assign in_data[2*p] = rx_exp_i[p].tdata;
    assign in_keep[2*p] = rx_exp_i[p].tkeep;
    assign in_last[2*p] = rx_exp_i[p].tlast;
    assign in_sof[2*p] = rx_exp_i[p].tuser.sof;
    assign in_err[2*p] = rx_exp_i[p].tuser.err;
    assign rx_exp_tready_o[p] = in_ready[2*p];

    assign in_valid[2*p+1] = rx_pre_i[p].tvalid;
    assign in_data[2*p+1] = rx_pre_i[p].tdata;
    assign in_keep[2*p+1] = rx_pre_i[p].tkeep;
    assign in_last[2*p+1] = rx_pre_i[p].tlast;
    assign in_sof[2*p+1] = rx_pre_i[p].tuser.sof;
    assign in_err[2*p+1] = rx_pre_i[p].tuser.err;
    assign rx_pre_tready_o[p] = in_ready[2*p+1];
  end

  assign in_valid[NCTX-1] = cpu_rx_i.tvalid;
  assign in_data[NCTX-1]  = cpu_rx_i.tdata;
  assign in_keep[NCTX-1]  = cpu_rx_i.tkeep;
  assign in_last[NCTX-1]  = cpu_rx_i.tlast;
  assign in_sof[NCTX-1]   = cpu_rx_i.tuser.sof;
  assign in_err[NCTX-1]   = cpu_rx_i.tuser.err;
  assign cpu_rx_tready_o  = in_ready[NCTX-1];

  for (genvar c = 0; c < NCTX; c++) begin : g_ctx
    localparam bit IS_CPU = (c == NCTX - 1);
    localparam logic [SDR_PORT_W-1:0] PORT = IS_CPU ? SDR_PORT_W'(CFG.cpu_port) : SDR_PORT_W'(c / 2);
    localparam bit PREEMPTABLE = !IS_CPU && (c % 2 == 1);
    localparam bit SLOW = sdr_port_slow(CFG.port_10g, CFG.cpu_port, int'(PORT));

    logic directed;
    logic [SDR_MAX_PORTS-1:0] dst_mask;
    logic [SDR_CLASS_W-1:0] cls;
    logic ts_req;
    logic [SDR_COOKIE_W-1:0] cookie;

    if (IS_CPU) begin : g_cpu_meta
      assign directed = cpu_rx_i.tuser.directed;
      assign dst_mask = cpu_rx_i.tuser.dst_mask;
      assign cls = cpu_rx_i.tuser.cls;
      assign ts_req = cpu_rx_i.tuser.ts_req;
      assign cookie = cpu_rx_i.tuser.cookie;
    end else begin : g_no_meta
      assign directed = 1'b0;
      assign dst_mask = '0;
      assign cls = '0;
      assign ts_req = 1'b0;
      assign cookie = '0;
    end

    sdr_ing_ctx #(
        .CFG        (CFG),
        .PORT       (PORT),
        .PREEMPTABLE(PREEMPTABLE),
        .SLOW       (SLOW)
    ) u_ctx (
        .clk            (clk),
        .rst_n          (rst_n),
        .accept_i       (accept),
        .in_valid_i     (in_valid[c]),
        .in_ready_o     (in_ready[c]),
        .in_data_i      (in_data[c]),
        .in_keep_i      (in_keep[c]),
        .in_last_i      (in_last[c]),
        .in_sof_i       (in_sof[c]),
        .in_err_i       (in_err[c]),
        .in_directed_i  (directed),
        .in_dst_mask_i  (dst_mask),
        .in_cls_i       (cls),
        .in_ts_req_i    (ts_req),
        .in_cookie_i    (cookie),
        .now_i          (now_i),
        .max_len_i      (max_len_q),
        .rtag_etype_i   (rcfg_i.rtag_etype),
        .pvid_i         (rcfg_i.port[PORT].pvid),
        .def_pcp_i      (rcfg_i.port[PORT].def_pcp),
        .rx_latency_ns_i(rcfg_i.port[PORT].rx_latency_ns),
        .spare_req_o    (spare_req[c]),
        .spare_gnt_i    (spare_gnt[c]),
        .free_cell_i    (free_cell_i),
        .free_valid_i   (free_valid_i),
        .pool_free_i    (pool_free_i),
        .room_i         (room[c]),
        .room_wait_i    (room_wait[c]),
        .need_cell_o    (need_cell[c]),
        .open_o         (open[c]),
        .end_o          (frame_end[c]),
        .end_cells_o    (end_cells[c]),
        .wr_valid_o     (ctx_wr_valid[c]),
        .wr_ready_i     (ctx_wr_ready[c]),
        .wr_o           (ctx_wr[c]),
        .wr_done_i      (wr_done[c]),
        .link_valid_o   (ctx_link_valid[c]),
        .link_ready_i   (ctx_link_ready[c]),
        .link_o         (ctx_link[c]),
        .link_done_i    (link_done[c]),
        .rel_valid_o    (ctx_rel_valid[c]),
        .rel_ready_i    (ctx_rel_ready[c]),
        .rel_o          (ctx_rel[c]),
        .desc_valid_o   (ctx_desc_valid[c]),
        .desc_ready_i   (ctx_desc_ready[c]),
        .desc_o         (ctx_desc[c]),
        .evt_valid_o    (ctx_evt_valid[c]),
        .evt_ready_i    (ctx_evt_ready[c]),
        .evt_o          (ctx_evt[c])
    );
  end

  // ===========================================================================
  // Ingress cell limit per port
  // ===========================================================================

  // Both contexts of a port share one count of cells held by frames in
  // reception. The count is kept over two stages: the cells opened in a
  // cycle are registered first and added to the count in the next cycle,
  // while the room checks read flags of the slack (limit minus count)
  // registered a cycle ahead and pick the flag for the cells still in the
  // first stage. No add or compare sits behind the cell decisions. When only
  // one cell is left and the express context asks for it, the preemptable
  // context waits a cycle instead of seeing the express decision. Cells of a
  // frame that ended are released from the count one cycle later.
  for (genvar p = 0; p < NPORT; p++) begin : g_port
    localparam int unsigned EXP = (p == int'(CFG.cpu_port)) ? NCTX - 1 : 2 * p;
    localparam bit HAS_PRE = (p != int'(CFG.cpu_port));
    localparam int unsigned SLACK_W = SDR_CELL_CNT_W + 1;
    localparam int unsigned FLAGS = 4;

    logic [SDR_CELL_CNT_W-1:0] held_q;
    logic [SDR_CELL_CNT_W-1:0] held_next;
    logic [1:0] add_q;
    logic [SDR_CELL_CNT_W-1:0] sub_q;
    logic signed [SLACK_W-1:0] slack_next;
    logic [FLAGS-1:0] above_q;
    logic [SDR_CELL_CNT_W-1:0] limit;
    logic [SDR_CELL_CNT_W-1:0] limit_q;
    logic [SDR_CELL_CNT_W-1:0] sub;
    logic [1:0] add;
    logic room_one;

    assign limit = rcfg_i.port[p].ingress_limit;
    assign room_one = above_q[add_q];
    assign room[EXP] = room_one;
    assign room_wait[EXP] = 1'b0;

    if (HAS_PRE) begin : g_pre
      logic room_two;

      assign room_two = above_q[add_q+2'd1];
      assign room[EXP+1] = room_two || (room_one && !need_cell[EXP]);
      assign room_wait[EXP+1] = room_one && !room_two && need_cell[EXP];
      assign add = 2'(open[EXP]) + 2'(open[EXP+1]);
      assign sub = (frame_end[EXP] ? SDR_CELL_CNT_W'(end_cells[EXP]) : '0) +
          (frame_end[EXP+1] ? SDR_CELL_CNT_W'(end_cells[EXP+1]) : '0);
    end else begin : g_single
      assign add = 2'(open[EXP]);
      assign sub = frame_end[EXP] ? SDR_CELL_CNT_W'(end_cells[EXP]) : '0;
    end

    // the next count and its slack flags come from registers only
    assign held_next  = held_q + SDR_CELL_CNT_W'(add_q) - sub_q;
    assign slack_next = signed'({1'b0, limit}) - signed'({1'b0, held_next});

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q  <= '0;
        add_q   <= '0;
        sub_q   <= '0;
        above_q <= '0;
        limit_q <= '0;
      end else begin
        held_q  <= held_next;
        add_q   <= add;
        sub_q   <= sub;
        limit_q <= limit;
        for (int k = 0; k < FLAGS; k++) begin
          above_q[k] <= (slack_next > SLACK_W'(k));
        end
      end
    end

`ifndef SYNTHESIS
    a_open_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        (add != '0) |-> (32'(held_q) + 32'(add_q) + 32'(add) <= 32'(limit_q)))
    else $error("sdr_ingress: cell opened past the port ingress limit");
    a_flags_track :
    assert property (@(posedge clk) disable iff (!rst_n) above_q[0] == (32'(held_q) < 32'(limit_q)))
    else $error("sdr_ingress: ingress slack flags out of step with the count");
    a_held_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(held_q) + 32'(add_q) >= 32'(sub_q))
    else $error("sdr_ingress: port cell count below zero");
`endif
  end

  // ===========================================================================
  // Spare cells from the allocation cache
  // ===========================================================================

  logic [NCTX-1:0] spare_gnt_raw;
  logic take_any;

  // The grant is used one-hot and the source of a release or an event does
  // not matter, so those index outputs stay open.
  /* verilator lint_off PINCONNECTEMPTY */

  sdr_rr_arb #(
      .N(NCTX)
  ) u_take_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (spare_req),
      .take_i     (free_valid_i),
      .gnt_o      (spare_gnt_raw),
      .gnt_idx_o  (),
      .gnt_valid_o(take_any)
  );

  assign spare_gnt   = free_valid_i ? spare_gnt_raw : '0;
  assign free_take_o = free_valid_i && take_any;

  // ===========================================================================
  // Write, link and release merges
  // ===========================================================================

  logic [CTX_IDX_W-1:0] wr_src;
  logic [CTX_IDX_W-1:0] link_src;

  sdr_ing_merge #(
      .T    (sdr_wr_beat_t),
      .N    (NCTX),
      .DEPTH(2)
  ) u_wr_merge (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (ctx_wr_valid),
      .in_ready_o (ctx_wr_ready),
      .in_data_i  (ctx_wr),
      .out_valid_o(wr_valid_o),
      .out_ready_i(wr_ready_i),
      .out_data_o (wr_o),
      .out_src_o  (wr_src)
  );

  sdr_ing_merge #(
      .T    (sdr_link_t),
      .N    (NCTX),
      .DEPTH(2)
  ) u_link_merge (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (ctx_link_valid),
      .in_ready_o (ctx_link_ready),
      .in_data_i  (ctx_link),
      .out_valid_o(link_valid_o),
      .out_ready_i(link_ready_i),
      .out_data_o (link_o),
      .out_src_o  (link_src)
  );

  always_comb begin
    wr_done = '0;
    link_done = '0;
    wr_done[wr_src] = wr_valid_o && wr_ready_i;
    link_done[link_src] = link_valid_o && link_ready_i;
  end

  sdr_ing_merge #(
      .T    (sdr_release_t),
      .N    (NCTX),
      .DEPTH(2)
  ) u_rel_merge (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (ctx_rel_valid),
      .in_ready_o (ctx_rel_ready),
      .in_data_i  (ctx_rel),
      .out_valid_o(rel_valid_o),
      .out_ready_i(rel_ready_i),
      .out_data_o (rel_o),
      .out_src_o  ()
  );

  // ===========================================================================
  // Count events
  // ===========================================================================

  // The counter bank holds off the lane while its FIFO is nearly full, and a
  // context whose two queued events cannot leave stalls its MAC. At line rate
  // a context ends a frame at most every 11.5 cycles and the lane keeps up,
  // so only frames offered faster than that are slowed down. No event is
  // lost.
  logic evt_valid;
  sdr_cnt_evt_t evt;

  sdr_ing_merge #(
      .T    (sdr_cnt_evt_t),
      .N    (NCTX),
      .DEPTH(2)
  ) u_evt_merge (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (ctx_evt_valid),
      .in_ready_o (ctx_evt_ready),
      .in_data_i  (ctx_evt),
      .out_valid_o(evt_valid),
      .out_ready_i(cnt_ready_i),
      .out_data_o (evt),
      .out_src_o  ()
  );

  always_comb begin
    cnt_o = evt;
    cnt_o.valid = evt_valid && cnt_ready_i;
  end

  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Descriptor arbiter
  // ===========================================================================

  logic      arb_valid;
  logic      arb_ready;
  sdr_desc_t arb_desc;
  logic      token_room;

  sdr_ing_arb #(
      .CFG(CFG)
  ) u_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid_i (ctx_desc_valid),
      .req_ready_o (ctx_desc_ready),
      .req_desc_i  (ctx_desc),
      .commit_req_i(commit_req_i),
      .commit_ack_o(commit_ack_o),
      .token_room_i(token_room),
      .desc_valid_o(arb_valid),
      .desc_ready_i(arb_ready),
      .desc_o      (arb_desc)
  );

  // ===========================================================================
  // Descriptor queue
  // ===========================================================================

  // A context's frame slot is free once its descriptor is queued, so commit
  // holds further down stall the queue and not the MAC ports.
  sdr_ing_descq #(
      .CFG   (CFG),
      .desc_t(sdr_desc_t)
  ) u_descq (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid_i  (arb_valid),
      .in_ready_o  (arb_ready),
      .in_i        (arb_desc),
      .out_valid_o (desc_valid_o),
      .out_ready_i (desc_ready_i),
      .out_o       (desc_o),
      .token_room_o(token_room)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic wr_stall;
  logic link_stall;
  logic rel_stall;
  logic desc_stall;

  assign wr_stall   = wr_valid_o && !wr_ready_i;
  assign link_stall = link_valid_o && !link_ready_i;
  assign rel_stall  = rel_valid_o && !rel_ready_i;
  assign desc_stall = desc_valid_o && !desc_ready_i;

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) free_take_o |-> free_valid_i)
  else $error("sdr_ingress: cell taken from an empty cache");
  a_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(spare_gnt))
  else $error("sdr_ingress: one cell given twice");
  a_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n) wr_stall |=> wr_valid_o)
  else $error("sdr_ingress: write withdrawn while stalled");
  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wr_stall |=> $stable(wr_o))
  else $error("sdr_ingress: wr_o changed while stalled");
  a_link_held :
  assert property (@(posedge clk) disable iff (!rst_n) link_stall |=> link_valid_o)
  else $error("sdr_ingress: link withdrawn while stalled");
  a_link_stable :
  assert property (@(posedge clk) disable iff (!rst_n) link_stall |=> $stable(link_o))
  else $error("sdr_ingress: link_o changed while stalled");
  a_rel_held :
  assert property (@(posedge clk) disable iff (!rst_n) rel_stall |=> rel_valid_o)
  else $error("sdr_ingress: release withdrawn while stalled");
  a_rel_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rel_stall |=> $stable(rel_o))
  else $error("sdr_ingress: rel_o changed while stalled");
  a_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n) desc_stall |=> desc_valid_o)
  else $error("sdr_ingress: descriptor withdrawn while stalled");
  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n) desc_stall |=> $stable(desc_o))
  else $error("sdr_ingress: desc_o changed while stalled");
  a_rel_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid_o |-> (rel_o.ncells != '0) && (32'(rel_o.ncells) <= SDR_MAX_FRAME / SDR_CELL_BYTES))
  else $error("sdr_ingress: release cell count out of range");
  a_closed_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !accept |-> !cpu_rx_tready_o && (rx_exp_tready_o == '0) && (rx_pre_tready_o == '0))
  else $error("sdr_ingress: ready before initialization");
  a_cnt_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cnt_ready_i))
  else $error("sdr_ingress: unknown counter lane ready");
  a_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {wr_valid_o, link_valid_o, rel_valid_o, desc_valid_o, free_take_o, commit_ack_o, cnt_o.valid}
  ))
  else $error("sdr_ingress: unknown handshake output");
`endif

endmodule
