// =============================================================================
// sdr_egress_ctx.sv : egress context FIFO, tag editor and unpacker
// =============================================================================

module sdr_egress_ctx
  import sdr_pkg::*;
#(
    parameter int unsigned FIFO_BEATS = 4,
    parameter bit IS_CPU = 1'b0,
    localparam int unsigned BYTES = SDR_BEAT_BYTES
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic             [   SDR_ETYPE_W-1:0] rtag_etype_i,
    input  logic                                  vlan_strip_i,
    input  logic                                  rd_valid_i,
    // beat fields other than data, flags and the editing metadata are unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdr_rd_beat_t                          rd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                  credit_o,
    output logic                                  tx_valid_o,
    output logic             [SDR_MAC_DATA_W-1:0] tx_data_o,
    output logic             [SDR_MAC_KEEP_W-1:0] tx_keep_o,
    output logic                                  tx_last_o,
    output sdr_cpu_tx_user_t                      tx_user_o,
    input  logic                                  tx_ready_i,
    output logic                                  tx_ts_req_o,
    output logic             [  SDR_COOKIE_W-1:0] tx_cookie_o,
    output logic                                  done_o,
    output logic             [     SDR_LEN_W-1:0] done_bytes_o
);

  // ===========================================================================
  // Types
  // ===========================================================================

  localparam int unsigned COUNT_W = $clog2(FIFO_BEATS + 1);
  localparam int unsigned LEFT_W = SDR_LEN_W + 1;
  localparam int unsigned BEAT_CNT_W = $clog2(BYTES + 1);

  // Net byte shift of the stream behind the edited header. Positive codes
  // remove bytes (strip, pop), negative ones insert them (push).
  typedef enum logic [2:0] {
    SHIFT_0  = 3'd0,
    SHIFT_4  = 3'd1,
    SHIFT_6  = 3'd2,
    SHIFT_10 = 3'd3,
    SHIFT_M2 = 3'd4,
    SHIFT_M6 = 3'd5
  } shift_e;

  typedef struct packed {
    logic [SDR_BEAT_W-1:0] data;
    logic sof;
    logic eof;
  } entry_t;

  // per-frame fields, kept once per frame beside the beat FIFO
  typedef struct packed {
    shift_e shift;
    logic vlan_keep;
    logic push;
    logic rewrite;
    logic [SDR_SEQ_W-1:0] seq;
    logic [SDR_LEN_W-1:0] len_out;
    logic [SDR_LEN_W-1:0] len_pad;
    logic ts_req;
    logic [SDR_COOKIE_W-1:0] cookie;
  } frame_t;

  // A frame takes at least two beats, so the FIFO holds the first beats of
  // at most half its depth in frames.
  localparam int unsigned FRAME_SLOTS = (FIFO_BEATS + 1) / 2;

  function automatic logic is_insert(input shift_e shift);
    return shift == SHIFT_M2 || shift == SHIFT_M6;
  endfunction

  // ===========================================================================
  // Edit decode and beat FIFO
  // ===========================================================================

  entry_t in_entry;
  entry_t head;
  frame_t in_frame;
  frame_t frame;
  sdr_cpu_tx_user_t frame_user;
  logic head_valid;
  logic fifo_ready;
  logic frame_ready;
  logic frame_valid;
  logic [COUNT_W-1:0] fifo_count;
  logic pop;
  logic start;

  always_comb begin
    logic strip;
    logic pop_tag;
    logic push_tag;
    logic [SDR_LEN_W-1:0] len_out;

    strip = vlan_strip_i && rd_i.meta.edit.vlan_tagged;
    pop_tag = rd_i.meta.edit.rtag_pop && rd_i.meta.edit.rtag_present;
    push_tag = rd_i.meta.edit.rtag_push && !pop_tag;

    in_entry.data = rd_i.data;
    in_entry.sof = rd_i.sof;
    in_entry.eof = rd_i.eof;
    in_frame.vlan_keep = rd_i.meta.edit.vlan_tagged && !strip;
    in_frame.push = push_tag;
    in_frame.rewrite = rd_i.meta.edit.rtag_rewrite && rd_i.meta.edit.rtag_present
        && !pop_tag && !push_tag;
    in_frame.seq = rd_i.meta.edit.seq;
    in_frame.ts_req = rd_i.meta.ts_req && !IS_CPU;
    in_frame.cookie = IS_CPU ? '0 : rd_i.meta.cookie;

    case ({
      strip, pop_tag, push_tag
    })
      3'b100:  in_frame.shift = SHIFT_4;
      3'b010:  in_frame.shift = SHIFT_6;
      3'b110:  in_frame.shift = SHIFT_10;
      3'b001:  in_frame.shift = SHIFT_M6;
      3'b101:  in_frame.shift = SHIFT_M2;
      default: in_frame.shift = SHIFT_0;
    endcase

    len_out = rd_i.meta.len
        - (strip ? SDR_LEN_W'(SDR_VLAN_TAG_BYTES) : '0)
        - (pop_tag ? SDR_LEN_W'(SDR_RTAG_BYTES) : '0)
        + (push_tag ? SDR_LEN_W'(SDR_RTAG_BYTES) : '0);
    in_frame.len_out = len_out;
    in_frame.len_pad = (len_out < SDR_LEN_W'(SDR_MIN_FRAME)) ? SDR_LEN_W'(SDR_MIN_FRAME) : len_out;

  end

  sdr_fifo #(
      .T    (entry_t),
      .DEPTH(FIFO_BEATS)
  ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (rd_valid_i),
      .in_ready_o (fifo_ready),
      .in_data_i  (in_entry),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o (head),
      .count_o    (fifo_count)
  );

  sdr_fifo #(
      .T    (frame_t),
      .DEPTH(FRAME_SLOTS)
  ) u_frame_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (rd_valid_i && rd_i.sof),
      .in_ready_o (frame_ready),
      .in_data_i  (in_frame),
      .out_valid_o(frame_valid),
      .out_ready_i(start),
      .out_data_o (frame),
      .count_o    ()
  );

  // the CPU metadata exists on the CPU context only
  if (IS_CPU) begin : g_cpu_user
    sdr_cpu_tx_user_t in_user;

    assign in_user = '{
            sof: 1'b1,
            err: 1'b0,
            src_port: rd_i.meta.src_port,
            reason: rd_i.meta.reason,
            handle_valid: rd_i.meta.handle_valid,
            handle: rd_i.meta.handle,
            rx_ts: rd_i.meta.rx_ts
        };

    sdr_fifo #(
        .T    (sdr_cpu_tx_user_t),
        .DEPTH(FRAME_SLOTS)
    ) u_user_fifo (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush_i    (1'b0),
        .in_valid_i (rd_valid_i && rd_i.sof),
        .in_ready_o (),
        .in_data_i  (in_user),
        .out_valid_o(),
        .out_ready_i(start),
        .out_data_o (frame_user),
        .count_o    ()
    );
  end else begin : g_mac_user
    assign frame_user = '{
            sof: 1'b1,
            err: 1'b0,
            src_port: '0,
            reason: SDR_REASON_FORWARD,
            handle_valid: 1'b0,
            handle: '0,
            rx_ts: '0
        };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_o <= 1'b0;
    end else begin
      credit_o <= pop;
    end
  end

  // ===========================================================================
  // Tag editor
  // ===========================================================================

  // Every output beat is a 32-byte window of the previous and the current
  // input beat at the frame's fixed shift. The first output beat then takes
  // the addresses, a kept VLAN tag and a pushed or rewritten R-TAG from the
  // header beat, and bytes past the edited length are cleared for padding.
  // Words go to the output register straight from the window, and the input
  // beat leaves the FIFO with the last word taken from it.

  logic active_q;
  logic in_done_q;
  logic first_q;
  shift_e shift_q;
  logic vlan_keep_q;
  logic push_q;
  logic rewrite_q;
  logic [SDR_SEQ_W-1:0] seq_q;
  logic ts_req_q;
  logic [SDR_COOKIE_W-1:0] cookie_q;
  sdr_cpu_tx_user_t user_q;
  logic [SDR_LEN_W-1:0] len_pad_q;
  logic [SDR_LEN_W-1:0] pad_left_q;
  logic signed [LEFT_W-1:0] data_left_q;
  logic [SDR_BEAT_W-1:0] prev_q;
  logic [1:0] word_q;
  logic out_valid_q;
  logic [SDR_MAC_DATA_W-1:0] out_data_q;
  logic [SDR_MAC_KEEP_W-1:0] out_keep_q;
  logic out_last_q;
  sdr_cpu_tx_user_t out_user_q;
  logic [SDR_LEN_W-1:0] out_len_q;

  logic beat_ready;
  logic out_free;
  logic move;
  logic beat_done;
  logic emit_last;
  logic start_prime;
  logic [1:0] last_word;
  logic word_last;
  logic [3:0] word_bytes;
  // the top two bytes of the window are never selected
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*SDR_BEAT_W-1:0] window;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SDR_BEAT_W-1:0] shifted;
  logic [SDR_BEAT_W-1:0] header;
  logic [BYTES-1:0][7:0] edited;
  logic [BEAT_CNT_W-1:0] emit_bytes;

  assign start = !active_q && head_valid && frame_valid;
  assign start_prime = start && !is_insert(frame.shift);
  assign emit_last = pad_left_q <= SDR_LEN_W'(BYTES);
  assign emit_bytes = emit_last ? BEAT_CNT_W'(pad_left_q) : BEAT_CNT_W'(BYTES);
  assign last_word = 2'((emit_bytes - BEAT_CNT_W'(1)) >> 3);
  assign word_last = (word_q == last_word);
  assign word_bytes = 4'(emit_bytes - BEAT_CNT_W'({word_q, 3'b000}));

  assign beat_ready = active_q && (in_done_q || head_valid);
  assign out_free = !out_valid_q || tx_ready_i;
  assign move = beat_ready && out_free;
  assign beat_done = move && word_last;
  assign pop = start_prime || (beat_done && !in_done_q);

  // byte-lane realignment
  assign window = {in_done_q ? '0 : head.data, prev_q};

  always_comb begin
    case (shift_q)
      SHIFT_4:  shifted = window[8*4+:SDR_BEAT_W];
      SHIFT_6:  shifted = window[8*6+:SDR_BEAT_W];
      SHIFT_10: shifted = window[8*10+:SDR_BEAT_W];
      SHIFT_M2: shifted = window[8*(BYTES-2)+:SDR_BEAT_W];
      SHIFT_M6: shifted = window[8*(BYTES-6)+:SDR_BEAT_W];
      default:  shifted = window[0+:SDR_BEAT_W];
    endcase
  end

  // header overrides and padding
  assign header = is_insert(shift_q) ? head.data : prev_q;

  logic [SDR_RTAG_BYTES-1:0][7:0] rtag;

  // R-TAG in wire order, EtherType first
  assign rtag = {seq_q[7:0], seq_q[15:8], 8'h00, 8'h00, rtag_etype_i[7:0], rtag_etype_i[15:8]};

  always_comb begin
    int tag_at;
    tag_at = vlan_keep_q ? 16 : 12;
    for (int i = 0; i < int'(BYTES); i++) begin
      edited[i] = shifted[8*i+:8];
      if (first_q) begin
        if (i < 12 || (vlan_keep_q && i < 16)) begin
          edited[i] = header[8*i+:8];
        end
        if (push_q && i >= tag_at && i < tag_at + 6) begin
          edited[i] = rtag[i-tag_at];
        end
        if (rewrite_q && i >= tag_at + 4 && i < tag_at + 6) begin
          edited[i] = rtag[i-tag_at];
        end
      end
      if (data_left_q <= $signed(LEFT_W'(i))) begin
        edited[i] = 8'h00;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      in_done_q   <= 1'b0;
      first_q     <= 1'b0;
      shift_q     <= SHIFT_0;
      vlan_keep_q <= 1'b0;
      push_q      <= 1'b0;
      rewrite_q   <= 1'b0;
      seq_q       <= '0;
      ts_req_q    <= 1'b0;
      cookie_q    <= '0;
      user_q      <= '0;
      len_pad_q   <= '0;
      pad_left_q  <= '0;
      data_left_q <= '0;
      word_q      <= '0;
    end else begin
      if (start) begin
        active_q    <= 1'b1;
        in_done_q   <= start_prime && head.eof;
        first_q     <= 1'b1;
        shift_q     <= frame.shift;
        vlan_keep_q <= frame.vlan_keep;
        push_q      <= frame.push;
        rewrite_q   <= frame.rewrite;
        seq_q       <= frame.seq;
        ts_req_q    <= frame.ts_req;
        cookie_q    <= frame.cookie;
        user_q      <= frame_user;
        len_pad_q   <= frame.len_pad;
        pad_left_q  <= frame.len_pad;
        data_left_q <= $signed(LEFT_W'(frame.len_out));
        word_q      <= '0;
      end else if (move) begin
        word_q <= word_last ? 2'd0 : word_q + 2'd1;
        if (word_last) begin
          first_q     <= 1'b0;
          pad_left_q  <= pad_left_q - SDR_LEN_W'(BYTES);
          data_left_q <= data_left_q - $signed(LEFT_W'(BYTES));
          if (!in_done_q && head.eof) begin
            in_done_q <= 1'b1;
          end
          if (emit_last) begin
            active_q  <= 1'b0;
            in_done_q <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      prev_q <= head.data;
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else if (move) begin
      out_valid_q <= 1'b1;
      out_last_q  <= emit_last && word_last;
    end else if (tx_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      out_data_q <= edited[8*word_q+:8];
      out_keep_q <= '1;
      if (emit_last && word_last) begin
        out_keep_q <= SDR_MAC_KEEP_W'((9'd1 << word_bytes) - 9'd1);
      end
      out_user_q <= (first_q && word_q == 2'd0) ? user_q : '0;
      out_len_q  <= len_pad_q;
    end
  end

  assign tx_valid_o  = out_valid_q;
  assign tx_data_o   = out_data_q;
  assign tx_keep_o   = out_keep_q;
  assign tx_last_o   = out_last_q;
  assign tx_user_o   = out_user_q;
  assign tx_ts_req_o = ts_req_q;
  assign tx_cookie_o = cookie_q;

  // frame sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_o       <= 1'b0;
      done_bytes_o <= '0;
    end else begin
      done_o       <= out_valid_q && tx_ready_i && out_last_q;
      done_bytes_o <= out_len_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid_i |-> fifo_ready && 32'(fifo_count) < FIFO_BEATS)
  else $error("sdr_egress_ctx: beat beyond the context's credits");
  a_start_sof :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> head.sof)
  else $error("sdr_egress_ctx: frame does not begin with a first beat");
  a_body_no_sof :
  assert property (@(posedge clk) disable iff (!rst_n) active_q && pop && !(first_q && is_insert(
      shift_q
  )) |-> !head.sof)
  else $error("sdr_egress_ctx: first beat inside a frame");
  a_end_on_eof :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_done && emit_last && !in_done_q |-> head.eof)
  else $error("sdr_egress_ctx: edited length ends before the read beats");
  a_flush_last :
  assert property (@(posedge clk) disable iff (!rst_n) beat_done && in_done_q |-> emit_last)
  else $error("sdr_egress_ctx: more than one beat after the last read beat");
  a_frame_room :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid_i && rd_i.sof |-> frame_ready)
  else $error("sdr_egress_ctx: frame field FIFO full at a first beat");
  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid_o && !tx_ready_i |=> tx_valid_o && $stable(
      {tx_data_o, tx_keep_o, tx_last_o, tx_user_o}
  ))
  else $error("sdr_egress_ctx: output changed while stalled");
  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid_o && !tx_last_o |-> tx_keep_o == '1)
  else $error("sdr_egress_ctx: partial keep before the last beat");
  a_beat_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_ready |-> emit_bytes != '0 && emit_bytes <= BEAT_CNT_W'(BYTES))
  else $error("sdr_egress_ctx: beat byte count out of range");
`endif

endmodule
