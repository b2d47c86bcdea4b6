// =============================================================================
// sdr_frer.sv : frame replication and elimination for reliability
// =============================================================================

module sdr_frer
  import sdr_pkg::*;
  import sdr_frer_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter type cdesc_t = sdr_cdesc_t,
    parameter type stage_t = sdr_stage_t,
    parameter type rd_req_t = sdr_tbl_rd_req_t,
    parameter type rd_rsp_t = sdr_tbl_rd_rsp_t
) (
    input  logic          clk,
    input  logic          rst_n,
    output logic          init_done_o,
    input  sdr_rcfg_t     rcfg_i,
    // only the monotonic time is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdr_now_t      now_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // descriptors
    input  logic          in_valid_i,
    output logic          in_ready_o,
    input  cdesc_t        in_i,
    output logic          out_valid_o,
    input  logic          out_ready_i,
    output cdesc_t        out_o,
    // staged host writes
    input  logic          stage_valid_i,
    output logic          stage_ready_o,
    input  stage_t        stage_i,
    input  logic          stage_drop_i,
    // host reads
    input  logic          hrd_valid_i,
    output logic          hrd_ready_o,
    input  rd_req_t       hrd_i,
    output logic          hrd_rsp_valid_o,
    output rd_rsp_t       hrd_rsp_o,
    // events
    output sdr_stat_evt_t rf_stat_o,
    output sdr_cnt_evt_t  cnt_o
);

  localparam int unsigned HANDLES = CFG.num_handles;
  localparam int unsigned FUNCS = CFG.num_recovery;
  localparam int unsigned GENS = CFG.num_seqgen;
  localparam int unsigned HANDLE_W = $clog2(HANDLES);
  localparam int unsigned FUNC_W = $clog2(FUNCS);
  localparam int unsigned GEN_W = $clog2(GENS);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned STAT_DEPTH = 16;

  if (FUNC_W != FRER_FUNC_W || GEN_W != FRER_FUNC_W) begin : g_bad_size
    $error("sdr_frer: 256 generators and recovery functions expected");
  end

  // cycles after the descriptor was taken, while it sits in stage a
  localparam logic [1:0] AT_MAP = 2'd0;
  localparam logic [1:0] AT_USE = 2'd1;
  localparam logic [1:0] AT_LAST = 2'd3;

  // ===========================================================================
  // Mode
  // ===========================================================================

  logic sweep;
  logic [HANDLE_W-1:0] init_index;
  logic mode_run;
  logic mode_drain;
  logic mode_commit;
  logic pipe_busy;
  logic commit_end;
  logic token_take;

  sdr_table_mode #(
      .SWEEP   (HANDLES),
      .INTERVAL(CFG.desc_interval)
  ) u_mode (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_ready_i (1'b1),
      .token_i      (token_take),
      .pipe_busy_i  (pipe_busy),
      .commit_end_i (commit_end),
      .sweep_o      (sweep),
      .sweep_index_o(init_index),
      .ready_o      (init_done_o),
      .run_o        (mode_run),
      .drain_o      (mode_drain),
      .commit_o     (mode_commit),
      .phase_o      ()
  );

  // ===========================================================================
  // Input
  // ===========================================================================

  // A descriptor is taken at most every fourth cycle, in any phase, and its
  // map entry is read in the cycle it is taken.
  logic a_valid_q;
  logic a_active_q;
  logic [1:0] a_stage_q;
  logic a_last;
  logic b_valid_q;
  logic credit_ok;
  logic [OUT_CNT_W-1:0] out_count;
  logic accept;
  logic frame_take;
  logic in_active;

  assign a_last = a_valid_q && (a_stage_q == AT_LAST);
  assign credit_ok = (32'(out_count) + 32'(a_valid_q) + 32'(b_valid_q)) < OUT_DEPTH;
  assign in_ready_o = (mode_run) && (!a_valid_q || a_last) && credit_ok;
  assign accept = in_valid_i && in_ready_o;
  assign token_take = accept && in_i.desc.token;
  assign frame_take = accept && !in_i.desc.token;
  assign in_active = in_i.stream.handle_valid && !in_i.stream.drop &&
      !in_i.desc.cpu_directed && (32'(in_i.stream.handle) < HANDLES);

  // the token leaves unchanged when the commit is done
  cdesc_t token_q;

  always_ff @(posedge clk) begin
    if (token_take) begin
      token_q <= in_i;
    end
  end

  // ===========================================================================
  // Stage a: map, state reads and the recovery lanes
  // ===========================================================================

  cdesc_t a_desc_q;
  frer_map_t a_map_q;
  logic [SDR_SEQ_W-1:0] a_gen_q;
  frer_map_t map_rdata;
  logic [SDR_SEQ_W-1:0] gen_rdata;
  logic [SDR_SEQ_W-1:0] gen_number;
  frer_func_t bank_a;
  frer_func_t bank_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q  <= 1'b0;
      a_active_q <= 1'b0;
      a_stage_q  <= AT_MAP;
    end else if (frame_take) begin
      a_valid_q  <= 1'b1;
      a_active_q <= in_active;
      a_stage_q  <= AT_MAP;
    end else if (a_last) begin
      a_valid_q <= 1'b0;
    end else if (a_valid_q) begin
      a_stage_q <= a_stage_q + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_take) begin
      a_desc_q <= in_i;
    end
  end

  // map entry, in the cycle after the read
  logic map_cycle;
  frer_map_t map_word;
  logic map_merged;
  logic read_ind;
  logic read_rcvy;
  logic read_gen;

  assign map_cycle = a_valid_q && a_active_q && (a_stage_q == AT_MAP);

  // A tagged frame whose two steps name one function runs as one operation.
  // A tagless frame changes no state, so both lanes run and count it.
  assign map_merged = map_word.ind_en && map_word.rcvy_en && (map_word.ind == map_word.rcvy) &&
      a_desc_q.desc.rtag;
  assign read_ind = map_word.ind_en;
  assign read_rcvy = map_word.rcvy_en && !map_merged;
  assign read_gen = map_word.gen_en;

  always_ff @(posedge clk) begin
    if (a_valid_q && (a_stage_q == AT_MAP)) begin
      a_map_q <= map_word;
    end
  end

  logic a_merged;
  logic a_ind;
  logic a_rcvy;

  assign a_merged = a_map_q.ind_en && a_map_q.rcvy_en && (a_map_q.ind == a_map_q.rcvy) &&
      a_desc_q.desc.rtag;
  assign a_ind = a_active_q && a_map_q.ind_en;
  assign a_rcvy = a_active_q && a_map_q.rcvy_en && !a_merged;

  // ===========================================================================
  // Host reads
  // ===========================================================================

  logic hrd_map;
  logic hrd_gen;
  logic hrd_func;
  logic [HANDLE_W-1:0] hrd_index;
  logic [FUNC_W-1:0] hrd_func_index;
  logic map_take;
  logic bank_free;
  logic hrd_take;
  logic cm_map_read;
  logic cm_map_write;
  logic cm_func_read;
  logic cm_func_write;

  assign map_take = frame_take && in_active;

  sdr_frer_host #(
      .CFG     (CFG),
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t)
  ) u_host (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done_i    (init_done_o),
      .open_i         (mode_run || mode_drain || mode_commit),
      .map_free_i     (!map_take && !cm_map_read && !cm_map_write),
      .gen_free_i     (!read_gen),
      .func_free_i    (bank_free && !cm_func_read && !cm_func_write),
      .hrd_valid_i    (hrd_valid_i),
      .hrd_ready_o    (hrd_ready_o),
      .hrd_i          (hrd_i),
      .map_o          (hrd_map),
      .gen_o          (hrd_gen),
      .func_o         (hrd_func),
      .index_o        (hrd_index),
      .map_rdata_i    (map_rdata),
      .gen_rdata_i    (gen_rdata),
      .func_rdata_i   (bank_b),
      .func_index_o   (hrd_func_index),
      .func_take_i    (hrd_take),
      .hrd_rsp_valid_o(hrd_rsp_valid_o),
      .hrd_rsp_o      (hrd_rsp_o)
  );

  // ===========================================================================
  // Commit sequencer
  // ===========================================================================

  logic cm_fresh;
  logic [FUNCS-1:0] mapped;
  logic [FRER_MS_W-1:0] ms_q;
  frer_map_t cm_map;
  logic cm_gen_write;
  frer_func_t cm_word;
  frer_scan_t cm_scan;
  logic stage_pop;
  logic [HANDLE_W-1:0] stage_index;
  logic [SDR_SEQ_W-1:0] stage_seq;

  sdr_frer_commit #(
      .CFG    (CFG),
      .stage_t(stage_t)
  ) u_commit (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_i       (sweep),
      .init_index_i (init_index[FUNC_W-1:0]),
      .start_i      (mode_drain && !pipe_busy),
      .active_i     (mode_commit),
      .stage_valid_i(stage_valid_i && init_done_o),
      .stage_ready_o(stage_ready_o),
      .stage_i      (stage_i),
      .stage_drop_i (stage_drop_i),
      .index_o      (stage_index),
      .seq_o        (stage_seq),
      .stage_pop_o  (stage_pop),
      .end_o        (commit_end),
      .fresh_o      (cm_fresh),
      .mapped_o     (mapped),
      .map_read_o   (cm_map_read),
      .map_write_o  (cm_map_write),
      .map_o        (cm_map),
      .map_rdata_i  (map_rdata),
      .gen_write_o  (cm_gen_write),
      .func_read_o  (cm_func_read),
      .func_write_o (cm_func_write),
      .func_rdata_i (bank_a),
      .func_o       (cm_word),
      .ms_i         (ms_q),
      .scan_o       (cm_scan)
  );

  // ===========================================================================
  // Map and sequence generators
  // ===========================================================================

  logic b_active_q;
  // the enables of stage b are carried in b_ind_q and b_rcvy_q
  /* verilator lint_off UNUSEDSIGNAL */
  frer_map_t b_map_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SDR_SEQ_W-1:0] b_gen_q;
  logic b_discard;

  sdr_frer_gen #(
      .CFG(CFG)
  ) u_gen (
      .clk           (clk),
      .rst_n         (rst_n),
      .sweep_i       (sweep),
      .init_index_i  (init_index),
      .take_i        (map_take),
      .handle_i      (in_i.stream.handle[HANDLE_W-1:0]),
      .map_cycle_i   (map_cycle),
      .map_word_o    (map_word),
      .host_map_i    (hrd_map),
      .host_gen_i    (hrd_gen),
      .host_index_i  (hrd_index),
      .cm_map_read_i (cm_map_read),
      .cm_map_write_i(cm_map_write),
      .cm_map_i      (cm_map),
      .cm_gen_write_i(cm_gen_write),
      .cm_index_i    (stage_index),
      .cm_seq_i      (stage_seq),
      .map_rdata_o   (map_rdata),
      .gen_rdata_o   (gen_rdata),
      .number_o      (gen_number),
      .step_i        (b_valid_q && b_active_q && b_map_q.gen_en && !b_discard),
      .step_gen_i    (b_map_q.gen),
      .step_seq_i    (b_gen_q)
  );

  always_ff @(posedge clk) begin
    if (a_valid_q && (a_stage_q == AT_USE)) begin
      a_gen_q <= gen_number;
    end
  end

  // ===========================================================================
  // Stage b: verdict
  // ===========================================================================

  cdesc_t b_desc_q;
  logic b_ind_q;
  logic b_rcvy_q;
  sdr_drop_e b_reason;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q  <= 1'b0;
      b_active_q <= 1'b0;
      b_ind_q    <= 1'b0;
      b_rcvy_q   <= 1'b0;
    end else begin
      b_valid_q <= a_last;
      if (a_last) begin
        b_active_q <= a_active_q;
        b_ind_q    <= a_ind;
        b_rcvy_q   <= a_rcvy;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (a_last) begin
      b_desc_q <= a_desc_q;
      b_map_q  <= a_map_q;
      b_gen_q  <= a_gen_q;
    end
  end

  // ===========================================================================
  // Recovery state
  // ===========================================================================

  logic [FUNC_W-1:0] scan_func;
  logic [FUNC_W-1:0] scan_watch;
  logic scan_read;
  logic scan_touch;
  logic ind_owed;
  logic rcvy_owed;
  logic [FUNC_W-1:0] ind_owed_func;
  logic [FUNC_W-1:0] rcvy_owed_func;
  logic [FUNC_W-1:0] decide_func;
  logic decide_take;
  logic expire;
  sdr_stat_evt_t ind_stat;
  sdr_stat_evt_t rcvy_stat;

  sdr_frer_state #(
      .CFG(CFG)
  ) u_state (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_i          (sweep && !init_index[HANDLE_W-1]),
      .init_index_i    (init_index[FUNC_W-1:0]),
      .cm_read_i       (cm_func_read),
      .cm_write_i      (cm_func_write),
      .cm_index_i      (stage_index[FUNC_W-1:0]),
      .cm_word_i       (cm_word),
      .cm_fresh_i      (cm_fresh),
      .mapped_i        (mapped),
      .commit_i        (mode_commit),
      .read_ind_i      (read_ind),
      .read_rcvy_i     (read_rcvy),
      .read_ind_func_i (map_word.ind),
      .read_rcvy_func_i(map_word.rcvy),
      .use_i           (a_valid_q && (a_stage_q == AT_USE)),
      .last_i          (a_last),
      .ind_i           (a_ind),
      .rcvy_i          (a_rcvy),
      .ind_func_i      (a_map_q.ind),
      .rcvy_func_i     (a_map_q.rcvy),
      .merged_i        (a_merged),
      .tagged_i        (a_desc_q.desc.rtag),
      .seq_i           (a_desc_q.desc.rtag_seq),
      .mono_i          (a_desc_q.desc.rx_mono),
      .b_valid_i       (b_valid_q),
      .b_ind_i         (b_ind_q),
      .b_rcvy_i        (b_rcvy_q),
      .b_ind_func_i    (b_map_q.ind),
      .b_rcvy_func_i   (b_map_q.rcvy),
      .discard_o       (b_discard),
      .reason_o        (b_reason),
      .ind_stat_o      (ind_stat),
      .rcvy_stat_o     (rcvy_stat),
      .free_o          (bank_free),
      .scan_read_i     (scan_read),
      .scan_func_i     (scan_func),
      .host_read_i     (hrd_func),
      .host_func_i     (hrd_index[FUNC_W-1:0]),
      .bank_a_o        (bank_a),
      .bank_b_o        (bank_b),
      .ind_owed_o      (ind_owed),
      .ind_owed_func_o (ind_owed_func),
      .rcvy_owed_o     (rcvy_owed),
      .rcvy_owed_func_o(rcvy_owed_func),
      .expire_i        (expire),
      .expire_func_i   (decide_func),
      .take_a_func_i   (decide_func),
      .take_a_o        (decide_take),
      .take_b_func_i   (hrd_func_index),
      .take_b_o        (hrd_take)
  );

  // ===========================================================================
  // Scan
  // ===========================================================================

  logic scan_room;
  logic scan_busy;
  sdr_stat_evt_t scan_stat;

  // frame operations on the watched function, from a map read to the last
  // write
  assign scan_touch = (read_ind && map_word.ind == scan_watch) ||
      (read_rcvy && map_word.rcvy == scan_watch) ||
      (a_valid_q && (a_stage_q != AT_MAP) && a_ind && a_map_q.ind == scan_watch) ||
      (a_valid_q && (a_stage_q != AT_MAP) && a_rcvy && a_map_q.rcvy == scan_watch) ||
      (ind_owed && ind_owed_func == scan_watch) || (rcvy_owed && rcvy_owed_func == scan_watch);

  sdr_frer_scan u_scan (
      .clk          (clk),
      .rst_n        (rst_n),
      .run_i        (mode_run),
      .init_i       (sweep && !init_index[HANDLE_W-1]),
      .init_index_i (init_index[FUNC_W-1:0]),
      .cm_write_i   (cm_func_write),
      .cm_index_i   (stage_index[FUNC_W-1:0]),
      .cm_scan_i    (cm_scan),
      .free_i       (bank_free),
      .room_i       (scan_room),
      .read_o       (scan_read),
      .func_o       (scan_func),
      .word_i       (bank_a),
      .watch_o      (scan_watch),
      .touch_i      (scan_touch),
      .mono_i       (now_i.mono),
      .ms_o         (ms_q),
      .decide_func_o(decide_func),
      .decide_take_i(decide_take),
      .expire_o     (expire),
      .stat_o       (scan_stat),
      .busy_o       (scan_busy)
  );

  // ===========================================================================
  // Output and events
  // ===========================================================================

  sdr_frer_out #(
      .cdesc_t   (cdesc_t),
      .DEPTH     (OUT_DEPTH),
      .STAT_DEPTH(STAT_DEPTH)
  ) u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .b_valid_i   (b_valid_q),
      .b_active_i  (b_active_q),
      .b_desc_i    (b_desc_q),
      .b_map_i     (b_map_q),
      .b_seq_i     (b_gen_q),
      .discard_i   (b_discard),
      .reason_i    (b_reason),
      .token_i     (commit_end),
      .token_desc_i(token_q),
      .out_valid_o (out_valid_o),
      .out_ready_i (out_ready_i),
      .out_o       (out_o),
      .count_o     (out_count),
      .ind_stat_i  (ind_stat),
      .rcvy_stat_i (rcvy_stat),
      .scan_stat_i (scan_stat),
      .scan_room_o (scan_room),
      .rf_stat_o   (rf_stat_o),
      .cnt_o       (cnt_o)
  );

  assign pipe_busy = a_valid_q || b_valid_q || ind_owed || rcvy_owed || scan_read || scan_busy;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) frame_take |-> ##5 b_valid_q)
  else $error("sdr_frer: descriptor not at the output five cycles after it was taken");

  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) frame_take |=> !accept [* 3])
  else $error("sdr_frer: descriptors closer than four cycles");

  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_i
  ))
  else $error("sdr_frer: descriptor changed while held");

  a_commit_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (mode_commit) |-> !pipe_busy)
  else $error("sdr_frer: frame or scan in flight during a commit");

  a_no_stage_during_init :
  assert property (@(posedge clk) disable iff (!rst_n) stage_pop |-> (mode_commit))
  else $error("sdr_frer: staged entry applied outside a commit");

  a_gen_write_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      cm_gen_write |-> !(b_valid_q && b_active_q && b_map_q.gen_en))
  else $error("sdr_frer: generator written by a commit and a frame together");

  // one drop event for each frame that recovery discards, none otherwise
  a_discard_counted :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_o.valid == $past(
      b_valid_q && b_active_q && b_discard
  ))
  else $error("sdr_frer: discarded frame and drop event disagree");

  a_known_ctl :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid_i, out_ready_i, stage_valid_i, hrd_valid_i}
  ))
  else $error("sdr_frer: unknown handshake");
`endif

  // ===========================================================================
  // Commit atomicity
  // ===========================================================================

`ifndef SYNTHESIS
  // disable iff reads the reset as a condition, not as a synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  // an owner rule that the formal proof of sdr_table_mode assumes
  a_take_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> mode_run)
  else $error("sdr_frer: descriptor or token taken outside run");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
