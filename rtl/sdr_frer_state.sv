// =============================================================================
// sdr_frer_state.sv : recovery function banks, lanes and take-any flags
// =============================================================================

module sdr_frer_state
  import sdr_pkg::*;
  import sdr_frer_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    localparam int unsigned FUNCS = CFG.num_recovery,
    localparam int unsigned FUNC_W = $clog2(FUNCS)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // init sweep and commit
    input  logic                           init_i,
    input  logic          [    FUNC_W-1:0] init_index_i,
    input  logic                           cm_read_i,
    input  logic                           cm_write_i,
    input  logic          [    FUNC_W-1:0] cm_index_i,
    input  frer_func_t                     cm_word_i,
    input  logic                           cm_fresh_i,
    input  logic          [     FUNCS-1:0] mapped_i,
    input  logic                           commit_i,
    // reads of the map cycle, from the map entry just read
    input  logic                           read_ind_i,
    input  logic                           read_rcvy_i,
    input  logic          [    FUNC_W-1:0] read_ind_func_i,
    input  logic          [    FUNC_W-1:0] read_rcvy_func_i,
    // use cycle and last cycle of stage a
    input  logic                           use_i,
    input  logic                           last_i,
    input  logic                           ind_i,
    input  logic                           rcvy_i,
    input  logic          [    FUNC_W-1:0] ind_func_i,
    input  logic          [    FUNC_W-1:0] rcvy_func_i,
    input  logic                           merged_i,
    input  logic                           tagged_i,
    input  logic          [ SDR_SEQ_W-1:0] seq_i,
    input  logic          [SDR_TIME_W-1:0] mono_i,
    // stage b
    input  logic                           b_valid_i,
    input  logic                           b_ind_i,
    input  logic                           b_rcvy_i,
    input  logic          [    FUNC_W-1:0] b_ind_func_i,
    input  logic          [    FUNC_W-1:0] b_rcvy_func_i,
    output logic                           discard_o,
    output sdr_drop_e                      reason_o,
    output sdr_stat_evt_t                  ind_stat_o,
    output sdr_stat_evt_t                  rcvy_stat_o,
    // scan and host reads in free cycles
    output logic                           free_o,
    input  logic                           scan_read_i,
    input  logic          [    FUNC_W-1:0] scan_func_i,
    input  logic                           host_read_i,
    input  logic          [    FUNC_W-1:0] host_func_i,
    output frer_func_t                     bank_a_o,
    output frer_func_t                     bank_b_o,
    // writes still owed, for the scan
    output logic                           ind_owed_o,
    output logic          [    FUNC_W-1:0] ind_owed_func_o,
    output logic                           rcvy_owed_o,
    output logic          [    FUNC_W-1:0] rcvy_owed_func_o,
    // take-any flags
    input  logic                           expire_i,
    input  logic          [    FUNC_W-1:0] expire_func_i,
    input  logic          [    FUNC_W-1:0] take_a_func_i,
    output logic                           take_a_o,
    input  logic          [    FUNC_W-1:0] take_b_func_i,
    output logic                           take_b_o
);

  localparam int unsigned WORD_W = $bits(frer_func_t);
  localparam int unsigned POS_W = $clog2(FRER_HIST_MAX);

  typedef struct packed {
    logic valid;
    logic [FUNC_W-1:0] func;
  } op_t;

  // ===========================================================================
  // Forwarding from the previous descriptor
  // ===========================================================================

  // The operations of the descriptor before may still have to write when
  // this one reads, so its lane results replace the RAM words. Every older
  // write is done by then. The sequence step of a frame discarded by
  // individual recovery writes nothing and forwards nothing.
  op_t  prev_ind_q;
  op_t  prev_rcvy_q;
  logic prev_rcvy_ok;
  logic ind_pass;
  logic rcvy_pass;
  logic fwd_ind_ind_q;
  logic fwd_ind_rcvy_q;
  logic fwd_rcvy_ind_q;
  logic fwd_rcvy_rcvy_q;

  assign prev_rcvy_ok = prev_rcvy_q.valid && !(prev_ind_q.valid && !ind_pass);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_ind_q  <= '0;
      prev_rcvy_q <= '0;
    end else if (commit_i) begin
      prev_ind_q  <= '0;
      prev_rcvy_q <= '0;
    end else if (use_i) begin
      prev_ind_q  <= '{valid: ind_i, func: ind_func_i};
      prev_rcvy_q <= '{valid: rcvy_i, func: rcvy_func_i};
    end
  end

  always_ff @(posedge clk) begin
    fwd_ind_ind_q   <= prev_ind_q.valid && (prev_ind_q.func == read_ind_func_i);
    fwd_ind_rcvy_q  <= prev_rcvy_ok && (prev_rcvy_q.func == read_ind_func_i);
    fwd_rcvy_ind_q  <= prev_ind_q.valid && (prev_ind_q.func == read_rcvy_func_i);
    fwd_rcvy_rcvy_q <= prev_rcvy_ok && (prev_rcvy_q.func == read_rcvy_func_i);
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  // Both banks hold every function and take every write. Individual recovery
  // and the scan read bank A, sequence recovery and host reads bank B. A
  // frame's reads come first, then the writes still owed, then the scan and
  // the host, so each bank takes one access a cycle.
  logic [1:0] bank_req;
  logic bank_we;
  logic [1:0][FUNC_W-1:0] bank_addr;
  logic [WORD_W-1:0] bank_wdata;
  logic [1:0][WORD_W-1:0] bank_rdata;
  frer_func_t init_word;
  logic frame_read;
  op_t ind_write_q;
  op_t rcvy_write_q;
  logic write_ind;
  logic write_rcvy;
  frer_func_t ind_result;
  frer_func_t rcvy_result;

  always_comb begin
    init_word = '0;
    init_word.take_any = 1'b1;
    init_word.seen = '1;
  end

  assign frame_read = read_ind_i || read_rcvy_i;
  assign write_ind = ind_write_q.valid && !frame_read;
  assign write_rcvy = rcvy_write_q.valid && !frame_read && !ind_write_q.valid;
  assign free_o = !frame_read && !ind_write_q.valid && !rcvy_write_q.valid;

  always_comb begin
    bank_req   = '0;
    bank_we    = 1'b0;
    bank_addr  = '0;
    bank_wdata = '0;
    if (init_i) begin
      bank_req   = 2'b11;
      bank_we    = 1'b1;
      bank_addr  = {2{init_index_i}};
      bank_wdata = init_word;
    end else if (cm_read_i) begin
      bank_req[0]  = 1'b1;
      bank_addr[0] = cm_index_i;
    end else if (cm_write_i) begin
      bank_req   = 2'b11;
      bank_we    = 1'b1;
      bank_addr  = {2{cm_index_i}};
      bank_wdata = cm_word_i;
    end else if (frame_read) begin
      bank_req[0]  = read_ind_i;
      bank_addr[0] = read_ind_func_i;
      bank_req[1]  = read_rcvy_i;
      bank_addr[1] = read_rcvy_func_i;
    end else if (write_ind) begin
      bank_req   = 2'b11;
      bank_we    = 1'b1;
      bank_addr  = {2{ind_write_q.func}};
      bank_wdata = ind_result;
    end else if (write_rcvy) begin
      bank_req   = 2'b11;
      bank_we    = 1'b1;
      bank_addr  = {2{rcvy_write_q.func}};
      bank_wdata = rcvy_result;
    end else begin
      bank_req[0]  = scan_read_i;
      bank_addr[0] = scan_func_i;
      bank_req[1]  = host_read_i;
      bank_addr[1] = host_func_i;
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    sdr_ram_sp #(
        .WIDTH       (WORD_W),
        .DEPTH       (FUNCS),
        .READ_LATENCY(1)
    ) u_bank (
        .clk    (clk),
        .req_i  (bank_req[b]),
        .we_i   (bank_we),
        .addr_i (bank_addr[b]),
        .wdata_i(bank_wdata),
        .rdata_o(bank_rdata[b])
    );
  end

  assign bank_a_o = frer_func_t'(bank_rdata[0]);
  assign bank_b_o = frer_func_t'(bank_rdata[1]);

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic [FUNCS-1:0] fresh_q;
  logic [FUNCS-1:0] expired_q;
  frer_func_t ind_word;
  frer_func_t rcvy_word;
  logic ind_rogue;
  logic ind_consumed;
  logic rcvy_rogue;
  logic rcvy_consumed;
  logic [7:0] ind_incr;
  logic [7:0] rcvy_incr;
  logic [FRER_LOST_W-1:0] ind_lost;
  logic [FRER_LOST_W-1:0] rcvy_lost;

  // the sequence step writes after the individual one, so its result wins
  always_comb begin
    ind_word  = frer_func_t'(bank_rdata[0]);
    rcvy_word = frer_func_t'(bank_rdata[1]);
    if (fwd_ind_ind_q) begin
      ind_word = ind_result;
    end
    if (fwd_ind_rcvy_q) begin
      ind_word = rcvy_result;
    end
    if (fwd_rcvy_ind_q) begin
      rcvy_word = ind_result;
    end
    if (fwd_rcvy_rcvy_q) begin
      rcvy_word = rcvy_result;
    end
  end

  sdr_frer_lane u_ind (
      .clk        (clk),
      .rst_n      (rst_n),
      .use_i      (use_i && ind_i),
      .word_i     (ind_word),
      .tagged_i   (tagged_i),
      .seq_i      (seq_i),
      .mono_i     (mono_i),
      .take_flag_i(fresh_q[ind_func_i] || expired_q[ind_func_i]),
      .merged_i   (merged_i),
      .done_o     (),
      .result_o   (ind_result),
      .pass_o     (ind_pass),
      .dup_o      (),
      .rogue_o    (ind_rogue),
      .consumed_o (ind_consumed),
      .incr_o     (ind_incr),
      .lost_o     (ind_lost)
  );

  sdr_frer_lane u_rcvy (
      .clk        (clk),
      .rst_n      (rst_n),
      .use_i      (use_i && rcvy_i),
      .word_i     (rcvy_word),
      .tagged_i   (tagged_i),
      .seq_i      (seq_i),
      .mono_i     (mono_i),
      .take_flag_i(fresh_q[rcvy_func_i] || expired_q[rcvy_func_i]),
      .merged_i   (1'b0),
      .done_o     (),
      .result_o   (rcvy_result),
      .pass_o     (rcvy_pass),
      .dup_o      (),
      .rogue_o    (rcvy_rogue),
      .consumed_o (rcvy_consumed),
      .incr_o     (rcvy_incr),
      .lost_o     (rcvy_lost)
  );

  // ===========================================================================
  // Verdict and the writes owed
  // ===========================================================================

  logic rcvy_cancel;

  assign rcvy_cancel = b_ind_i && !ind_pass;
  assign discard_o   = (b_ind_i && !ind_pass) || (b_rcvy_i && !rcvy_pass);

  always_comb begin
    if (b_ind_i && !ind_pass) begin
      reason_o = ind_rogue ? SDR_DROP_FRER_ROGUE : SDR_DROP_FRER_DUP;
    end else begin
      reason_o = rcvy_rogue ? SDR_DROP_FRER_ROGUE : SDR_DROP_FRER_DUP;
    end
  end

  // results are written to both banks behind the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ind_write_q  <= '0;
      rcvy_write_q <= '0;
    end else begin
      if (last_i) begin
        ind_write_q <= '{valid: ind_i, func: ind_func_i};
      end else if (write_ind) begin
        ind_write_q.valid <= 1'b0;
      end

      if (last_i) begin
        rcvy_write_q <= '{valid: rcvy_i, func: rcvy_func_i};
      end else if (write_rcvy || (b_valid_i && rcvy_cancel)) begin
        rcvy_write_q.valid <= 1'b0;
      end
    end
  end

  assign ind_owed_o = ind_write_q.valid;
  assign ind_owed_func_o = ind_write_q.func;
  assign rcvy_owed_o = rcvy_write_q.valid;
  assign rcvy_owed_func_o = rcvy_write_q.func;

  assign ind_stat_o = '{
          valid: b_valid_i && b_ind_i && (ind_incr != '0),
          index: SDR_HANDLE_W'(b_ind_func_i),
          incr: ind_incr,
          lost: ind_lost
      };
  assign rcvy_stat_o = '{
          valid: b_valid_i && b_rcvy_i && !rcvy_cancel && (rcvy_incr != '0),
          index: SDR_HANDLE_W'(b_rcvy_func_i),
          incr: rcvy_incr,
          lost: rcvy_lost
      };

  // ===========================================================================
  // Take-any flags
  // ===========================================================================

  // A frame that took any number clears the flags in the cycle after its
  // result, still ahead of the next descriptor's use.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q   <= '1;
      expired_q <= '0;
    end else begin
      if (cm_fresh_i) begin
        fresh_q <= fresh_q | ~mapped_i;
      end
      if (b_valid_i && b_ind_i && ind_consumed) begin
        fresh_q[b_ind_func_i]   <= 1'b0;
        expired_q[b_ind_func_i] <= 1'b0;
      end
      if (b_valid_i && b_rcvy_i && !rcvy_cancel && rcvy_consumed) begin
        fresh_q[b_rcvy_func_i]   <= 1'b0;
        expired_q[b_rcvy_func_i] <= 1'b0;
      end
      if (expire_i) begin
        expired_q[expire_func_i] <= 1'b1;
      end
    end
  end

  assign take_a_o = fresh_q[take_a_func_i] || expired_q[take_a_func_i];
  assign take_b_o = fresh_q[take_b_func_i] || expired_q[take_b_func_i];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_writes_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_i |-> !ind_write_q.valid && !rcvy_write_q.valid)
  else $error("sdr_frer_state: a recovery write still owed when the next result is due");

  a_expire_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      expire_i |-> !(b_valid_i && ((b_ind_i && b_ind_func_i == expire_func_i) ||
      (b_rcvy_i && b_rcvy_func_i == expire_func_i))))
  else $error("sdr_frer_state: scan expiry met a frame of the same function");

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      (init_i || cm_read_i || cm_write_i) |-> !frame_read && !ind_write_q.valid &&
      !rcvy_write_q.valid && !scan_read_i && !host_read_i)
  else $error("sdr_frer_state: frame access during init or a commit");

  // Accepted numbers per function

  // Frame fields for stage b, taken at the use cycle. Descriptors are at
  // least four cycles apart, so one register per field covers a frame.
  logic [SDR_SEQ_W-1:0] chk_seq_q;
  logic [SDR_TIME_W-1:0] chk_mono_q;
  logic chk_tagged_q;

  always_ff @(posedge clk) begin
    if (use_i) begin
      chk_seq_q    <= seq_i;
      chk_mono_q   <= mono_i;
      chk_tagged_q <= tagged_i;
    end
  end

  // Per function, the numbers accepted since it last took any number, kept
  // as a model apart from the banks. It exists in simulation only.
  typedef struct {
    bit started;
    bit take_ok;
    bit match;
    logic [SDR_SEQ_W-1:0] last;
    logic [FRER_HIST_MAX-1:0] accepted;
    logic [SDR_TIME_W-1:0] last_pass;
  } chk_func_t;

  chk_func_t chk_func[FUNCS];

  // One recovery decision against the model. A take-any acceptance needs a
  // reset, a commit that found the function unmapped, a scan expiry or its
  // own timeout. Any other acceptance must be new within the history.
  // Only the recovery fields of the result are checked.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void chk_decide(input logic [FUNC_W-1:0] func, input frer_func_t result,
                                     input logic [7:0] incr, input logic consumed);
    logic [SDR_SEQ_W-1:0] delta;
    logic [SDR_SEQ_W-1:0] behind;
    logic [SDR_TIME_W-1:0] idle;
    int unsigned pos;

    if (!result.valid || !chk_tagged_q) begin
      return;
    end

    if (consumed) begin
      a_take_allowed :
      assert (chk_func[func].take_ok || incr[SDR_RF_RESETS])
      else
        $error(
            "sdr_frer_state: function %0d took number %0d without a reset or timeout",
            func,
            chk_seq_q
        );
      if (incr[SDR_RF_RESETS]) begin
        idle = chk_mono_q - chk_func[func].last_pass;
        a_timeout_due :
        assert (!chk_func[func].started || ((result.reset_timeout != '0) && !idle[SDR_TIME_W-1] &&
                (idle >= SDR_TIME_W'(frer_timeout_ns(
            result.reset_timeout
        )))))
        else
          $error("sdr_frer_state: function %0d timed out %0d ns after its last pass", func, idle);
      end
      chk_func[func] = '{
          started: 1'b1,
          take_ok: 1'b0,
          match: result.match,
          last: chk_seq_q,
          accepted: FRER_HIST_MAX'(1),
          last_pass: chk_mono_q
      };
      return;
    end

    a_started :
    assert (chk_func[func].started || !incr[SDR_RF_PASSED])
    else
      $error("sdr_frer_state: function %0d passed number %0d before taking any", func, chk_seq_q);
    if (!chk_func[func].started) begin
      return;
    end

    // A switch to vector recovery marks every position seen.
    if (chk_func[func].match != result.match) begin
      chk_func[func].match = result.match;
      if (!result.match) begin
        chk_func[func].accepted = '1;
      end
    end

    if (incr[SDR_RF_PASSED]) begin
      chk_func[func].last_pass = chk_mono_q;
      if (result.match) begin
        a_match_new :
        assert (chk_seq_q != chk_func[func].last)
        else $error("sdr_frer_state: function %0d passed %0d twice in a row", func, chk_seq_q);
        chk_func[func].last = chk_seq_q;
      end else begin
        delta = chk_seq_q - chk_func[func].last;
        if (delta[SDR_SEQ_W-1] || (delta == '0)) begin
          behind = chk_func[func].last - chk_seq_q;
          pos = 32'(behind);
          a_vector_new :
          assert ((pos < FRER_HIST_MAX) && !chk_func[func].accepted[pos[POS_W-1:0]])
          else
            $error(
                "sdr_frer_state: function %0d passed %0d again within its history", func, chk_seq_q
            );
          if (pos < FRER_HIST_MAX) begin
            chk_func[func].accepted[pos[POS_W-1:0]] = 1'b1;
          end
        end else begin
          chk_func[func].accepted = (delta >= SDR_SEQ_W'(FRER_HIST_MAX)) ? FRER_HIST_MAX'(1) :
              ((chk_func[func].accepted << delta) | FRER_HIST_MAX'(1));
          chk_func[func].last = chk_seq_q;
        end
      end
    end

    // the state written back keeps every number the model holds
    a_state_kept :
    assert ((result.recov_seq == chk_func[func].last) &&
            (result.match || ((chk_func[func].accepted & ~result.seen) == '0)))
    else
      $error(
          "sdr_frer_state: function %0d state %0d/%h, model %0d/%h",
          func,
          result.recov_seq,
          result.seen,
          chk_func[func].last,
          chk_func[func].accepted
      );
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The model is updated in order within the cycle.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < FUNCS; f++) begin
        chk_func[f] = '{default: '0};
      end
    end else begin
      if (init_i) begin
        chk_func[init_index_i] = '{default: '0};
        chk_func[init_index_i].take_ok = 1'b1;
      end
      if (cm_fresh_i) begin
        for (int f = 0; f < FUNCS; f++) begin
          if (!mapped_i[f]) begin
            chk_func[f].take_ok = 1'b1;
          end
        end
      end
      if (expire_i) begin
        chk_func[expire_func_i].take_ok = 1'b1;
      end
      if (b_valid_i && b_ind_i) begin
        chk_decide(b_ind_func_i, ind_result, ind_incr, ind_consumed);
      end
      if (b_valid_i && b_rcvy_i && !rcvy_cancel) begin
        chk_decide(b_rcvy_func_i, rcvy_result, rcvy_incr, rcvy_consumed);
      end
    end
  end
  /* verilator lint_on BLKSEQ */
`endif

  // ===========================================================================
  // Tracked number
  // ===========================================================================

`ifndef SYNTHESIS
  // disable iff reads the reset as a condition, not as a synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  // The first number that sequence recovery passes while none is tracked is
  // followed, as in the formal proof of sdr_frer_lane. It is dropped by a
  // take-any start of its function, by a pass that leaves it behind the
  // history, by any other pass under match recovery, and by an init or
  // commit write of its function.
  logic trk_valid_q;
  logic [FUNC_W-1:0] trk_func_q;
  logic [SDR_SEQ_W-1:0] trk_seq_q;
  logic [SDR_SEQ_W-1:0] trk_lead;
  logic trk_step;
  logic trk_pass;
  logic trk_clear;

  assign trk_step = b_valid_i && b_rcvy_i && !rcvy_cancel && chk_tagged_q && rcvy_result.valid;
  assign trk_pass = trk_step && rcvy_incr[SDR_RF_PASSED];
  assign trk_lead = chk_seq_q - trk_seq_q;
  assign trk_clear = trk_valid_q && (
      (init_i && (init_index_i == trk_func_q)) || (cm_write_i && (cm_index_i == trk_func_q)) ||
      (trk_step && (b_rcvy_func_i == trk_func_q) && rcvy_consumed) ||
      (trk_pass && (b_rcvy_func_i == trk_func_q) && (rcvy_result.match ?
      (chk_seq_q != trk_seq_q) : ((trk_lead >= SDR_SEQ_W'(rcvy_result.history)) &&
      !trk_lead[SDR_SEQ_W-1]))));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_valid_q <= 1'b0;
    end else if (trk_clear) begin
      trk_valid_q <= 1'b0;
    end else if (trk_pass && !trk_valid_q) begin
      trk_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (trk_pass && !trk_valid_q) begin
      trk_func_q <= b_rcvy_func_i;
      trk_seq_q  <= chk_seq_q;
    end
  end

  a_trk_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_valid_q && trk_step && rcvy_pass && !rcvy_consumed && (b_rcvy_func_i == trk_func_q)
      |-> chk_seq_q != trk_seq_q)
  else
    $error(
        "sdr_frer_state: function %0d passed %0d twice within its history", trk_func_q, trk_seq_q
    );
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
