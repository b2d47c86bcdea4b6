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
  localparam int unsigned MAP_W = $bits(frer_map_t);
  localparam int unsigned WORD_W = $bits(frer_func_t);
  localparam int unsigned SCAN_W = $bits(frer_scan_t);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned STAGE_DEPTH = CFG.stage_frer + 1;
  localparam int unsigned AGES = 8;

  if (FUNC_W != FRER_FUNC_W || GEN_W != FRER_FUNC_W) begin : g_bad_size
    $error("sdr_frer: 256 generators and recovery functions expected");
  end

  // RAM slots by phase of the four-cycle descriptor interval
  localparam logic [1:0] PH_ISSUE = 2'd0;
  localparam logic [1:0] PH_GEN_HOST = 2'd1;
  localparam logic [1:0] PH_READ = 2'd2;
  localparam logic [1:0] PH_SCAN = 2'd3;

  typedef enum logic [1:0] {
    MODE_INIT,
    MODE_RUN,
    MODE_DRAIN,
    MODE_COMMIT
  } mode_e;

  typedef struct packed {
    logic valid;
    logic [FUNC_W-1:0] func;
    logic cancel;
  } op_t;

  // ===========================================================================
  // Mode and phase
  // ===========================================================================

  mode_e mode_q;
  logic [1:0] phase_q;
  logic [HANDLE_W-1:0] init_index_q;
  logic pipe_busy;
  logic commit_end;
  logic token_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q       <= MODE_INIT;
      phase_q      <= '0;
      init_index_q <= '0;
    end else begin
      phase_q <= phase_q + 2'd1;
      unique case (mode_q)
        MODE_INIT: begin
          init_index_q <= init_index_q + HANDLE_W'(1);
          if (init_index_q == HANDLE_W'(HANDLES - 1)) begin
            mode_q <= MODE_RUN;
          end
        end
        MODE_RUN: begin
          if (token_take) begin
            mode_q <= MODE_DRAIN;
          end
        end
        MODE_DRAIN: begin
          if (!pipe_busy) begin
            mode_q <= MODE_COMMIT;
          end
        end
        MODE_COMMIT: begin
          if (commit_end) begin
            mode_q <= MODE_RUN;
          end
        end
        default: mode_q <= MODE_INIT;
      endcase
    end
  end

  assign init_done_o = (mode_q != MODE_INIT);

  // ===========================================================================
  // Input and issue
  // ===========================================================================

  logic in_valid_q;
  cdesc_t in_q;
  logic issue;
  logic credit_ok;
  logic [1:0] inflight_q;
  logic [OUT_CNT_W-1:0] out_count;
  logic in_active;

  assign in_ready_o = init_done_o && !in_valid_q;
  assign credit_ok = (32'(out_count) + 32'(inflight_q)) < OUT_DEPTH;
  assign issue = (mode_q == MODE_RUN) && (phase_q == PH_ISSUE) && in_valid_q && !in_q.desc.token &&
      credit_ok;
  assign token_take = (mode_q == MODE_RUN) && (phase_q == PH_ISSUE) && in_valid_q &&
      in_q.desc.token;
  assign in_active = in_q.stream.handle_valid && !in_q.stream.drop && !in_q.desc.cpu_directed &&
      (32'(in_q.stream.handle) < HANDLES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else if (in_valid_i && in_ready_o) begin
      in_valid_q <= 1'b1;
    end else if (issue || token_take) begin
      in_valid_q <= 1'b0;
    end
  end

  // the token leaves unchanged when the commit is done
  cdesc_t token_q;

  always_ff @(posedge clk) begin
    if (in_valid_i && in_ready_o) begin
      in_q <= in_i;
    end
    if (token_take) begin
      token_q <= in_q;
    end
  end

  // ===========================================================================
  // Descriptor registers, moved once per interval
  // ===========================================================================

  // Stage a holds a descriptor from its issue to its recovery use, stage b
  // from there to its output, so every frame is stored once per stage.
  logic a_valid_q;
  logic a_active_q;
  cdesc_t a_desc_q;
  frer_map_t a_map_q;
  logic b_valid_q;
  logic b_active_q;
  cdesc_t b_desc_q;
  // the recovery fields of stage b are not read again
  /* verilator lint_off UNUSEDSIGNAL */
  frer_map_t b_map_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MAP_W-1:0] map_rdata;
  logic [SDR_SEQ_W-1:0] gen_rdata;
  logic [1:0][WORD_W-1:0] bank_rdata;
  logic a_merged;

  // A tagged frame whose two steps name one function runs as one operation.
  // A tagless frame changes no state, so both lanes run and count it.
  assign a_merged = a_map_q.ind_en && a_map_q.rcvy_en && (a_map_q.ind == a_map_q.rcvy) &&
      a_desc_q.desc.rtag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q  <= 1'b0;
      a_active_q <= 1'b0;
      b_valid_q  <= 1'b0;
      b_active_q <= 1'b0;
    end else if (phase_q == PH_ISSUE) begin
      a_valid_q  <= issue;
      a_active_q <= issue && in_active;
      b_valid_q  <= a_valid_q;
      b_active_q <= a_active_q;
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q == PH_ISSUE) begin
      if (issue) begin
        a_desc_q <= in_q;
      end
      b_desc_q <= a_desc_q;
      b_map_q  <= a_map_q;
    end
    if (phase_q == PH_GEN_HOST) begin
      a_map_q <= a_active_q ? frer_map_t'(map_rdata) : '0;
    end
  end

  // ===========================================================================
  // Staging FIFO
  // ===========================================================================

  logic   stage_head_valid;
  stage_t stage_head;
  logic   stage_pop;

  sdr_stage_fifo #(
      .T    (stage_t),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (stage_valid_i && init_done_o),
      .in_ready_o (stage_ready_o),
      .in_i       (stage_i),
      .drop_i     (stage_drop_i),
      .out_valid_o(stage_head_valid),
      .out_ready_i(stage_pop),
      .out_o      (stage_head),
      .count_o    ()
  );

  // ===========================================================================
  // Host reads
  // ===========================================================================

  logic [FUNCS-1:0] fresh_q;
  logic [FUNCS-1:0] expired_q;
  logic hrd_map;
  logic hrd_gen;
  logic hrd_func;
  logic [HANDLE_W-1:0] hrd_index;
  logic [FUNC_W-1:0] hrd_func_index;

  sdr_frer_host #(
      .CFG     (CFG),
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t)
  ) u_host (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done_i    (init_done_o),
      .open_i         ((mode_q == MODE_RUN) || (mode_q == MODE_DRAIN)),
      .phase_i        (phase_q),
      .hrd_valid_i    (hrd_valid_i),
      .hrd_ready_o    (hrd_ready_o),
      .hrd_i          (hrd_i),
      .map_o          (hrd_map),
      .gen_o          (hrd_gen),
      .func_o         (hrd_func),
      .index_o        (hrd_index),
      .map_rdata_i    (frer_map_t'(map_rdata)),
      .gen_rdata_i    (gen_rdata),
      .func_rdata_i   (frer_func_t'(bank_rdata[1])),
      .func_index_o   (hrd_func_index),
      .func_take_i    (fresh_q[hrd_func_index] || expired_q[hrd_func_index]),
      .hrd_rsp_valid_o(hrd_rsp_valid_o),
      .hrd_rsp_o      (hrd_rsp_o)
  );

  // ===========================================================================
  // Commit sequencer
  // ===========================================================================

  logic cm_fresh;
  logic [FUNCS-1:0] mapped;
  logic [FRER_MS_W-1:0] ms_q;
  logic cm_map_read;
  logic cm_map_write;
  frer_map_t cm_map;
  logic cm_gen_write;
  logic cm_func_read;
  logic cm_func_write;
  frer_func_t cm_word;
  frer_scan_t cm_scan;

  sdr_frer_commit #(
      .CFG    (CFG),
      .stage_t(stage_t)
  ) u_commit (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_i       (mode_q == MODE_INIT),
      .init_index_i (init_index_q[FUNC_W-1:0]),
      .start_i      ((mode_q == MODE_DRAIN) && !pipe_busy),
      .active_i     (mode_q == MODE_COMMIT),
      .stage_valid_i(stage_head_valid),
      .stage_i      (stage_head),
      .stage_pop_o  (stage_pop),
      .end_o        (commit_end),
      .fresh_o      (cm_fresh),
      .mapped_o     (mapped),
      .map_read_o   (cm_map_read),
      .map_write_o  (cm_map_write),
      .map_o        (cm_map),
      .map_rdata_i  (frer_map_t'(map_rdata)),
      .gen_write_o  (cm_gen_write),
      .func_read_o  (cm_func_read),
      .func_write_o (cm_func_write),
      .func_rdata_i (frer_func_t'(bank_rdata[0])),
      .func_o       (cm_word),
      .ms_i         (ms_q),
      .scan_o       (cm_scan)
  );

  // ===========================================================================
  // FRER map
  // ===========================================================================

  logic map_req;
  logic map_we;
  logic [HANDLE_W-1:0] map_addr;
  logic [MAP_W-1:0] map_wdata;

  always_comb begin
    map_req   = 1'b0;
    map_we    = 1'b0;
    map_addr  = in_q.stream.handle[HANDLE_W-1:0];
    map_wdata = '0;
    if (mode_q == MODE_INIT) begin
      map_req  = 1'b1;
      map_we   = 1'b1;
      map_addr = init_index_q;
    end else if (issue && in_active) begin
      map_req = 1'b1;
    end else if (hrd_map) begin
      map_req  = 1'b1;
      map_addr = hrd_index;
    end else if (cm_map_read || cm_map_write) begin
      map_req   = 1'b1;
      map_we    = cm_map_write;
      map_addr  = stage_head.index[HANDLE_W-1:0];
      map_wdata = cm_map;
    end
  end

  sdr_ram_sp #(
      .WIDTH       (MAP_W),
      .DEPTH       (HANDLES),
      .READ_LATENCY(1)
  ) u_map (
      .clk    (clk),
      .req_i  (map_req),
      .we_i   (map_we),
      .addr_i (map_addr),
      .wdata_i(map_wdata),
      .rdata_o(map_rdata)
  );

  // ===========================================================================
  // Sequence generators
  // ===========================================================================

  logic gen_re;
  logic [GEN_W-1:0] gen_raddr;
  logic gen_we;
  logic [GEN_W-1:0] gen_waddr;
  logic [SDR_SEQ_W-1:0] gen_wdata;
  logic b_gen;
  logic b_discard_q;
  sdr_drop_e b_reason_q;

  assign b_gen = b_active_q && b_map_q.gen_en;
  assign gen_re = (b_gen && (phase_q == PH_SCAN)) || hrd_gen;
  assign gen_raddr = hrd_gen ? hrd_index[GEN_W-1:0] : b_map_q.gen;

  always_comb begin
    gen_we    = 1'b0;
    gen_waddr = b_map_q.gen;
    gen_wdata = gen_rdata + SDR_SEQ_W'(1);
    if (mode_q == MODE_INIT) begin
      gen_we    = 1'b1;
      gen_waddr = init_index_q[GEN_W-1:0];
      gen_wdata = '0;
    end else if (cm_gen_write) begin
      gen_we    = 1'b1;
      gen_waddr = stage_head.index[GEN_W-1:0];
      gen_wdata = stage_head.data[SDR_SEQ_W-1:0];
    end else if (b_gen && (phase_q == PH_ISSUE) && !b_discard_q) begin
      gen_we = 1'b1;
    end
  end

  sdr_ram_1r1w #(
      .WIDTH(SDR_SEQ_W),
      .DEPTH(GENS)
  ) u_gen (
      .clk    (clk),
      .we_i   (gen_we),
      .waddr_i(gen_waddr),
      .wdata_i(gen_wdata),
      .re_i   (gen_re),
      .raddr_i(gen_raddr),
      .rdata_o(gen_rdata)
  );

  // ===========================================================================
  // Recovery function banks
  // ===========================================================================

  // Both banks hold every function and take every write. Individual recovery
  // and the scan read bank A, sequence recovery and host reads bank B, so two
  // read-modify-writes per descriptor and the scan fit one-port RAMs.
  logic [1:0] bank_req;
  logic bank_we;
  logic [1:0][FUNC_W-1:0] bank_addr;
  logic [WORD_W-1:0] bank_wdata;
  frer_func_t init_word;
  logic [FUNC_W-1:0] scan_ptr_q;
  logic scan_go;
  // ages 0, 1 and the last are placeholders that keep indices equal to ages
  /* verilator lint_off UNUSEDSIGNAL */
  op_t [AGES-1:0] ind_op;
  op_t [AGES-1:0] rcvy_op;
  /* verilator lint_on UNUSEDSIGNAL */
  frer_func_t ind_result;
  frer_func_t rcvy_result;

  always_comb begin
    init_word = '0;
    init_word.take_any = 1'b1;
    init_word.seen = '1;
  end

  assign scan_go = (mode_q == MODE_RUN) && (phase_q == PH_SCAN);

  always_comb begin
    bank_req   = '0;
    bank_we    = 1'b0;
    bank_addr  = '0;
    bank_wdata = '0;
    if (mode_q == MODE_INIT) begin
      bank_req   = {2{!init_index_q[HANDLE_W-1]}};
      bank_we    = 1'b1;
      bank_addr  = {2{init_index_q[FUNC_W-1:0]}};
      bank_wdata = init_word;
    end else if (cm_func_read) begin
      bank_req[0]  = 1'b1;
      bank_addr[0] = stage_head.index[FUNC_W-1:0];
    end else if (cm_func_write) begin
      bank_req   = 2'b11;
      bank_we    = 1'b1;
      bank_addr  = {2{stage_head.index[FUNC_W-1:0]}};
      bank_wdata = cm_word;
    end else begin
      unique case (phase_q)
        PH_ISSUE: begin
          bank_req   = {2{ind_op[6].valid}};
          bank_we    = 1'b1;
          bank_addr  = {2{ind_op[6].func}};
          bank_wdata = ind_result;
        end
        PH_GEN_HOST: begin
          bank_req   = {2{rcvy_op[7].valid && !rcvy_op[7].cancel}};
          bank_we    = 1'b1;
          bank_addr  = {2{rcvy_op[7].func}};
          bank_wdata = rcvy_result;
        end
        PH_READ: begin
          bank_req[0]  = a_active_q && a_map_q.ind_en;
          bank_addr[0] = a_map_q.ind;
          bank_req[1]  = a_active_q && a_map_q.rcvy_en && !a_merged;
          bank_addr[1] = a_map_q.rcvy;
        end
        default: begin
          bank_req[0]  = scan_go;
          bank_addr[0] = scan_ptr_q;
          bank_req[1]  = hrd_func;
          bank_addr[1] = hrd_index[FUNC_W-1:0];
        end
      endcase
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

  // ===========================================================================
  // Scan RAM
  // ===========================================================================

  logic scan_req;
  logic scan_we;
  logic [FUNC_W-1:0] scan_addr;
  logic [SCAN_W-1:0] scan_wdata;
  logic [SCAN_W-1:0] scan_rdata;
  logic latent_valid;
  logic latent_error;
  logic [FUNC_W-1:0] latent_func;
  frer_scan_t latent_word;

  always_comb begin
    scan_req   = 1'b0;
    scan_we    = 1'b0;
    scan_addr  = scan_ptr_q;
    scan_wdata = '0;
    if (mode_q == MODE_INIT) begin
      scan_req  = !init_index_q[HANDLE_W-1];
      scan_we   = 1'b1;
      scan_addr = init_index_q[FUNC_W-1:0];
    end else if (cm_func_write) begin
      scan_req   = 1'b1;
      scan_we    = 1'b1;
      scan_addr  = stage_head.index[FUNC_W-1:0];
      scan_wdata = cm_scan;
    end else if (latent_valid) begin
      scan_req   = 1'b1;
      scan_we    = 1'b1;
      scan_addr  = latent_func;
      scan_wdata = latent_word;
    end else if (scan_go) begin
      scan_req = 1'b1;
    end
  end

  sdr_ram_sp #(
      .WIDTH       (SCAN_W),
      .DEPTH       (FUNCS),
      .READ_LATENCY(1)
  ) u_scan_ram (
      .clk    (clk),
      .req_i  (scan_req),
      .we_i   (scan_we),
      .addr_i (scan_addr),
      .wdata_i(scan_wdata),
      .rdata_o(scan_rdata)
  );

  // ===========================================================================
  // Recovery lanes
  // ===========================================================================

  frer_func_t ind_ram_q;
  frer_func_t rcvy_ram_q;
  frer_func_t ind_word;
  frer_func_t rcvy_word;
  logic ind_use;
  logic rcvy_use;
  logic ind_pass;
  logic ind_rogue;
  logic ind_consumed;
  logic rcvy_pass;
  logic rcvy_rogue;
  logic rcvy_consumed;
  logic [7:0] ind_incr;
  logic [7:0] rcvy_incr;
  logic [FRER_LOST_W-1:0] ind_lost;
  logic [FRER_LOST_W-1:0] rcvy_lost;

  always_ff @(posedge clk) begin
    if (phase_q == PH_SCAN) begin
      ind_ram_q  <= frer_func_t'(bank_rdata[0]);
      rcvy_ram_q <= frer_func_t'(bank_rdata[1]);
    end
  end

  assign ind_use  = (phase_q == PH_ISSUE) && a_active_q && a_map_q.ind_en;
  assign rcvy_use = (phase_q == PH_ISSUE) && a_active_q && a_map_q.rcvy_en && !a_merged;

  // Forward the results of the descriptor one interval ahead, which writes
  // in this cycle and the next, after these words were read.
  always_comb begin
    ind_word  = ind_ram_q;
    rcvy_word = rcvy_ram_q;
    if (ind_op[6].valid && ind_op[6].func == a_map_q.ind) begin
      ind_word = ind_result;
    end
    if (rcvy_op[6].valid && !rcvy_op[6].cancel && rcvy_op[6].func == a_map_q.ind) begin
      ind_word = rcvy_result;
    end
    if (ind_op[6].valid && ind_op[6].func == a_map_q.rcvy) begin
      rcvy_word = ind_result;
    end
    if (rcvy_op[6].valid && !rcvy_op[6].cancel && rcvy_op[6].func == a_map_q.rcvy) begin
      rcvy_word = rcvy_result;
    end
  end

  sdr_frer_lane u_ind (
      .clk        (clk),
      .rst_n      (rst_n),
      .use_i      (ind_use),
      .word_i     (ind_word),
      .tagged_i   (a_desc_q.desc.rtag),
      .seq_i      (a_desc_q.desc.rtag_seq),
      .mono_i     (a_desc_q.desc.rx_mono),
      .take_flag_i(fresh_q[a_map_q.ind] || expired_q[a_map_q.ind]),
      .merged_i   (a_merged),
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
      .use_i      (rcvy_use),
      .word_i     (rcvy_word),
      .tagged_i   (a_desc_q.desc.rtag),
      .seq_i      (a_desc_q.desc.rtag_seq),
      .mono_i     (a_desc_q.desc.rx_mono),
      .take_flag_i(fresh_q[a_map_q.rcvy] || expired_q[a_map_q.rcvy]),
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

  // operations by age, counted from the state read
  logic rcvy_cancel;

  assign rcvy_cancel = ind_op[5].valid && !ind_pass;

  // age 2 is the use cycle itself, older ages are registers
  op_t [AGES-1:3] ind_age_q;
  op_t [AGES-1:3] rcvy_age_q;

  localparam op_t NO_OP = '0;

  assign ind_op = {
    ind_age_q, op_t'{valid: ind_use, func: a_map_q.ind, cancel: 1'b0}, NO_OP, NO_OP
  };
  assign rcvy_op = {
    rcvy_age_q, op_t'{valid: rcvy_use, func: a_map_q.rcvy, cancel: 1'b0}, NO_OP, NO_OP
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ind_age_q  <= '0;
      rcvy_age_q <= '0;
    end else begin
      ind_age_q <= ind_op[AGES-2:2];
      rcvy_age_q <= rcvy_op[AGES-2:2];
      rcvy_age_q[6].cancel <= rcvy_op[5].cancel || rcvy_cancel;
    end
  end

  // ===========================================================================
  // Scan
  // ===========================================================================

  logic scan_data_q;
  logic scan_busy;
  logic scan_busy_q;
  logic [FUNC_W-1:0] scan_func_q;
  logic [FUNC_W-1:0] decide_func;
  logic expire;
  logic scan_busy_out;

  // frame operations that read before the scan and write after it
  assign scan_busy = (a_active_q && a_map_q.ind_en && a_map_q.ind == scan_ptr_q) ||
      (a_active_q && a_map_q.rcvy_en && a_map_q.rcvy == scan_ptr_q) ||
      (ind_op[5].valid && ind_op[5].func == scan_ptr_q) ||
      (rcvy_op[5].valid && rcvy_op[5].func == scan_ptr_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_data_q <= 1'b0;
      scan_ptr_q  <= '0;
    end else begin
      scan_data_q <= scan_go;
      if (scan_go) begin
        scan_ptr_q <= scan_ptr_q + FUNC_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scan_go) begin
      scan_busy_q <= scan_busy;
      scan_func_q <= scan_ptr_q;
    end
  end

  sdr_frer_scan u_scan (
      .clk           (clk),
      .rst_n         (rst_n),
      .data_valid_i  (scan_data_q),
      .func_i        (scan_func_q),
      .busy_i        (scan_busy_q),
      .word_i        (frer_func_t'(bank_rdata[0])),
      .scan_word_i   (frer_scan_t'(scan_rdata)),
      .mono_i        (now_i.mono),
      .ms_o          (ms_q),
      .decide_func_o (decide_func),
      .decide_take_i (fresh_q[decide_func] || expired_q[decide_func]),
      .expire_o      (expire),
      .latent_valid_o(latent_valid),
      .latent_error_o(latent_error),
      .latent_func_o (latent_func),
      .latent_word_o (latent_word),
      .busy_o        (scan_busy_out)
  );

  // ===========================================================================
  // Take-any flags
  // ===========================================================================

  // A frame that took any number clears the flags one cycle after its
  // result, still ahead of the next descriptor's use.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q   <= '1;
      expired_q <= '0;
    end else begin
      if (cm_fresh) begin
        fresh_q <= fresh_q | ~mapped;
      end
      if (ind_op[5].valid && ind_consumed) begin
        fresh_q[ind_op[5].func]   <= 1'b0;
        expired_q[ind_op[5].func] <= 1'b0;
      end
      if (rcvy_op[5].valid && !rcvy_cancel && rcvy_consumed) begin
        fresh_q[rcvy_op[5].func]   <= 1'b0;
        expired_q[rcvy_op[5].func] <= 1'b0;
      end
      if (expire) begin
        expired_q[decide_func] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Verdict, tag action and output
  // ===========================================================================

  logic   out_push;
  logic   out_ready;
  cdesc_t out_data;

  // verdict of the descriptor in stage b, when its lanes finish
  always_ff @(posedge clk) begin
    if (phase_q == PH_SCAN) begin
      b_discard_q <= 1'b0;
      b_reason_q  <= SDR_DROP_NONE;
      if (ind_op[5].valid && !ind_pass) begin
        b_discard_q <= 1'b1;
        b_reason_q  <= ind_rogue ? SDR_DROP_FRER_ROGUE : SDR_DROP_FRER_DUP;
      end else if (rcvy_op[5].valid && !rcvy_pass) begin
        b_discard_q <= 1'b1;
        b_reason_q  <= rcvy_rogue ? SDR_DROP_FRER_ROGUE : SDR_DROP_FRER_DUP;
      end
    end
  end

  always_comb begin
    out_data = b_desc_q;
    if (commit_end) begin
      out_data = token_q;
    end else if (b_active_q) begin
      if (b_discard_q) begin
        out_data.stream.drop = 1'b1;
        out_data.stream.drop_reason = b_reason_q;
      end else begin
        if (b_map_q.gen_en) begin
          out_data.stream.seq = gen_rdata;
          out_data.stream.rtag_push = !b_desc_q.desc.rtag;
          out_data.stream.rtag_rewrite = b_desc_q.desc.rtag;
        end else if (b_map_q.pop && b_desc_q.desc.rtag) begin
          out_data.stream.rtag_pop = 1'b1;
        end
        if (b_map_q.split_en) begin
          out_data.stream.split_valid = 1'b1;
          out_data.stream.split_mask  = b_map_q.split_mask;
        end
      end
    end
  end

  assign out_push = (b_valid_q && (phase_q == PH_ISSUE)) || commit_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + 2'(issue) - 2'(b_valid_q && (phase_q == PH_ISSUE));
    end
  end

  sdr_fifo #(
      .T    (cdesc_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (out_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (out_count)
  );

  // drop count at the ingress port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_o <= '0;
    end else begin
      cnt_o <= '{
          valid: b_valid_q && b_active_q && b_discard_q && (phase_q == PH_ISSUE),
          kind: SDR_EVT_DROP,
          drop: b_reason_q,
          port: b_desc_q.desc.src_port,
          bytes: b_desc_q.desc.len
      };
    end
  end

  assign pipe_busy = a_valid_q || b_valid_q || (ind_age_q != '0) || (rcvy_age_q != '0) ||
      scan_data_q || scan_busy_out;

  // ===========================================================================
  // Recovery statistics
  // ===========================================================================

  // Each source makes at most one event per interval and has its own phase
  // on the output, so no event waits longer than four cycles.
  sdr_stat_evt_t ev_ind_q;
  sdr_stat_evt_t ev_rcvy_q;
  sdr_stat_evt_t ev_reset_q;
  sdr_stat_evt_t ev_latent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_ind_q    <= '0;
      ev_rcvy_q   <= '0;
      ev_reset_q  <= '0;
      ev_latent_q <= '0;
      rf_stat_o   <= '0;
    end else begin
      if (phase_q == PH_SCAN) begin
        ev_ind_q <= '{
            valid: ind_op[5].valid && (ind_incr != '0),
            index: SDR_HANDLE_W'(ind_op[5].func),
            incr: ind_incr,
            lost: ind_lost
        };
        ev_rcvy_q <= '{
            valid: rcvy_op[5].valid && !rcvy_cancel && (rcvy_incr != '0),
            index: SDR_HANDLE_W'(rcvy_op[5].func),
            incr: rcvy_incr,
            lost: rcvy_lost
        };
        ev_reset_q <= '{
            valid: expire,
            index: SDR_HANDLE_W'(decide_func),
            incr: 8'(1 << SDR_RF_RESETS),
            lost: '0
        };
      end
      if (phase_q == PH_ISSUE) begin
        ev_latent_q <= '{
            valid: latent_valid && latent_error,
            index: SDR_HANDLE_W'(latent_func),
            incr: 8'(1 << SDR_RF_LATENT_ERRORS),
            lost: '0
        };
      end
      unique case (phase_q)
        PH_ISSUE:    rf_stat_o <= ev_ind_q;
        PH_GEN_HOST: rf_stat_o <= ev_rcvy_q;
        PH_READ:     rf_stat_o <= ev_reset_q;
        default:     rf_stat_o <= ev_latent_q;
      endcase
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_ready)
  else $error("sdr_frer: output FIFO overflow");

  a_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_q <= 2'd2)
  else $error("sdr_frer: more than two descriptors in flight");

  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_i
  ))
  else $error("sdr_frer: descriptor changed while held");

  a_commit_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (mode_q == MODE_COMMIT) |-> !pipe_busy)
  else $error("sdr_frer: frame or scan in flight during a commit");

  a_no_stage_during_init :
  assert property (@(posedge clk) disable iff (!rst_n) stage_pop |-> (mode_q == MODE_COMMIT))
  else $error("sdr_frer: staged entry applied outside a commit");

  a_gen_write_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      gen_we && (mode_q == MODE_RUN || mode_q == MODE_DRAIN) |-> phase_q == PH_ISSUE)
  else $error("sdr_frer: generator written outside its slot");

  a_stat_one :
  assert property (@(posedge clk) disable iff (!rst_n) expire |-> phase_q == PH_SCAN)
  else $error("sdr_frer: scan decision out of its phase");

  a_known_ctl :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid_i, out_ready_i, stage_valid_i, hrd_valid_i}
  ))
  else $error("sdr_frer: unknown handshake");
`endif

endmodule
