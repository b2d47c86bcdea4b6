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
    input  logic                              pool_free_i,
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
  // beats of 256 bits packed ahead of the write merge, and frames held
  localparam int unsigned BANKS = SLOW ? 1 : 2;
  localparam int unsigned SLOTS = SLOW ? 1 : 2;
  localparam bit IS_CPU = (PORT == SDR_PORT_W'(CFG.cpu_port));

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
    if (in_take && in_sof_i) begin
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
  logic slot_wait;
  logic end_load;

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
  logic bank_busy;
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
  assign stall = (write_en && bank_busy) || (need_link && !lq_ready) ||
      (need_cell && room_wait_i) || ((start || (junk && beat.last)) && slot_wait);

  // A missing spare while the pool still holds cells is a wait, not a drop.
  // The cache can run dry for a few cycles while the free list refills it.
  assign cell_wait = need_cell && room_i && !spare_valid_q && (free_valid_i || pool_free_i);
  assign go = head_valid && !stall && !cell_wait;
  assign open = go && need_cell && room_i && spare_valid_q;
  assign nocell_now = need_cell && !(room_i && spare_valid_q);
  assign head_pop = go && !cut;
  assign end_load = go && ends;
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
  // Write banks and link queue
  // ===========================================================================

  // Words are packed in place into a bank, which is offered to the write
  // merge once it holds a whole beat. A 10 GbE context fills one bank while
  // the other waits for the merge.
  logic [BANKS-1:0][WORDS-1:0][SDR_MAC_DATA_W-1:0] bank_q;
  logic [BANKS-1:0][SDR_BUF_ADDR_W-1:0] bank_addr_q;
  logic [BANKS-1:0][WORDS-1:1] bank_keep_q;
  logic [BANKS-1:0] bank_full_q;
  logic bank_fill_q;
  logic bank_drain_q;
  logic bank_store;
  logic bank_taken;

  assign bank_busy  = bank_full_q[bank_fill_q];
  assign bank_store = go && write_en && !nocell_now;
  assign wr_push    = bank_store && word_full;
  assign bank_taken = wr_valid_o && wr_ready_i;

  always_ff @(posedge clk) begin
    if (bank_store) begin
      bank_q[bank_fill_q][word[1:0]] <= beat.data;
    end
    if (wr_push) begin
      bank_addr_q[bank_fill_q] <= {cell_now, word[2]};
      for (int i = 1; i < WORDS; i++) begin
        bank_keep_q[bank_fill_q][i] <= (i <= 32'(word[1:0]));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_full_q  <= '0;
      bank_fill_q  <= 1'b0;
      bank_drain_q <= 1'b0;
    end else begin
      if (wr_push) begin
        bank_full_q[bank_fill_q] <= 1'b1;
        bank_fill_q <= (BANKS > 1) ? !bank_fill_q : 1'b0;
      end
      if (bank_taken) begin
        bank_full_q[bank_drain_q] <= 1'b0;
        bank_drain_q <= (BANKS > 1) ? !bank_drain_q : 1'b0;
      end
    end
  end

  // words past the last one of a frame are written as zero
  always_comb begin
    wr_o.addr = bank_addr_q[bank_drain_q];
    wr_o.data[SDR_MAC_DATA_W-1:0] = bank_q[bank_drain_q][0];
    for (int i = 1; i < WORDS; i++) begin
      wr_o.data[i*SDR_MAC_DATA_W+:SDR_MAC_DATA_W] =
          bank_keep_q[bank_drain_q][i] ? bank_q[bank_drain_q][i] : '0;
    end
  end

  assign wr_valid_o = bank_full_q[bank_drain_q];

  sdr_link_t link_in;

  assign link_in.cell_id = cur_q;
  assign link_in.next = spare_q;

  // a frame opens a cell at most every eight beats, so one link slot is enough
  sdr_fifo #(
      .T    (sdr_link_t),
      .DEPTH(1)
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

  assign slot_wait = busy_q[fill_q];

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

      if (go && start) begin
        busy_q[fill_q] <= 1'b1;
      end

      // a frame waits for the writes and links still queued when it ends
      if (end_load) begin
        busy_q[fill_q]      <= 1'b1;
        ended_q[fill_q]     <= 1'b1;
        wr_wait_q[fill_q]   <= wr_out_d;
        link_wait_q[fill_q] <= link_out_d;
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
    if (go && take && (word == WORD_W'(1))) begin
      type12_q <= {bytes[4], bytes[5]};
      tci_q <= {bytes[6][7:5], bytes[6][3:0], bytes[7]};
    end
  end

  // ===========================================================================
  // Frame fields
  // ===========================================================================

  chain_t end_chain;
  sdr_drop_e end_reason;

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

  // A stamped last beat belongs to the frame open in the fill slot, because
  // that frame's first beat has left the beat FIFO. After a core reset a
  // discarded run of beats can carry a stamp too, and it must not reach a
  // slot that waits to leave.
  for (genvar i = 0; i < SLOTS; i++) begin : g_slot
    frame_t frame_q;
    logic   fill;

    assign fill = (fill_q == 1'(i));

    always_ff @(posedge clk) begin
      if (fill && in_take && in_stamp && !ended_q[i]) begin
        frame_q.stamp <= '{sched: now_i.sched, mono: now_i.mono};
      end

      if (fill && go && start) begin
        frame_q.rx_ts <= first_ts;
      end

      if (fill && go && take) begin
        if (word == WORD_W'(0)) begin
          frame_q.da <= {bytes[0], bytes[1], bytes[2], bytes[3], bytes[4], bytes[5]};
          frame_q.sa[47:32] <= {bytes[6], bytes[7]};
        end
        if (word == WORD_W'(1)) begin
          frame_q.sa[31:0] <= {bytes[0], bytes[1], bytes[2], bytes[3]};
        end
        if (word == WORD_W'(2)) begin
          frame_q.vlan_tagged <= ctag;
          frame_q.vid <= ctag ? tci_q[SDR_VID_W-1:0] : pvid_i;
          frame_q.pcp <= ctag ? tci_q[SDR_VID_W+:SDR_PCP_W] : def_pcp_i;
          frame_q.rtag <= rtag;
          frame_q.seq <= rtag ? seq : '0;
          frame_q.etype <= etype;
          frame_q.ptp <= (etype == SDR_ETYPE_PTP);
        end
      end

      if (fill && end_load) begin
        frame_q.chain  <= end_chain;
        frame_q.reason <= end_reason;
      end
    end

    assign slots[i] = frame_q;
  end

  // CPU metadata, kept only where the port carries it
  meta_t done_meta;

  if (IS_CPU) begin : g_meta
    meta_t [SLOTS-1:0] slot_meta_q;

    always_ff @(posedge clk) begin
      if (go && start) begin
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
  a_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) bank_store |-> !bank_full_q[bank_fill_q])
  else $error("sdr_ing_ctx: word packed into a bank still waiting for the merge");
  a_link_queue_push :
  assert property (@(posedge clk) disable iff (!rst_n) link_push |-> lq_ready)
  else $error("sdr_ing_ctx: link queue overflow");
  a_evt_queue_push :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> eq_ready)
  else $error("sdr_ing_ctx: event queue overflow");
  a_end_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_load |-> !ended_q[fill_q] && (busy_q[fill_q] == (state_q == ST_FRAME)))
  else $error("sdr_ing_ctx: frame ended into a slot that is not its own");
  a_open_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == ST_FRAME) |-> busy_q[fill_q] && !ended_q[fill_q])
  else $error("sdr_ing_ctx: open frame without an open slot");
  a_retire_ended :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> ended_q[drain_q])
  else $error("sdr_ing_ctx: slot released before its frame ended");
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
      desc_push |-> (done.chain.len >= SDR_LEN_W'(SDR_MIN_FRAME)) &&
      (done.chain.len <= SDR_LEN_W'(SDR_MAX_FRAME)))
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

  // slots whose frame has had its last-beat stamp written
  logic [SLOTS-1:0] stamp_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_seen_q <= '0;
    end else begin
      if (in_take && in_stamp && !ended_q[fill_q]) begin
        stamp_seen_q[fill_q] <= 1'b1;
      end
      if (go && start) begin
        stamp_seen_q[fill_q] <= 1'b0;
      end
    end
  end

  a_slot_stamped :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_load && (end_reason == SDR_DROP_NONE) |-> stamp_seen_q[fill_q])
  else $error("sdr_ing_ctx: forwarded frame without its own last-beat stamp");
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
