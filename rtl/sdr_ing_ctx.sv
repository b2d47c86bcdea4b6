// =============================================================================
// sdr_ing_ctx.sv : one receive context, parse and pack into cells
// =============================================================================

module sdr_ing_ctx
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter logic [SDR_PORT_W-1:0] PORT = '0,
    parameter bit PREEMPTABLE = 1'b0,
    // a 1 GbE context, whose queues are sized for its beat rate
    parameter bit SLOW = 1'b0
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              accept_i,
    // receive beats
    input  logic                              in_valid_i,
    output logic                              in_ready_o,
    input  logic         [SDR_MAC_DATA_W-1:0] in_data_i,
    input  logic         [SDR_MAC_KEEP_W-1:0] in_keep_i,
    input  logic                              in_last_i,
    input  logic                              in_sof_i,
    input  logic                              in_err_i,
    input  logic                              in_directed_i,
    input  logic         [ SDR_MAX_PORTS-1:0] in_dst_mask_i,
    input  logic         [   SDR_CLASS_W-1:0] in_cls_i,
    input  logic                              in_ts_req_i,
    input  logic         [  SDR_COOKIE_W-1:0] in_cookie_i,
    // configuration and time, the step flag of now_i is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdr_now_t                          now_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [     SDR_LEN_W-1:0] max_len_i,
    input  logic         [   SDR_ETYPE_W-1:0] rtag_etype_i,
    input  logic         [     SDR_VID_W-1:0] pvid_i,
    input  logic         [     SDR_PCP_W-1:0] def_pcp_i,
    input  logic         [              15:0] rx_latency_ns_i,
    // cells
    output logic                              spare_req_o,
    input  logic                              spare_gnt_i,
    input  logic         [    SDR_CELL_W-1:0] free_cell_i,
    input  logic                              free_valid_i,
    input  logic                              room_i,
    // the port's last cell may go to the other context, so wait a cycle
    input  logic                              room_wait_i,
    output logic                              need_cell_o,
    output logic                              open_o,
    output logic                              end_o,
    output logic         [   SDR_NCELL_W-1:0] end_cells_o,
    // buffer writes and links, done pulses when the unit output takes them
    output logic                              wr_valid_o,
    input  logic                              wr_ready_i,
    output sdr_wr_beat_t                      wr_o,
    input  logic                              wr_done_i,
    output logic                              link_valid_o,
    input  logic                              link_ready_i,
    output sdr_link_t                         link_o,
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

  localparam int unsigned WORDS = SDR_BEAT_W / SDR_MAC_DATA_W;
  localparam int unsigned WORD_W = 9;
  localparam int unsigned OUT_W = 3;
  localparam int unsigned NS_PER_SEC = 1_000_000_000;

  localparam int unsigned FIFO_BEATS = SLOW ? CFG.rx_fifo_beats_1g : CFG.rx_fifo_beats;
  localparam int unsigned WR_QUEUE = SLOW ? 1 : 2;

  // a frame of at least 60 bytes has at least this many beats
  localparam int unsigned STAMP_BEATS = (SDR_MIN_FRAME + SDR_MAC_KEEP_W - 1) / SDR_MAC_KEEP_W;
  localparam int unsigned IN_BEAT_W = $clog2(STAMP_BEATS);

  if (FIFO_BEATS >= STAMP_BEATS) begin : g_bad_fifo
    $error("sdr_ing_ctx: the beat FIFO must be shorter than a minimum frame");
  end

  typedef struct packed {
    logic [SDR_MAC_DATA_W-1:0] data;
    logic [SDR_MAC_KEEP_W-1:0] keep;
    logic last;
    logic sof;
    logic err;
    logic stamped;
  } beat_t;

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

  // cell chain and length of an ended frame
  typedef struct packed {
    logic [SDR_CELL_W-1:0]  head;
    logic [SDR_CELL_W-1:0]  tail;
    logic [SDR_NCELL_W-1:0] ncells;
    logic [SDR_LEN_W-1:0]   len;
  } chain_t;

  typedef enum logic {
    ST_HUNT,
    ST_FRAME
  } state_e;

  function automatic logic [3:0] keep_bytes(input logic [SDR_MAC_KEEP_W-1:0] keep);
    logic [3:0] count;
    count = 4'd0;
    for (int i = 0; i < SDR_MAC_KEEP_W; i++) begin
      count = count + 4'(keep[i]);
    end
    return count;
  endfunction

  // ===========================================================================
  // Beat FIFO
  // ===========================================================================

  // FIFO fill levels are not used in this module
  /* verilator lint_off PINCONNECTEMPTY */

  beat_t in_beat;
  beat_t beat;
  logic fifo_ready;
  logic head_valid;
  logic head_pop;
  logic in_take;
  logic [IN_BEAT_W-1:0] in_beats_q;
  logic [IN_BEAT_W-1:0] in_beats;
  logic in_stamp;

  // Only a last beat with at least a minimum frame of beats ahead of it
  // can end a frame that is forwarded, so only such a beat takes a stamp.
  assign in_beats = in_sof_i ? '0 : in_beats_q;
  assign in_stamp = in_last_i && (32'(in_beats) == STAMP_BEATS - 1);

  assign in_beat = '{
          data: in_data_i,
          keep: in_keep_i,
          last: in_last_i,
          sof: in_sof_i,
          err: in_err_i,
          stamped: in_stamp
      };

  assign in_ready_o = accept_i && fifo_ready;
  assign in_take = in_valid_i && in_ready_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_beats_q <= '0;
    end else if (in_take) begin
      if (in_last_i) begin
        in_beats_q <= '0;
      end else if (32'(in_beats) != STAMP_BEATS - 1) begin
        in_beats_q <= in_beats + IN_BEAT_W'(1);
      end else begin
        in_beats_q <= in_beats;
      end
    end
  end

  sdr_fifo #(
      .T    (beat_t),
      .DEPTH(FIFO_BEATS)
  ) u_beats (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (in_take),
      .in_ready_o (fifo_ready),
      .in_data_i  (in_beat),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (beat),
      .count_o    ()
  );

  // ===========================================================================
  // Per-frame stamps and CPU metadata
  // ===========================================================================

  // The first-beat time and metadata are kept in one register. A later first
  // beat can overwrite it before this frame's first beat leaves the FIFO only
  // when the frame is shorter than the FIFO, which makes it a runt.
  logic [SDR_TS_W-1:0] first_ts_q;
  meta_t meta_q;

  always_ff @(posedge clk) begin
    if (in_take && in_sof_i) begin
      first_ts_q <= {now_i.sec[1:0], now_i.ns};
      meta_q <= '{
          directed: in_directed_i,
          dst_mask: in_dst_mask_i,
          cls: in_cls_i,
          ts_req: in_ts_req_i,
          cookie: in_cookie_i
      };
    end
  end

  // One last-beat stamp is enough, because two stamped beats are a minimum
  // frame apart and the beat FIFO is shorter than that.
  stamp_t last_stamp;

  always_ff @(posedge clk) begin
    if (in_take && in_stamp) begin
      last_stamp <= '{sched: now_i.sched, mono: now_i.mono};
    end
  end

  // ===========================================================================
  // Frame tracking and packing decisions
  // ===========================================================================

  state_e state_q;
  logic [WORD_W-1:0] word_q;
  logic nocell_q;
  logic over_q;
  logic [SDR_CELL_W-1:0] head_q;
  logic [SDR_CELL_W-1:0] cur_q;
  logic [SDR_NCELL_W-1:0] ncells_q;
  logic spare_valid_q;
  logic [SDR_CELL_W-1:0] spare_q;
  logic [WORDS-2:0][SDR_MAC_DATA_W-1:0] acc_q;
  logic end_valid_q;

  logic start;
  logic cont;
  logic cut;
  logic junk;
  logic take;
  logic [WORD_W-1:0] word;
  logic [3:0] beat_bytes;
  logic [SDR_LEN_W:0] len_now;
  logic [SDR_LEN_W-1:0] max_len_q;
  logic [WORD_W-1:0] limit_word;
  logic [2:0] limit_bytes;
  logic word_past_q;
  logic word_at_q;
  logic tail_past;
  logic over_now;
  logic dropping;
  logic write_en;
  logic need_cell;
  logic need_link;
  logic word_full;
  logic ends;
  logic wq_ready;
  logic lq_ready;
  logic stall;
  logic cell_wait;
  logic go;
  logic open;
  logic nocell_now;
  logic wr_push;
  logic link_push;
  logic [SDR_CELL_W-1:0] cell_now;
  logic [SDR_NCELL_W-1:0] ncells_now;
  logic [SDR_CELL_W-1:0] head_now;

  // a first beat inside a frame cuts that frame and is taken again next cycle
  assign start = head_valid && (state_q == ST_HUNT) && beat.sof;
  assign cont = head_valid && (state_q == ST_FRAME) && !beat.sof;
  assign cut = head_valid && (state_q == ST_FRAME) && beat.sof;
  assign junk = head_valid && (state_q == ST_HUNT) && !beat.sof;
  assign take = start || cont;

  assign word = start ? '0 : word_q;
  // the word count saturates, so an endless frame still reads as oversize
  assign beat_bytes = beat.last ? keep_bytes(beat.keep) : 4'd8;
  assign len_now = (SDR_LEN_W + 1)'({word, 3'b000}) + (SDR_LEN_W + 1)'(beat_bytes);

  // The oversize check compares the word count with the limit a cycle ahead.
  // With MAX = 8 x limit_word + limit_bytes, a beat passes the limit when its
  // word is past limit_word, or at it with more than limit_bytes bytes.
  assign limit_word = WORD_W'(max_len_q[SDR_LEN_W-1:3]);
  assign limit_bytes = max_len_q[2:0];
  assign tail_past = ({1'b0, beat_bytes} > {2'b00, limit_bytes});
  assign over_now = take && (start ? ((limit_word == '0) && tail_past) :
                                     (word_past_q || (word_at_q && tail_past)));
  assign dropping = !start && (nocell_q || over_q);
  assign write_en = take && !dropping && !over_now;
  assign need_cell = write_en && (word[2:0] == 3'd0);
  assign need_link = need_cell && !start;
  assign word_full = beat.last || (word[1:0] == 2'd3);
  assign ends = (take && beat.last) || cut || (junk && beat.last);

  // stalls that do not depend on the cell decision
  assign stall = (write_en && word_full && !wq_ready) || (need_link && !lq_ready) ||
      (ends && end_valid_q) || (need_cell && room_wait_i) || (SLOW && start && end_valid_q);

  // A missing spare while the pool still offers cells is a wait for the take
  // arbiter, not a drop.
  assign cell_wait = need_cell && room_i && !spare_valid_q && free_valid_i;
  assign go = head_valid && !stall && !cell_wait;
  assign open = go && need_cell && room_i && spare_valid_q;
  assign nocell_now = need_cell && !(room_i && spare_valid_q);
  assign head_pop = go && !cut;
  assign wr_push = go && write_en && !nocell_now && word_full;
  assign link_push = open && need_link;

  assign cell_now = open ? spare_q : cur_q;
  assign ncells_now = (start ? '0 : ncells_q) + SDR_NCELL_W'(open);
  assign head_now = start ? spare_q : head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= ST_HUNT;
      word_q   <= '0;
      nocell_q <= 1'b0;
      over_q   <= 1'b0;
      ncells_q <= '0;
    end else if (go) begin
      if (cut || (take && beat.last)) begin
        state_q <= ST_HUNT;
      end else if (start) begin
        state_q <= ST_FRAME;
      end

      if (take) begin
        if (word != '1) begin
          word_q <= word + WORD_W'(1);
        end
        nocell_q <= (nocell_q && !start) || nocell_now;
        over_q   <= (over_q && !start) || over_now;
        ncells_q <= ncells_now;
      end
    end
  end

  // a copy of the limit per context keeps its fanout small
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_len_q <= SDR_LEN_W'(SDR_MAX_FRAME);
    end else begin
      max_len_q <= max_len_i;
    end
  end

  // word flags for the next cycle, chosen late by go from compares of
  // registers only
  logic [WORD_W-1:0] word_step;
  logic advance;

  assign word_step = (word_q != '1) ? word_q + WORD_W'(1) : word_q;
  assign advance   = go && take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_past_q <= 1'b0;
      word_at_q   <= 1'b0;
    end else if (!advance) begin
      word_past_q <= (word_q > limit_word);
      word_at_q   <= (word_q == limit_word);
    end else if (start) begin
      word_past_q <= (limit_word == '0);
      word_at_q   <= (limit_word == WORD_W'(1));
    end else begin
      word_past_q <= (word_step > limit_word);
      word_at_q   <= (word_step == limit_word);
    end
  end

  always_ff @(posedge clk) begin
    if (open) begin
      cur_q <= spare_q;
      if (start) begin
        head_q <= spare_q;
      end
    end
    if (go && write_en && !nocell_now && (word[1:0] != 2'd3)) begin
      acc_q[word[1:0]] <= beat.data;
    end
  end

  // ===========================================================================
  // Spare cell
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_valid_q <= 1'b0;
    end else if (open) begin
      spare_valid_q <= 1'b0;
    end else if (spare_gnt_i) begin
      spare_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (spare_gnt_i) begin
      spare_q <= free_cell_i;
    end
  end

  assign spare_req_o = !spare_valid_q;
  assign need_cell_o = need_cell;
  assign open_o = open;

  // ===========================================================================
  // Write and link queues
  // ===========================================================================

  sdr_wr_beat_t wr_in;
  sdr_link_t link_in;

  always_comb begin
    wr_in.addr = {cell_now, word[2]};
    for (int i = 0; i < WORDS; i++) begin
      if (i == 32'(word[1:0])) begin
        wr_in.data[i*SDR_MAC_DATA_W+:SDR_MAC_DATA_W] = beat.data;
      end else if (i < 32'(word[1:0])) begin
        wr_in.data[i*SDR_MAC_DATA_W+:SDR_MAC_DATA_W] = acc_q[i];
      end else begin
        wr_in.data[i*SDR_MAC_DATA_W+:SDR_MAC_DATA_W] = '0;
      end
    end
  end

  assign link_in.cell_id = cur_q;
  assign link_in.next = spare_q;

  sdr_fifo #(
      .T    (sdr_wr_beat_t),
      .DEPTH(WR_QUEUE)
  ) u_wr_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (wr_push),
      .in_ready_o (wq_ready),
      .in_data_i  (wr_in),
      .out_valid_o(wr_valid_o),
      .out_ready_i(wr_ready_i),
      .out_data_o (wr_o),
      .count_o    ()
  );

  sdr_fifo #(
      .T    (sdr_link_t),
      .DEPTH(2)
  ) u_link_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (link_push),
      .in_ready_o (lq_ready),
      .in_data_i  (link_in),
      .out_valid_o(link_valid_o),
      .out_ready_i(link_ready_i),
      .out_data_o (link_o),
      .count_o    ()
  );

  // writes and links pushed here and not yet taken at the unit outputs
  logic [OUT_W-1:0] wr_out_q;
  logic [OUT_W-1:0] link_out_q;
  logic [OUT_W-1:0] wr_out_d;
  logic [OUT_W-1:0] link_out_d;

  assign wr_out_d   = wr_out_q + OUT_W'(wr_push) - OUT_W'(wr_done_i);
  assign link_out_d = link_out_q + OUT_W'(link_push) - OUT_W'(link_done_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_out_q   <= '0;
      link_out_q <= '0;
    end else begin
      wr_out_q   <= wr_out_d;
      link_out_q <= link_out_d;
    end
  end

  // ===========================================================================
  // Parser
  // ===========================================================================

  logic [SDR_MAC_W-1:0] da_q;
  logic [SDR_MAC_W-1:0] sa_q;
  logic [15:0] type12_q;
  logic [SDR_PCP_W+SDR_VID_W-1:0] tci_q;
  logic vlan_tagged_q;
  logic [SDR_VID_W-1:0] vid_q;
  logic [SDR_PCP_W-1:0] pcp_q;
  logic rtag_q;
  logic [SDR_SEQ_W-1:0] seq_q;
  logic [SDR_ETYPE_W-1:0] etype_q;
  logic ptp_q;

  logic [7:0][7:0] bytes;
  logic ctag;
  logic rtag;
  logic [SDR_SEQ_W-1:0] seq;
  logic [SDR_ETYPE_W-1:0] etype;

  assign bytes = beat.data;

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
    if (go && take) begin
      if (word == WORD_W'(0)) begin
        da_q <= {bytes[0], bytes[1], bytes[2], bytes[3], bytes[4], bytes[5]};
        sa_q[47:32] <= {bytes[6], bytes[7]};
      end
      if (word == WORD_W'(1)) begin
        sa_q[31:0] <= {bytes[0], bytes[1], bytes[2], bytes[3]};
        type12_q <= {bytes[4], bytes[5]};
        tci_q <= {bytes[6][7:5], bytes[6][3:0], bytes[7]};
      end
      if (word == WORD_W'(2)) begin
        vlan_tagged_q <= ctag;
        vid_q <= ctag ? tci_q[SDR_VID_W-1:0] : pvid_i;
        pcp_q <= ctag ? tci_q[SDR_VID_W+:SDR_PCP_W] : def_pcp_i;
        rtag_q <= rtag;
        seq_q <= rtag ? seq : '0;
        etype_q <= etype;
        ptp_q <= (etype == SDR_ETYPE_PTP);
      end
    end
  end

  // ===========================================================================
  // Timestamp and CPU metadata
  // ===========================================================================

  // The first beat reaches this interface RX latency after it crossed the
  // wire, so the latency is subtracted. The subtract and the borrow from the
  // seconds take one cycle each, and frames that reach a descriptor have at
  // least eight beats, so the result is ready.
  logic [SDR_NS_W:0] ts_sum_q;
  logic [1:0] ts_sec_q;
  logic [SDR_TS_W-1:0] rx_ts_q;
  logic [SDR_NS_W-1:0] ts_wrapped;
  logic directed_q;
  logic [SDR_MAX_PORTS-1:0] dst_mask_q;
  logic [SDR_CLASS_W-1:0] cls_q;
  logic ts_req_q;
  logic [SDR_COOKIE_W-1:0] cookie_q;

  assign ts_wrapped = ts_sum_q[SDR_NS_W-1:0] + SDR_NS_W'(NS_PER_SEC);

  always_ff @(posedge clk) begin
    if (go && start) begin
      ts_sum_q <= (SDR_NS_W + 1)'(first_ts_q[SDR_NS_W-1:0]) - (SDR_NS_W + 1)'(rx_latency_ns_i);
      ts_sec_q <= first_ts_q[SDR_NS_W+:2];
      directed_q <= meta_q.directed;
      dst_mask_q <= meta_q.dst_mask;
      cls_q <= meta_q.cls;
      ts_req_q <= meta_q.ts_req;
      cookie_q <= meta_q.cookie;
    end
    if (ts_sum_q[SDR_NS_W]) begin
      rx_ts_q <= {ts_sec_q - 2'd1, ts_wrapped};
    end else begin
      rx_ts_q <= {ts_sec_q, ts_sum_q[SDR_NS_W-1:0]};
    end
  end

  // ===========================================================================
  // Frame end register
  // ===========================================================================

  sdr_desc_t frame_desc;
  sdr_desc_t end_view;
  sdr_drop_e end_reason_q;
  logic [OUT_W-1:0] wr_wait_q;
  logic [OUT_W-1:0] link_wait_q;
  chain_t end_chain;
  sdr_drop_e end_reason;
  logic end_load;
  logic end_good;
  logic end_ready;
  logic waits_done;
  logic eq_ready;
  logic retire;

  assign end_load = go && ends;

  always_comb begin
    if (cut || junk) begin
      end_reason = SDR_DROP_CUT;
    end else if (beat.err) begin
      end_reason = SDR_DROP_MAC_ERR;
    end else if ((nocell_q && !start) || nocell_now) begin
      end_reason = SDR_DROP_NO_CELL;
    end else if (len_now < (SDR_LEN_W + 1)'(SDR_MIN_FRAME)) begin
      end_reason = SDR_DROP_RUNT;
    end else if ((over_q && !start) || over_now) begin
      end_reason = SDR_DROP_OVERSIZE;
    end else begin
      end_reason = SDR_DROP_NONE;
    end
  end

  // the fields held in the parser, time and stamp registers
  always_comb begin
    frame_desc = '0;
    frame_desc.src_port = PORT;
    frame_desc.src_pre = PREEMPTABLE;
    frame_desc.da = da_q;
    frame_desc.sa = sa_q;
    frame_desc.vlan_tagged = vlan_tagged_q;
    frame_desc.vid = vid_q;
    frame_desc.pcp = pcp_q;
    frame_desc.rtag = rtag_q;
    frame_desc.rtag_seq = seq_q;
    frame_desc.etype = etype_q;
    frame_desc.ptp = ptp_q;
    frame_desc.cpu_directed = directed_q;
    frame_desc.cpu_mask = dst_mask_q;
    frame_desc.cpu_class = cls_q;
    frame_desc.ts_req = ts_req_q;
    frame_desc.cookie = cookie_q;
    frame_desc.rx_ts = rx_ts_q;
    frame_desc.rx_sched = last_stamp.sched;
    frame_desc.rx_mono = last_stamp.mono;
  end

  always_comb begin
    end_chain = '0;
    if (cut) begin
      end_chain.head   = head_q;
      end_chain.tail   = cur_q;
      end_chain.ncells = ncells_q;
    end else if (take) begin
      end_chain.head   = head_now;
      end_chain.tail   = cell_now;
      end_chain.ncells = ncells_now;
    end
    end_chain.len = len_now[SDR_LEN_W-1:0];
  end

  assign end_o = end_load;
  assign end_cells_o = end_chain.ncells;

  always_ff @(posedge clk) begin
    if (end_load) begin
      end_reason_q <= end_reason;
    end
  end

  // A 1 GbE context keeps only the cell chain and length of an ended frame.
  // Its next frame waits to start until the end register is free, so the
  // parser, time and stamp registers still hold the rest. At 1 Gb/s the gap
  // and the beat FIFO in front of the next frame cover that wait.
  if (SLOW) begin : g_end_chain
    chain_t end_chain_q;

    always_ff @(posedge clk) begin
      if (end_load) begin
        end_chain_q <= end_chain;
      end
    end

    always_comb begin
      end_view = frame_desc;
      end_view.head = end_chain_q.head;
      end_view.tail = end_chain_q.tail;
      end_view.ncells = end_chain_q.ncells;
      end_view.len = end_chain_q.len;
    end
  end else begin : g_end_whole
    sdr_desc_t end_desc_q;

    always_ff @(posedge clk) begin
      if (end_load) begin
        end_desc_q        <= frame_desc;
        end_desc_q.head   <= end_chain.head;
        end_desc_q.tail   <= end_chain.tail;
        end_desc_q.ncells <= end_chain.ncells;
        end_desc_q.len    <= end_chain.len;
      end
    end

    assign end_view = end_desc_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_q <= 1'b0;
      wr_wait_q   <= '0;
      link_wait_q <= '0;
    end else if (end_load) begin
      end_valid_q <= 1'b1;
      wr_wait_q   <= wr_out_d;
      link_wait_q <= link_out_d;
    end else begin
      if (retire) begin
        end_valid_q <= 1'b0;
      end
      if (wr_done_i && (wr_wait_q != '0)) begin
        wr_wait_q <= wr_wait_q - OUT_W'(1);
      end
      if (link_done_i && (link_wait_q != '0)) begin
        link_wait_q <= link_wait_q - OUT_W'(1);
      end
    end
  end

  // ===========================================================================
  // Descriptor, release and count event
  // ===========================================================================

  // The frame leaves only after its last write and link were taken, so its
  // cells are complete before anyone reads or frees them.
  assign end_good   = (end_reason_q == SDR_DROP_NONE);
  assign waits_done = (wr_wait_q == '0) && (link_wait_q == '0);
  assign end_ready  = end_valid_q && waits_done && eq_ready;

  logic desc_push;
  logic quiet_drop;
  sdr_cnt_evt_t evt_in;

  assign rel_valid_o = end_ready && !end_good && (end_view.ncells != '0);
  assign quiet_drop = end_ready && !end_good && (end_view.ncells == '0);
  assign retire = desc_push || (rel_valid_o && rel_ready_i) || quiet_drop;

  assign rel_o.head = end_view.head;
  assign rel_o.tail = end_view.tail;
  assign rel_o.ncells = end_view.ncells;

  always_comb begin
    evt_in = '0;
    evt_in.valid = 1'b1;
    evt_in.port = PORT;
    if (end_good) begin
      evt_in.kind  = SDR_EVT_RX;
      evt_in.drop  = SDR_DROP_NONE;
      evt_in.bytes = end_view.len;
    end else begin
      evt_in.kind = SDR_EVT_DROP;
      evt_in.drop = end_reason_q;
    end
  end

  // A 10 GbE context keeps one descriptor waiting for the arbiter while the end
  // register holds the next frame. A 1 GbE frame lasts longer than a full
  // arbiter round, so there the end register is offered directly.
  if (SLOW) begin : g_desc_direct
    assign desc_valid_o = end_ready && end_good;
    assign desc_o = end_view;
    assign desc_push = desc_valid_o && desc_ready_i;
  end else begin : g_desc_slot
    logic desc_slot_q;
    sdr_desc_t desc_slot_data_q;

    assign desc_push = end_ready && end_good && !desc_slot_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        desc_slot_q <= 1'b0;
      end else if (desc_push) begin
        desc_slot_q <= 1'b1;
      end else if (desc_ready_i) begin
        desc_slot_q <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (desc_push) begin
        desc_slot_data_q <= end_view;
      end
    end

    assign desc_valid_o = desc_slot_q;
    assign desc_o = desc_slot_data_q;
  end

  sdr_fifo #(
      .T    (sdr_cnt_evt_t),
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
      .out_data_o (evt_o),
      .count_o    ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic rel_stall;

  assign rel_stall = rel_valid_o && !rel_ready_i;

  a_no_input_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !accept_i |-> !in_ready_o)
  else $error("sdr_ing_ctx: ready before initialization");
  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid_i && in_ready_o |-> (in_last_i ? ((in_keep_i & (in_keep_i + 8'd1)) == '0) &&
      in_keep_i[0] : (in_keep_i == '1)))
  else $error("sdr_ing_ctx: tkeep not contiguous");
  a_open_has_spare :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> spare_valid_q)
  else $error("sdr_ing_ctx: cell opened without a spare");
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) spare_gnt_i |-> spare_req_o)
  else $error("sdr_ing_ctx: spare granted without request");
  a_wr_queue_push :
  assert property (@(posedge clk) disable iff (!rst_n) wr_push |-> wq_ready)
  else $error("sdr_ing_ctx: write queue overflow");
  a_link_queue_push :
  assert property (@(posedge clk) disable iff (!rst_n) link_push |-> lq_ready)
  else $error("sdr_ing_ctx: link queue overflow");
  a_evt_queue_push :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> eq_ready)
  else $error("sdr_ing_ctx: event queue overflow");
  a_end_free :
  assert property (@(posedge clk) disable iff (!rst_n) end_load |-> !end_valid_q)
  else $error("sdr_ing_ctx: frame end register overwritten");
  a_wr_out_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(wr_done_i && (wr_out_q == '0) && !wr_push) && (wr_out_q <= OUT_W'(4)))
  else $error("sdr_ing_ctx: write tracking out of range");
  a_link_out_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(link_done_i && (link_out_q == '0) && !link_push) && (link_out_q <= OUT_W'(4)))
  else $error("sdr_ing_ctx: link tracking out of range");
  a_ncells_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(ncells_q) <= SDR_MAX_FRAME / SDR_CELL_BYTES)
  else $error("sdr_ing_ctx: too many cells for one frame");
  a_desc_only_good :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_push |-> (end_view.len >= SDR_LEN_W'(SDR_MIN_FRAME)) &&
      (end_view.len <= SDR_LEN_W'(SDR_MAX_FRAME)))
  else $error("sdr_ing_ctx: descriptor for a frame out of length range");
  // stamped last beats taken and not yet left the beat FIFO
  logic [2:0] stamps_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamps_held_q <= '0;
    end else begin
      stamps_held_q <= stamps_held_q + 3'(in_take && in_stamp) -
          3'(head_pop && beat.last && beat.stamped);
    end
  end

  a_one_stamp :
  assert property (@(posedge clk) disable iff (!rst_n) stamps_held_q <= 3'd1)
  else $error("sdr_ing_ctx: last-beat stamp overwritten before its frame ended");
  if (SLOW) begin : g_frame_held
    a_frame_held :
    assert property (@(posedge clk) disable iff (!rst_n) end_valid_q |-> !(go && start))
    else $error("sdr_ing_ctx: next frame started while the ended one still needs its fields");
  end
  a_good_stamped :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_load && (end_reason == SDR_DROP_NONE) |-> beat.stamped)
  else $error("sdr_ing_ctx: forwarded frame without a last-beat stamp");
  a_desc_pop :
  assert property (@(posedge clk) disable iff (!rst_n) desc_ready_i |-> desc_valid_o)
  else $error("sdr_ing_ctx: descriptor popped while empty");
  a_rel_held :
  assert property (@(posedge clk) disable iff (!rst_n) rel_stall |=> rel_valid_o)
  else $error("sdr_ing_ctx: release withdrawn while stalled");
  a_rel_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rel_stall |=> $stable(rel_o))
  else $error("sdr_ing_ctx: release changed while stalled");
`endif

endmodule
