// =============================================================================
// sdr_egress_ctx.sv : egress context beat slots and word unpacker
// =============================================================================

module sdr_egress_ctx
  import sdr_pkg::*;
  import sdr_egress_pkg::*;
#(
    parameter int unsigned FIFO_BEATS = 4,
    parameter bit IS_CPU = 1'b0,
    // beats kept in the shared slot bank instead of own slots
    parameter bit BANKED = 1'b0,
    localparam int unsigned SLOT_W = (FIFO_BEATS > 1) ? $clog2(FIFO_BEATS) : 1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  wr_valid_i,
    input  logic                                  wr_sof_i,
    input  logic                                  wr_eof_i,
    // beats go to the shared slot bank instead on banked contexts
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             [    SDR_BEAT_W-1:0] wr_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  eg_frame_t                             wr_frame_i,
    // only the CPU context reads the frame metadata
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdr_meta_t                             wr_meta_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                  credit_o,
    // shared slot bank, used by banked contexts only
    /* verilator lint_off UNUSEDSIGNAL */
    output logic                                  bank_req_o,
    output logic             [        SLOT_W-1:0] bank_wr_slot_o,
    output logic             [        SLOT_W-1:0] bank_rd_slot_o,
    output logic             [     EG_WORD_W-1:0] bank_rd_word_o,
    input  logic                                  bank_gnt_i,
    input  logic             [SDR_MAC_DATA_W-1:0] bank_rdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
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
  localparam int unsigned WORD_W = SDR_MAC_DATA_W;
  localparam int unsigned WORD_BYTES = EG_WORD_BYTES;
  // the window never starts in the two lowest bytes of the older word
  localparam int unsigned CARRY_W = 8 * EG_PREFIX_BYTES;

  // A frame takes at least two beats, so the slots hold the first beats of
  // at most half their number in frames.
  localparam int unsigned FRAME_SLOTS = (FIFO_BEATS + 1) / 2;

  function automatic logic [SLOT_W-1:0] next_slot(input logic [SLOT_W-1:0] slot);
    return (32'(slot) == FIFO_BEATS - 1) ? '0 : slot + SLOT_W'(1);
  endfunction

  // ===========================================================================
  // Beat slots
  // ===========================================================================

  // Each read beat takes one slot, and a frame starts at a slot of its own.
  // A slot is returned as a credit once its last word needed has been read.

  logic [SLOT_W-1:0] wr_slot_q;
  logic [SLOT_W-1:0] head_slot_q;
  logic [COUNT_W-1:0] fill_q;
  logic free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_slot_q   <= '0;
      head_slot_q <= '0;
      fill_q      <= '0;
    end else begin
      if (wr_valid_i) begin
        wr_slot_q <= next_slot(wr_slot_q);
      end
      if (free) begin
        head_slot_q <= next_slot(head_slot_q);
      end
      fill_q <= fill_q + COUNT_W'(wr_valid_i) - COUNT_W'(free);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_o <= 1'b0;
    end else begin
      credit_o <= free;
    end
  end

  // ===========================================================================
  // Frame records
  // ===========================================================================

  eg_frame_t frame;
  sdr_cpu_tx_user_t frame_user;
  logic frame_valid;
  logic frame_ready;
  logic start;

  sdr_fifo #(
      .T    (eg_frame_t),
      .DEPTH(FRAME_SLOTS)
  ) u_frame_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (wr_valid_i && wr_sof_i),
      .in_ready_o (frame_ready),
      .in_data_i  (wr_frame_i),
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
            src_port: wr_meta_i.src_port,
            reason: wr_meta_i.reason,
            handle_valid: wr_meta_i.handle_valid,
            handle: wr_meta_i.handle,
            rx_ts: wr_meta_i.rx_ts
        };

    sdr_fifo #(
        .T    (sdr_cpu_tx_user_t),
        .DEPTH(FRAME_SLOTS)
    ) u_user_fifo (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush_i    (1'b0),
        .in_valid_i (wr_valid_i && wr_sof_i),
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

  // ===========================================================================
  // Word unpacker
  // ===========================================================================

  // Output word k is cut from the word read in its step and the top six
  // bytes of the word read before it, held in carry_q. A frame that removes
  // bytes first loads carry_q from its slot, and one that inserts bytes
  // loads it with the address bytes that lie before the slot. Pad words
  // past the read beats read nothing.

  logic active_q;
  logic first_q;
  logic [1:0] offset_q;
  logic [EG_WORD_W-1:0] word_q;
  logic [CARRY_W-1:0] carry_q;
  logic signed [LEFT_W-1:0] data_left_q;
  logic [SDR_LEN_W-1:0] pad_left_q;
  logic [SDR_LEN_W-1:0] len_pad_q;
  logic ts_req_q;
  logic [SDR_COOKIE_W-1:0] cookie_q;
  sdr_cpu_tx_user_t user_q;
  logic out_valid_q;
  logic [WORD_W-1:0] out_data_q;
  logic [SDR_MAC_KEEP_W-1:0] out_keep_q;
  logic out_last_q;
  sdr_cpu_tx_user_t out_user_q;

  logic [WORD_W-1:0] word;
  logic [WORD_W+CARRY_W-1:0] window;
  logic [WORD_BYTES-1:0][7:0] shifted;
  logic [WORD_BYTES-1:0][7:0] masked;
  logic signed [LEFT_W-1:0] read_floor;
  logic read_needed;
  logic last_read;
  logic out_free;
  logic move;
  logic read;
  logic emit_last;
  logic [SDR_LEN_W-1:0] len_pad;

  // ===========================================================================
  // Word source
  // ===========================================================================

  logic [EG_WORD_W-1:0] word_first;
  logic word_step;
  logic carry_take;

  assign start = !active_q && frame_valid && fill_q != '0;

  if (!BANKED) begin : g_own

    // Own slots are read in the cycle that the word is used, and a frame
    // that removes bytes loads its first older word in the start cycle.
    logic [SDR_BEAT_W-1:0] slot_q[FIFO_BEATS];
    logic [EG_WORD_W-1:0] read_word;

    always_ff @(posedge clk) begin
      if (wr_valid_i) begin
        slot_q[wr_slot_q] <= wr_data_i;
      end
    end

    assign read_word = start ? frame.skip - EG_WORD_W'(1) : word_q;
    assign word = slot_q[head_slot_q][WORD_W*read_word+:WORD_W];
    assign move = active_q && out_free && (!read_needed || fill_q != '0);
    assign read = move && read_needed;
    assign word_first = frame.skip;
    assign word_step = move;
    assign carry_take = start || read;

    assign bank_req_o = 1'b0;
    assign bank_wr_slot_o = '0;
    assign bank_rd_slot_o = '0;
    assign bank_rd_word_o = '0;

  end else begin : g_bank

    // A bank read is granted with the output register empty, and its word
    // arrives on the bank's read bus in the next cycle. A frame that
    // removes bytes first reads its older word for the carry alone.
    logic prime_q;
    logic pend_q;
    logic pend_prime_q;

    assign word = bank_rdata_i;
    assign bank_req_o = active_q && !pend_q && fill_q != '0 &&
        (prime_q || (read_needed && !out_valid_q));
    assign bank_wr_slot_o = wr_slot_q;
    assign bank_rd_slot_o = head_slot_q;
    assign bank_rd_word_o = word_q;
    assign read = bank_gnt_i && !prime_q;
    assign move = (pend_q && !pend_prime_q) ||
        (active_q && !pend_q && !prime_q && !read_needed && out_free);
    assign word_first = frame.skip - EG_WORD_W'(frame.skip != '0);
    assign word_step = bank_gnt_i;
    assign carry_take = pend_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prime_q      <= 1'b0;
        pend_q       <= 1'b0;
        pend_prime_q <= 1'b0;
      end else begin
        pend_q <= bank_gnt_i;
        if (bank_gnt_i) begin
          pend_prime_q <= prime_q;
        end
        if (start) begin
          prime_q <= frame.skip != '0;
        end else if (bank_gnt_i) begin
          prime_q <= 1'b0;
        end
      end
    end


  end

  assign free = read && (word_q == EG_WORD_W'(EG_WORDS - 1) || last_read);

  // The window holds 8 - 2 x offset bytes before the word read, so the word
  // is needed while more data bytes are left than that.
  assign read_floor = $signed(LEFT_W'(6)) - $signed(LEFT_W'({offset_q, 1'b0}));
  assign read_needed = data_left_q > read_floor;
  assign last_read = data_left_q <= read_floor + $signed(LEFT_W'(WORD_BYTES));

  assign out_free = !out_valid_q || tx_ready_i;
  assign emit_last = pad_left_q <= SDR_LEN_W'(WORD_BYTES);

  assign window = {word, carry_q};

  always_comb begin
    case (offset_q)
      2'd0:    shifted = window[0+:WORD_W];
      2'd1:    shifted = window[16+:WORD_W];
      2'd2:    shifted = window[32+:WORD_W];
      default: shifted = window[48+:WORD_W];
    endcase
    for (int i = 0; i < int'(WORD_BYTES); i++) begin
      masked[i] = (data_left_q <= $signed(LEFT_W'(i))) ? 8'h00 : shifted[i];
    end
  end

  assign len_pad = (frame.len_out < SDR_LEN_W'(SDR_MIN_FRAME)) ? SDR_LEN_W'(SDR_MIN_FRAME) :
      frame.len_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      first_q     <= 1'b0;
      offset_q    <= '0;
      word_q      <= '0;
      data_left_q <= '0;
      pad_left_q  <= '0;
      len_pad_q   <= '0;
      ts_req_q    <= 1'b0;
      cookie_q    <= '0;
      user_q      <= '0;
    end else begin
      if (start) begin
        active_q    <= 1'b1;
        first_q     <= 1'b1;
        offset_q    <= frame.offset;
        word_q      <= word_first;
        data_left_q <= $signed(LEFT_W'(frame.len_out));
        pad_left_q  <= len_pad;
        len_pad_q   <= len_pad;
        ts_req_q    <= frame.ts_req && !IS_CPU;
        cookie_q    <= IS_CPU ? '0 : frame.cookie;
        user_q      <= frame_user;
      end else if (move) begin
        first_q     <= 1'b0;
        data_left_q <= data_left_q - $signed(LEFT_W'(WORD_BYTES));
        pad_left_q  <= pad_left_q - SDR_LEN_W'(WORD_BYTES);
        if (emit_last) begin
          active_q <= 1'b0;
        end
      end
      if (!start && word_step) begin
        word_q <= word_q + EG_WORD_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start && frame.insert) begin
      carry_q <= frame.prefix;
    end else if (carry_take) begin
      carry_q <= word[WORD_W-1-:CARRY_W];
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
      out_last_q  <= emit_last;
    end else if (tx_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      out_data_q <= masked;
      out_keep_q <= '1;
      if (emit_last) begin
        out_keep_q <= SDR_MAC_KEEP_W'((9'd1 << pad_left_q[3:0]) - 9'd1);
      end
      out_user_q <= first_q ? user_q : '0;
    end
  end

  assign tx_valid_o  = out_valid_q;
  assign tx_data_o   = out_data_q;
  assign tx_keep_o   = out_keep_q;
  assign tx_last_o   = out_last_q;
  assign tx_user_o   = out_user_q;
  assign tx_ts_req_o = ts_req_q;
  assign tx_cookie_o = cookie_q;

  // Frame sent. The length is taken with the last word and holds until the
  // next frame's last word, at least seven cycles after done_o.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_o       <= 1'b0;
      done_bytes_o <= '0;
    end else begin
      done_o <= out_valid_q && tx_ready_i && out_last_q;
      if (move && emit_last) begin
        done_bytes_o <= len_pad_q;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // first and last beat marks of the slots, for the checks only
  logic [FIFO_BEATS-1:0] slot_sof_q;
  logic [FIFO_BEATS-1:0] slot_eof_q;

  always_ff @(posedge clk) begin
    if (wr_valid_i) begin
      slot_sof_q[wr_slot_q] <= wr_sof_i;
      slot_eof_q[wr_slot_q] <= wr_eof_i;
    end
  end

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid_i |-> 32'(fill_q) < FIFO_BEATS)
  else $error("sdr_egress_ctx: beat beyond the context's credits");
  a_frame_room :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid_i && wr_sof_i |-> frame_ready)
  else $error("sdr_egress_ctx: frame record FIFO full at a first beat");
  a_start_sof :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> slot_sof_q[head_slot_q])
  else $error("sdr_egress_ctx: frame does not begin with a first beat");
  a_body_no_sof :
  assert property (@(posedge clk) disable iff (!rst_n)
      read && word_q == '0 && !first_q |-> !slot_sof_q[head_slot_q])
  else $error("sdr_egress_ctx: first beat inside a frame");
  a_end_on_eof :
  assert property (@(posedge clk) disable iff (!rst_n)
      free |-> (last_read == slot_eof_q[head_slot_q]))
  else $error("sdr_egress_ctx: edited length and read beats disagree");
  a_free_filled :
  assert property (@(posedge clk) disable iff (!rst_n) free |-> fill_q != '0)
  else $error("sdr_egress_ctx: slot returned while empty");
  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid_o && !tx_ready_i |=> tx_valid_o && $stable(
      {tx_data_o, tx_keep_o, tx_last_o, tx_user_o}
  ))
  else $error("sdr_egress_ctx: output changed while stalled");
  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid_o && !tx_last_o |-> tx_keep_o == '1)
  else $error("sdr_egress_ctx: partial keep before the last beat");
  a_last_bytes :
  assert property (@(posedge clk) disable iff (!rst_n) move && emit_last |-> pad_left_q != '0)
  else $error("sdr_egress_ctx: last word without bytes");
  if (BANKED) begin : g_bank_checks
    a_gnt_req :
    assert property (@(posedge clk) disable iff (!rst_n) bank_gnt_i |-> bank_req_o)
    else $error("sdr_egress_ctx: bank grant without a request");
    a_pend_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_bank.pend_q && !g_bank.pend_prime_q |-> !out_valid_q)
    else $error("sdr_egress_ctx: bank word arrived with the output register full");
    a_pend_active :
    assert property (@(posedge clk) disable iff (!rst_n) g_bank.pend_q |-> active_q)
    else $error("sdr_egress_ctx: bank word arrived outside a frame");
  end
`endif

endmodule
