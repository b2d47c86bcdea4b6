// =============================================================================
// sdr_ing_frame.sv : receive frame slots, parsed fields and completion
// =============================================================================

module sdr_ing_frame
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter logic [SDR_PORT_W-1:0] PORT = '0,
    parameter bit PREEMPTABLE = 1'b0,
    // one frame slot for a 1 GbE context, two for a 10 GbE one
    parameter int unsigned SLOTS = 2,
    parameter int unsigned WORD_W = 9,
    parameter int unsigned OUT_W = 3
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // beats taken into the beat FIFO
    input  logic                              first_i,
    input  logic                              stamp_i,
    input  logic                              in_directed_i,
    input  logic         [ SDR_MAX_PORTS-1:0] in_dst_mask_i,
    input  logic         [   SDR_CLASS_W-1:0] in_cls_i,
    input  logic                              in_ts_req_i,
    input  logic         [  SDR_COOKIE_W-1:0] in_cookie_i,
    // configuration and time, the step flag of now_i is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdr_now_t                          now_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [   SDR_ETYPE_W-1:0] rtag_etype_i,
    input  logic         [     SDR_VID_W-1:0] pvid_i,
    input  logic         [     SDR_PCP_W-1:0] def_pcp_i,
    input  logic         [              15:0] rx_latency_ns_i,
    // beats leaving the beat FIFO
    input  logic                              go_i,
    input  logic                              start_i,
    input  logic                              take_i,
    input  logic         [        WORD_W-1:0] word_i,
    input  logic         [SDR_MAC_DATA_W-1:0] data_i,
    // frame end, with its cell chain, length and drop reason
    input  logic                              end_i,
    input  logic         [    SDR_CELL_W-1:0] end_head_i,
    input  logic         [    SDR_CELL_W-1:0] end_tail_i,
    input  logic         [   SDR_NCELL_W-1:0] end_ncells_i,
    input  logic         [     SDR_LEN_W-1:0] end_len_i,
    input  sdr_drop_e                         end_reason_i,
    input  logic                              frame_open_i,
    output logic                              slot_wait_o,
    // writes and links still queued, done pulses when the unit output takes them
    input  logic         [         OUT_W-1:0] wr_out_i,
    input  logic         [         OUT_W-1:0] link_out_i,
    input  logic                              wr_done_i,
    input  logic                              link_done_i,
    // frame completion
    output logic                              rel_valid_o,
    input  logic                              rel_ready_i,
    output sdr_release_t                      rel_o,
    output logic                              desc_valid_o,
    input  logic                              desc_ready_i,
    output sdr_desc_t                         desc_o,
    output logic                              evt_valid_o,
    input  logic                              evt_ready_i,
    output sdr_cnt_evt_t                      evt_o
);

  localparam int unsigned NS_PER_SEC = 1_000_000_000;
  localparam bit IS_CPU = (PORT == SDR_PORT_W'(CFG.cpu_port));

  // schedule and monotonic time of a last beat
  typedef struct packed {
    logic [SDR_TIME_W-1:0] sched;
    logic [SDR_TIME_W-1:0] mono;
  } stamp_t;

  typedef struct packed {
    logic directed;
    logic [SDR_MAX_PORTS-1:0] dst_mask;
    logic [SDR_CLASS_W-1:0] cls;
    logic ts_req;
    logic [SDR_COOKIE_W-1:0] cookie;
  } meta_t;

  // count event of an ended frame, bytes only when it passed
  typedef struct packed {
    sdr_drop_e drop;
    logic [SDR_LEN_W-1:0] bytes;
  } evt_t;

  // cell chain and length of an ended frame
  typedef struct packed {
    logic [SDR_CELL_W-1:0]  head;
    logic [SDR_CELL_W-1:0]  tail;
    logic [SDR_NCELL_W-1:0] ncells;
    logic [SDR_LEN_W-1:0]   len;
  } chain_t;

  // fields of one frame, each written once while it is received
  typedef struct packed {
    logic [SDR_MAC_W-1:0]   da;
    logic [SDR_MAC_W-1:0]   sa;
    logic                   vlan_tagged;
    logic [SDR_VID_W-1:0]   vid;
    logic [SDR_PCP_W-1:0]   pcp;
    logic                   rtag;
    logic [SDR_SEQ_W-1:0]   seq;
    logic [SDR_ETYPE_W-1:0] etype;
    logic                   ptp;
    logic [SDR_TS_W-1:0]    rx_ts;
    stamp_t                 stamp;
    chain_t                 chain;
    sdr_drop_e              reason;
  } frame_t;

  // ===========================================================================
  // First-beat time and CPU metadata
  // ===========================================================================

  // The first beat reaches this interface RX latency after it crossed the
  // wire, so the latency is subtracted as the beat arrives, and the borrow
  // from the seconds is taken when the frame starts. A later first beat can
  // overwrite these registers before this frame's first beat leaves the FIFO
  // only when the frame is shorter than the FIFO, which makes it a runt.
  logic [SDR_TS_W-1:0] first_ts_q;
  logic first_borrow_q;
  logic [SDR_NS_W:0] first_diff;
  logic [SDR_TS_W-1:0] first_ts;
  // only the CPU context keeps its metadata past the first beat
  /* verilator lint_off UNUSEDSIGNAL */
  meta_t meta_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign first_diff = (SDR_NS_W + 1)'(now_i.ns) - (SDR_NS_W + 1)'(rx_latency_ns_i);

  always_ff @(posedge clk) begin
    if (first_i) begin
      first_ts_q <= {now_i.sec[1:0], first_diff[SDR_NS_W-1:0]};
      first_borrow_q <= first_diff[SDR_NS_W];
      meta_q <= '{
          directed: in_directed_i,
          dst_mask: in_dst_mask_i,
          cls: in_cls_i,
          ts_req: in_ts_req_i,
          cookie: in_cookie_i
      };
    end
  end

  assign first_ts = first_borrow_q ? {
    first_ts_q[SDR_NS_W+:2] - 2'd1, first_ts_q[SDR_NS_W-1:0] + SDR_NS_W'(NS_PER_SEC)
  } : first_ts_q;

  // ===========================================================================
  // Frame slots
  // ===========================================================================

  // Every frame takes a slot when it starts and keeps its fields there, each
  // written once, until its descriptor or release has left. A 10 GbE context
  // has two slots, so it receives a frame while the one before waits for the
  // descriptor arbiter. A 1 GbE frame outlasts a full arbiter round, so there
  // the next frame waits for the one slot, which the gap and the beat FIFO
  // cover at line rate.
  frame_t [SLOTS-1:0] slots;
  logic [SLOTS-1:0] busy_q;
  logic [SLOTS-1:0] ended_q;
  logic [SLOTS-1:0][OUT_W-1:0] wr_wait_q;
  logic [SLOTS-1:0][OUT_W-1:0] link_wait_q;
  logic fill_q;
  logic drain_q;
  logic retire;

  assign slot_wait_o = busy_q[fill_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= '0;
      ended_q     <= '0;
      wr_wait_q   <= '0;
      link_wait_q <= '0;
      fill_q      <= 1'b0;
      drain_q     <= 1'b0;
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        if (wr_done_i && (wr_wait_q[i] != '0)) begin
          wr_wait_q[i] <= wr_wait_q[i] - OUT_W'(1);
        end
        if (link_done_i && (link_wait_q[i] != '0)) begin
          link_wait_q[i] <= link_wait_q[i] - OUT_W'(1);
        end
      end

      if (go_i && start_i) begin
        busy_q[fill_q] <= 1'b1;
      end

      // a frame waits for the writes and links still queued when it ends
      if (end_i) begin
        busy_q[fill_q]      <= 1'b1;
        ended_q[fill_q]     <= 1'b1;
        wr_wait_q[fill_q]   <= wr_out_i;
        link_wait_q[fill_q] <= link_out_i;
        fill_q              <= (SLOTS > 1) ? !fill_q : 1'b0;
      end

      if (retire) begin
        busy_q[drain_q]  <= 1'b0;
        ended_q[drain_q] <= 1'b0;
        drain_q          <= (SLOTS > 1) ? !drain_q : 1'b0;
      end
    end
  end

  // ===========================================================================
  // Parser
  // ===========================================================================

  logic [15:0] type12_q;
  logic [SDR_PCP_W+SDR_VID_W-1:0] tci_q;

  logic [7:0][7:0] bytes;
  logic ctag;
  logic rtag;
  logic [SDR_SEQ_W-1:0] seq;
  logic [SDR_ETYPE_W-1:0] etype;

  assign bytes = data_i;

  // word 2 holds bytes 16 to 23, behind a C-tag or directly behind SA
  always_comb begin
    ctag = (type12_q == SDR_TPID_CTAG);
    if (ctag) begin
      rtag  = ({bytes[0], bytes[1]} == rtag_etype_i);
      seq   = {bytes[4], bytes[5]};
      etype = rtag ? {bytes[6], bytes[7]} : {bytes[0], bytes[1]};
    end else begin
      rtag  = (type12_q == rtag_etype_i);
      seq   = {bytes[0], bytes[1]};
      etype = rtag ? {bytes[2], bytes[3]} : type12_q;
    end
  end

  always_ff @(posedge clk) begin
    if (go_i && take_i && (word_i == WORD_W'(1))) begin
      type12_q <= {bytes[4], bytes[5]};
      tci_q <= {bytes[6][7:5], bytes[6][3:0], bytes[7]};
    end
  end

  // ===========================================================================
  // Frame fields
  // ===========================================================================

  chain_t end_chain;

  assign end_chain = '{
          head: end_head_i,
          tail: end_tail_i,
          ncells: end_ncells_i,
          len: end_len_i
      };

  // A stamped last beat belongs to the frame open in the fill slot, because
  // that frame's first beat has left the beat FIFO. After a core reset a
  // discarded run of beats can carry a stamp too, and it must not reach a
  // slot that waits to leave.
  for (genvar i = 0; i < SLOTS; i++) begin : g_slot
    frame_t frame_q;
    logic   fill;

    assign fill = (fill_q == 1'(i));

    always_ff @(posedge clk) begin
      if (fill && stamp_i && !ended_q[i]) begin
        frame_q.stamp <= '{sched: now_i.sched, mono: now_i.mono};
      end

      if (fill && go_i && start_i) begin
        frame_q.rx_ts <= first_ts;
      end

      if (fill && go_i && take_i) begin
        if (word_i == WORD_W'(0)) begin
          frame_q.da <= {bytes[0], bytes[1], bytes[2], bytes[3], bytes[4], bytes[5]};
          frame_q.sa[47:32] <= {bytes[6], bytes[7]};
        end
        if (word_i == WORD_W'(1)) begin
          frame_q.sa[31:0] <= {bytes[0], bytes[1], bytes[2], bytes[3]};
        end
        if (word_i == WORD_W'(2)) begin
          frame_q.vlan_tagged <= ctag;
          frame_q.vid <= ctag ? tci_q[SDR_VID_W-1:0] : pvid_i;
          frame_q.pcp <= ctag ? tci_q[SDR_VID_W+:SDR_PCP_W] : def_pcp_i;
          frame_q.rtag <= rtag;
          frame_q.seq <= rtag ? seq : '0;
          frame_q.etype <= etype;
          frame_q.ptp <= (etype == SDR_ETYPE_PTP);
        end
      end

      if (fill && end_i) begin
        frame_q.chain  <= end_chain;
        frame_q.reason <= end_reason_i;
      end
    end

    assign slots[i] = frame_q;
  end

  // CPU metadata, kept only where the port carries it
  meta_t done_meta;

  if (IS_CPU) begin : g_meta
    meta_t [SLOTS-1:0] slot_meta_q;

    always_ff @(posedge clk) begin
      if (go_i && start_i) begin
        slot_meta_q[fill_q] <= meta_q;
      end
    end

    assign done_meta = slot_meta_q[drain_q];
  end else begin : g_no_meta
    assign done_meta = '0;
  end

  // ===========================================================================
  // Descriptor, release and count event
  // ===========================================================================

  // The frame leaves only after its last write and link were taken, so its
  // cells are complete before anyone reads or frees them.
  frame_t done;
  logic   done_good;
  logic   done_ready;
  logic   eq_ready;
  logic   desc_push;
  logic   quiet_drop;
  evt_t   evt_in;
  evt_t   evt_out;

  assign done = slots[drain_q];
  assign done_good = (done.reason == SDR_DROP_NONE);
  assign done_ready = ended_q[drain_q] && (wr_wait_q[drain_q] == '0) &&
      (link_wait_q[drain_q] == '0) && eq_ready;

  always_comb begin
    desc_o = '0;
    desc_o.src_port = PORT;
    desc_o.src_pre = PREEMPTABLE;
    desc_o.head = done.chain.head;
    desc_o.tail = done.chain.tail;
    desc_o.ncells = done.chain.ncells;
    desc_o.len = done.chain.len;
    desc_o.da = done.da;
    desc_o.sa = done.sa;
    desc_o.vlan_tagged = done.vlan_tagged;
    desc_o.vid = done.vid;
    desc_o.pcp = done.pcp;
    desc_o.rtag = done.rtag;
    desc_o.rtag_seq = done.seq;
    desc_o.etype = done.etype;
    desc_o.ptp = done.ptp;
    desc_o.cpu_directed = done_meta.directed;
    desc_o.cpu_mask = done_meta.dst_mask;
    desc_o.cpu_class = done_meta.cls;
    desc_o.ts_req = done_meta.ts_req;
    desc_o.cookie = done_meta.cookie;
    desc_o.rx_ts = done.rx_ts;
    desc_o.rx_sched = done.stamp.sched;
    desc_o.rx_mono = done.stamp.mono;
  end

  assign desc_valid_o = done_ready && done_good;
  assign desc_push = desc_valid_o && desc_ready_i;

  assign rel_valid_o = done_ready && !done_good && (done.chain.ncells != '0);
  assign quiet_drop = done_ready && !done_good && (done.chain.ncells == '0);
  assign retire = desc_push || (rel_valid_o && rel_ready_i) || quiet_drop;

  assign rel_o.head = done.chain.head;
  assign rel_o.tail = done.chain.tail;
  assign rel_o.ncells = done.chain.ncells;

  always_comb begin
    evt_in.drop  = done.reason;
    evt_in.bytes = done_good ? done.chain.len : '0;
  end

  // the port and kind are fixed or follow from the reason
  always_comb begin
    evt_o = '0;
    evt_o.valid = 1'b1;
    evt_o.port = PORT;
    evt_o.kind = (evt_out.drop == SDR_DROP_NONE) ? SDR_EVT_RX : SDR_EVT_DROP;
    evt_o.drop = evt_out.drop;
    evt_o.bytes = evt_out.bytes;
  end

  sdr_fifo #(
      .T    (evt_t),
      .DEPTH(2)
  ) u_evt_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (retire),
      .in_ready_o (eq_ready),
      .in_data_i  (evt_in),
      .out_valid_o(evt_valid_o),
      .out_ready_i(evt_ready_i),
      .out_data_o (evt_out),
      .count_o    ()
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic rel_stall;

  assign rel_stall = rel_valid_o && !rel_ready_i;

  a_evt_queue_push :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> eq_ready)
  else $error("sdr_ing_frame: event queue overflow");
  a_end_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_i |-> !ended_q[fill_q] && (busy_q[fill_q] == frame_open_i))
  else $error("sdr_ing_frame: frame ended into a slot that is not its own");
  a_open_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_open_i |-> busy_q[fill_q] && !ended_q[fill_q])
  else $error("sdr_ing_frame: open frame without an open slot");
  a_retire_ended :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> ended_q[drain_q])
  else $error("sdr_ing_frame: slot released before its frame ended");
  a_desc_only_good :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_push |-> (done.chain.len >= SDR_LEN_W'(SDR_MIN_FRAME)) &&
      (done.chain.len <= SDR_LEN_W'(SDR_MAX_FRAME)))
  else $error("sdr_ing_frame: descriptor for a frame out of length range");

  // slots whose frame has had its last-beat stamp written
  logic [SLOTS-1:0] stamp_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_seen_q <= '0;
    end else begin
      if (stamp_i && !ended_q[fill_q]) begin
        stamp_seen_q[fill_q] <= 1'b1;
      end
      if (go_i && start_i) begin
        stamp_seen_q[fill_q] <= 1'b0;
      end
    end
  end

  a_slot_stamped :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_i && (end_reason_i == SDR_DROP_NONE) |-> stamp_seen_q[fill_q])
  else $error("sdr_ing_frame: forwarded frame without its own last-beat stamp");
  a_desc_pop :
  assert property (@(posedge clk) disable iff (!rst_n) desc_ready_i |-> desc_valid_o)
  else $error("sdr_ing_frame: descriptor popped while empty");
  a_rel_held :
  assert property (@(posedge clk) disable iff (!rst_n) rel_stall |=> rel_valid_o)
  else $error("sdr_ing_frame: release withdrawn while stalled");
  a_rel_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rel_stall |=> $stable(rel_o))
  else $error("sdr_ing_frame: release changed while stalled");
`endif

endmodule
