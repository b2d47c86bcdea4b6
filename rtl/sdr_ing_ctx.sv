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
    // configuration and time
    input  sdr_now_t                          now_i,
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

  localparam int unsigned WORD_W = 9;
  localparam int unsigned OUT_W = 3;

  localparam int unsigned FIFO_BEATS = SLOW ? CFG.rx_fifo_beats_1g : CFG.rx_fifo_beats;
  // beats of 256 bits packed ahead of the write merge, and frames held
  localparam int unsigned BANKS = SLOW ? 1 : 2;
  localparam int unsigned SLOTS = SLOW ? 1 : 2;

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

  logic bank_store;
  logic [OUT_W-1:0] wr_out;
  logic [OUT_W-1:0] link_out;
  sdr_link_t link_in;

  assign bank_store = go && write_en && !nocell_now;
  assign wr_push    = bank_store && word_full;
  assign link_in    = '{cell_id: cur_q, next: spare_q};

  sdr_ing_bank #(
      .BANKS(BANKS),
      .OUT_W(OUT_W)
  ) u_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .store_i     (bank_store),
      .push_i      (wr_push),
      .word_i      (word[2:0]),
      .cell_i      (cell_now),
      .data_i      (beat.data),
      .busy_o      (bank_busy),
      .wr_valid_o  (wr_valid_o),
      .wr_ready_i  (wr_ready_i),
      .wr_o        (wr_o),
      .link_push_i (link_push),
      .link_i      (link_in),
      .link_room_o (lq_ready),
      .link_valid_o(link_valid_o),
      .link_ready_i(link_ready_i),
      .link_o      (link_o),
      .wr_done_i   (wr_done_i),
      .link_done_i (link_done_i),
      .wr_out_o    (wr_out),
      .link_out_o  (link_out)
  );

  // ===========================================================================
  // Frame end
  // ===========================================================================

  sdr_drop_e end_reason;
  logic [SDR_CELL_W-1:0] end_head;
  logic [SDR_CELL_W-1:0] end_tail;
  logic [SDR_NCELL_W-1:0] end_ncells;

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
    end_head   = '0;
    end_tail   = '0;
    end_ncells = '0;
    if (cut) begin
      end_head   = head_q;
      end_tail   = cur_q;
      end_ncells = ncells_q;
    end else if (take) begin
      end_head   = head_now;
      end_tail   = cell_now;
      end_ncells = ncells_now;
    end
  end

  assign end_o = end_load;
  assign end_cells_o = end_ncells;

  // ===========================================================================
  // Frame slots and completion
  // ===========================================================================

  sdr_ing_frame #(
      .CFG        (CFG),
      .PORT       (PORT),
      .PREEMPTABLE(PREEMPTABLE),
      .SLOTS      (SLOTS),
      .WORD_W     (WORD_W),
      .OUT_W      (OUT_W)
  ) u_frame (
      .clk            (clk),
      .rst_n          (rst_n),
      .first_i        (in_take && in_sof_i),
      .stamp_i        (in_take && in_stamp),
      .in_directed_i  (in_directed_i),
      .in_dst_mask_i  (in_dst_mask_i),
      .in_cls_i       (in_cls_i),
      .in_ts_req_i    (in_ts_req_i),
      .in_cookie_i    (in_cookie_i),
      .now_i          (now_i),
      .rtag_etype_i   (rtag_etype_i),
      .pvid_i         (pvid_i),
      .def_pcp_i      (def_pcp_i),
      .rx_latency_ns_i(rx_latency_ns_i),
      .go_i           (go),
      .start_i        (start),
      .take_i         (take),
      .word_i         (word),
      .data_i         (beat.data),
      .end_i          (end_load),
      .end_head_i     (end_head),
      .end_tail_i     (end_tail),
      .end_ncells_i   (end_ncells),
      .end_len_i      (len_now[SDR_LEN_W-1:0]),
      .end_reason_i   (end_reason),
      .frame_open_i   (state_q == ST_FRAME),
      .slot_wait_o    (slot_wait),
      .wr_out_i       (wr_out),
      .link_out_i     (link_out),
      .wr_done_i      (wr_done_i),
      .link_done_i    (link_done_i),
      .rel_valid_o    (rel_valid_o),
      .rel_ready_i    (rel_ready_i),
      .rel_o          (rel_o),
      .desc_valid_o   (desc_valid_o),
      .desc_ready_i   (desc_ready_i),
      .desc_o         (desc_o),
      .evt_valid_o    (evt_valid_o),
      .evt_ready_i    (evt_ready_i),
      .evt_o          (evt_o)
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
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
  a_ncells_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(ncells_q) <= SDR_MAX_FRAME / SDR_CELL_BYTES)
  else $error("sdr_ing_ctx: too many cells for one frame");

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
  a_good_stamped :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_load && (end_reason == SDR_DROP_NONE) |-> beat.stamped)
  else $error("sdr_ing_ctx: forwarded frame without a last-beat stamp");
`endif

endmodule
