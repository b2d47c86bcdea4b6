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
  localparam int unsigned STAT_DEPTH = 16;

  // One scan visit every 8 cycles walks 256 functions in 2,048 cycles
  // (3.56 us), inside the reset timeout bound of 3.6 us.
  localparam int unsigned SCAN_PERIOD = 8;
  localparam int unsigned SCAN_TICK_W = $clog2(SCAN_PERIOD);

  if (FUNC_W != FRER_FUNC_W || GEN_W != FRER_FUNC_W) begin : g_bad_size
    $error("sdr_frer: 256 generators and recovery functions expected");
  end

  // cycles after the descriptor was taken, while it sits in stage a
  localparam logic [1:0] AT_MAP = 2'd0;
  localparam logic [1:0] AT_USE = 2'd1;
  localparam logic [1:0] AT_LAST = 2'd3;

  typedef enum logic [1:0] {
    MODE_INIT,
    MODE_RUN,
    MODE_DRAIN,
    MODE_COMMIT
  } mode_e;

  typedef struct packed {
    logic valid;
    logic [FUNC_W-1:0] func;
  } op_t;

  // ===========================================================================
  // Mode
  // ===========================================================================

  mode_e mode_q;
  logic [HANDLE_W-1:0] init_index_q;
  logic pipe_busy;
  logic commit_end;
  logic token_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q       <= MODE_INIT;
      init_index_q <= '0;
    end else begin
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
  assign in_ready_o = (mode_q == MODE_RUN) && (!a_valid_q || a_last) && credit_ok;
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
  logic [MAP_W-1:0] map_rdata;
  logic [SDR_SEQ_W-1:0] gen_rdata;
  logic [1:0][WORD_W-1:0] bank_rdata;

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
  logic frame_read;

  assign map_cycle = a_valid_q && a_active_q && (a_stage_q == AT_MAP);
  assign map_word = map_cycle ? frer_map_t'(map_rdata) : '0;

  // A tagged frame whose two steps name one function runs as one operation.
  // A tagless frame changes no state, so both lanes run and count it.
  assign map_merged = map_word.ind_en && map_word.rcvy_en && (map_word.ind == map_word.rcvy) &&
      a_desc_q.desc.rtag;
  assign read_ind = map_word.ind_en;
  assign read_rcvy = map_word.rcvy_en && !map_merged;
  assign read_gen = map_word.gen_en;
  assign frame_read = read_ind || read_rcvy;

  logic a_merged;
  logic a_ind;
  logic a_rcvy;

  assign a_merged = a_map_q.ind_en && a_map_q.rcvy_en && (a_map_q.ind == a_map_q.rcvy) &&
      a_desc_q.desc.rtag;
  assign a_ind = a_active_q && a_map_q.ind_en;
  assign a_rcvy = a_active_q && a_map_q.rcvy_en && !a_merged;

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
    end else if (mode_q == MODE_COMMIT) begin
      prev_ind_q  <= '0;
      prev_rcvy_q <= '0;
    end else if (a_valid_q && (a_stage_q == AT_USE)) begin
      prev_ind_q  <= '{valid: a_ind, func: a_map_q.ind};
      prev_rcvy_q <= '{valid: a_rcvy, func: a_map_q.rcvy};
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid_q && (a_stage_q == AT_MAP)) begin
      a_map_q         <= map_word;
      fwd_ind_ind_q   <= prev_ind_q.valid && (prev_ind_q.func == map_word.ind);
      fwd_ind_rcvy_q  <= prev_rcvy_ok && (prev_rcvy_q.func == map_word.ind);
      fwd_rcvy_ind_q  <= prev_ind_q.valid && (prev_ind_q.func == map_word.rcvy);
      fwd_rcvy_rcvy_q <= prev_rcvy_ok && (prev_rcvy_q.func == map_word.rcvy);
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
  logic map_take;
  logic bank_free;

  assign map_take = frame_take && in_active;

  sdr_frer_host #(
      .CFG     (CFG),
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t)
  ) u_host (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done_i    (init_done_o),
      .open_i         ((mode_q == MODE_RUN) || (mode_q == MODE_DRAIN)),
      .map_free_i     (!map_take),
      .gen_free_i     (!read_gen),
      .func_free_i    (bank_free),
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
    map_addr  = in_i.stream.handle[HANDLE_W-1:0];
    map_wdata = '0;
    if (mode_q == MODE_INIT) begin
      map_req  = 1'b1;
      map_we   = 1'b1;
      map_addr = init_index_q;
    end else if (map_take) begin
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

  // A number given in the cycle of the next descriptor's read is forwarded
  // from the write.
  logic gen_re;
  logic [GEN_W-1:0] gen_raddr;
  logic gen_we;
  logic [GEN_W-1:0] gen_waddr;
  logic [SDR_SEQ_W-1:0] gen_wdata;
  logic gen_fwd_q;
  logic [SDR_SEQ_W-1:0] gen_fwd_data_q;
  logic b_active_q;
  // the enables of stage b are carried in b_ind_q and b_rcvy_q
  /* verilator lint_off UNUSEDSIGNAL */
  frer_map_t b_map_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SDR_SEQ_W-1:0] b_gen_q;
  logic b_discard;

  assign gen_re = read_gen || hrd_gen;
  assign gen_raddr = read_gen ? map_word.gen : hrd_index[GEN_W-1:0];

  always_comb begin
    gen_we    = 1'b0;
    gen_waddr = b_map_q.gen;
    gen_wdata = b_gen_q + SDR_SEQ_W'(1);
    if (mode_q == MODE_INIT) begin
      gen_we    = 1'b1;
      gen_waddr = init_index_q[GEN_W-1:0];
      gen_wdata = '0;
    end else if (cm_gen_write) begin
      gen_we    = 1'b1;
      gen_waddr = stage_head.index[GEN_W-1:0];
      gen_wdata = stage_head.data[SDR_SEQ_W-1:0];
    end else if (b_valid_q && b_active_q && b_map_q.gen_en && !b_discard) begin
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_fwd_q <= 1'b0;
    end else begin
      gen_fwd_q <= read_gen && gen_we && (gen_waddr == gen_raddr);
    end
  end

  always_ff @(posedge clk) begin
    gen_fwd_data_q <= gen_wdata;
    if (a_valid_q && (a_stage_q == AT_USE)) begin
      a_gen_q <= gen_fwd_q ? gen_fwd_data_q : gen_rdata;
    end
  end

  // ===========================================================================
  // Recovery function banks
  // ===========================================================================

  // Both banks hold every function and take every write. Individual recovery
  // and the scan read bank A, sequence recovery and host reads bank B. A
  // frame's reads come first, then the writes still owed, then the scan and
  // the host, so each bank takes one access a cycle.
  logic [1:0] bank_req;
  logic bank_we;
  logic [1:0][FUNC_W-1:0] bank_addr;
  logic [WORD_W-1:0] bank_wdata;
  frer_func_t init_word;
  logic [FUNC_W-1:0] scan_ptr_q;
  logic scan_go;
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

  assign write_ind  = ind_write_q.valid && !frame_read;
  assign write_rcvy = rcvy_write_q.valid && !frame_read && !ind_write_q.valid;
  assign bank_free  = !frame_read && !ind_write_q.valid && !rcvy_write_q.valid;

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
    end else if (frame_read) begin
      bank_req[0]  = read_ind;
      bank_addr[0] = map_word.ind;
      bank_req[1]  = read_rcvy;
      bank_addr[1] = map_word.rcvy;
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
      bank_req[0]  = scan_go;
      bank_addr[0] = scan_ptr_q;
      bank_req[1]  = hrd_func;
      bank_addr[1] = hrd_index[FUNC_W-1:0];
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

  frer_func_t ind_word;
  frer_func_t rcvy_word;
  logic ind_use;
  logic rcvy_use;
  logic ind_rogue;
  logic ind_consumed;
  logic rcvy_rogue;
  logic rcvy_consumed;
  logic [7:0] ind_incr;
  logic [7:0] rcvy_incr;
  logic [FRER_LOST_W-1:0] ind_lost;
  logic [FRER_LOST_W-1:0] rcvy_lost;

  assign ind_use  = a_valid_q && (a_stage_q == AT_USE) && a_ind;
  assign rcvy_use = a_valid_q && (a_stage_q == AT_USE) && a_rcvy;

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

  // ===========================================================================
  // Stage b: verdict and the writes owed
  // ===========================================================================

  cdesc_t b_desc_q;
  logic b_ind_q;
  logic b_rcvy_q;
  logic rcvy_cancel;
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

  assign rcvy_cancel = b_ind_q && !ind_pass;
  assign b_discard   = (b_ind_q && !ind_pass) || (b_rcvy_q && !rcvy_pass);

  always_comb begin
    if (b_ind_q && !ind_pass) begin
      b_reason = ind_rogue ? SDR_DROP_FRER_ROGUE : SDR_DROP_FRER_DUP;
    end else begin
      b_reason = rcvy_rogue ? SDR_DROP_FRER_ROGUE : SDR_DROP_FRER_DUP;
    end
  end

  // results are written to both banks behind the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ind_write_q  <= '0;
      rcvy_write_q <= '0;
    end else begin
      if (a_last) begin
        ind_write_q <= '{valid: a_ind, func: a_map_q.ind};
      end else if (write_ind) begin
        ind_write_q.valid <= 1'b0;
      end

      if (a_last) begin
        rcvy_write_q <= '{valid: a_rcvy, func: a_map_q.rcvy};
      end else if (write_rcvy || (b_valid_q && rcvy_cancel)) begin
        rcvy_write_q.valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Scan
  // ===========================================================================

  // A visit is due every SCAN_PERIOD cycles and waits for a free cycle of
  // bank A, so the walk does not slip. It also waits for room in the event
  // queue and pauses during a commit.
  logic [SCAN_TICK_W-1:0] scan_tick_q;
  logic scan_due_q;
  logic scan_data_q;
  logic scan_room;
  logic scan_busy;
  logic [FUNC_W-1:0] scan_func_q;
  logic scan_touched_q;
  logic scan_touch;
  logic [FUNC_W-1:0] scan_watch;
  logic [FUNC_W-1:0] decide_func;
  logic expire;
  sdr_stat_evt_t scan_stat;

  assign scan_go = (mode_q == MODE_RUN) && scan_due_q && bank_free && !latent_valid &&
      !scan_data_q && !scan_busy && scan_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_tick_q <= '0;
      scan_due_q  <= 1'b0;
      scan_data_q <= 1'b0;
      scan_ptr_q  <= '0;
    end else begin
      scan_tick_q <= scan_tick_q + SCAN_TICK_W'(1);
      scan_data_q <= scan_go;
      if (scan_tick_q == '1) begin
        scan_due_q <= 1'b1;
      end else if (scan_go) begin
        scan_due_q <= 1'b0;
      end
      if (scan_go) begin
        scan_ptr_q <= scan_ptr_q + FUNC_W'(1);
      end
    end
  end

  // Frame operations on the visited function between the scan read and its
  // decision, from a map read to the last write, make the visit leave the
  // function alone.
  assign scan_watch = scan_go ? scan_ptr_q : scan_func_q;
  assign scan_touch = (read_ind && map_word.ind == scan_watch) ||
      (read_rcvy && map_word.rcvy == scan_watch) ||
      (a_valid_q && (a_stage_q != AT_MAP) && a_ind && a_map_q.ind == scan_watch) ||
      (a_valid_q && (a_stage_q != AT_MAP) && a_rcvy && a_map_q.rcvy == scan_watch) ||
      (ind_write_q.valid && ind_write_q.func == scan_watch) ||
      (rcvy_write_q.valid && rcvy_write_q.func == scan_watch);

  always_ff @(posedge clk) begin
    if (scan_go) begin
      scan_func_q    <= scan_ptr_q;
      scan_touched_q <= scan_touch;
    end else begin
      scan_touched_q <= scan_touched_q || scan_touch;
    end
  end

  sdr_frer_scan u_scan (
      .clk           (clk),
      .rst_n         (rst_n),
      .data_valid_i  (scan_data_q),
      .func_i        (scan_func_q),
      .word_i        (frer_func_t'(bank_rdata[0])),
      .scan_word_i   (frer_scan_t'(scan_rdata)),
      .mono_i        (now_i.mono),
      .ms_o          (ms_q),
      .decide_func_o (decide_func),
      .decide_take_i (fresh_q[decide_func] || expired_q[decide_func]),
      .decide_busy_i (scan_touched_q || scan_touch),
      .expire_o      (expire),
      .latent_valid_o(latent_valid),
      .latent_func_o (latent_func),
      .latent_word_o (latent_word),
      .stat_o        (scan_stat),
      .busy_o        (scan_busy)
  );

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
      if (cm_fresh) begin
        fresh_q <= fresh_q | ~mapped;
      end
      if (b_valid_q && b_ind_q && ind_consumed) begin
        fresh_q[b_map_q.ind]   <= 1'b0;
        expired_q[b_map_q.ind] <= 1'b0;
      end
      if (b_valid_q && b_rcvy_q && !rcvy_cancel && rcvy_consumed) begin
        fresh_q[b_map_q.rcvy]   <= 1'b0;
        expired_q[b_map_q.rcvy] <= 1'b0;
      end
      if (expire) begin
        expired_q[decide_func] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================

  logic   out_push;
  logic   out_ready;
  cdesc_t out_data;

  always_comb begin
    out_data = b_desc_q;
    if (commit_end) begin
      out_data = token_q;
    end else if (b_active_q) begin
      if (b_discard) begin
        out_data.stream.drop = 1'b1;
        out_data.stream.drop_reason = b_reason;
      end else begin
        if (b_map_q.gen_en) begin
          out_data.stream.seq = b_gen_q;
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

  assign out_push = b_valid_q || commit_end;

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
          valid: b_valid_q && b_active_q && b_discard,
          kind: SDR_EVT_DROP,
          drop: b_reason,
          port: b_desc_q.desc.src_port,
          bytes: b_desc_q.desc.len
      };
    end
  end

  assign pipe_busy = a_valid_q || b_valid_q || ind_write_q.valid || rcvy_write_q.valid ||
      scan_data_q || scan_busy;

  // ===========================================================================
  // Recovery statistics
  // ===========================================================================

  sdr_stat_evt_t ind_stat;
  sdr_stat_evt_t rcvy_stat;

  assign ind_stat = '{
          valid: b_valid_q && b_ind_q && (ind_incr != '0),
          index: SDR_HANDLE_W'(b_map_q.ind),
          incr: ind_incr,
          lost: ind_lost
      };
  assign rcvy_stat = '{
          valid: b_valid_q && b_rcvy_q && !rcvy_cancel && (rcvy_incr != '0),
          index: SDR_HANDLE_W'(b_map_q.rcvy),
          incr: rcvy_incr,
          lost: rcvy_lost
      };

  sdr_frer_stat #(
      .DEPTH(STAT_DEPTH)
  ) u_stat (
      .clk        (clk),
      .rst_n      (rst_n),
      .ind_i      (ind_stat),
      .rcvy_i     (rcvy_stat),
      .scan_i     (scan_stat),
      .scan_room_o(scan_room),
      .stat_o     (rf_stat_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_ready)
  else $error("sdr_frer: output FIFO overflow");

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
  assert property (@(posedge clk) disable iff (!rst_n) (mode_q == MODE_COMMIT) |-> !pipe_busy)
  else $error("sdr_frer: frame or scan in flight during a commit");

  a_token_alone :
  assert property (@(posedge clk) disable iff (!rst_n) commit_end |-> !b_valid_q)
  else $error("sdr_frer: token and frame at the output together");

  a_no_stage_during_init :
  assert property (@(posedge clk) disable iff (!rst_n) stage_pop |-> (mode_q == MODE_COMMIT))
  else $error("sdr_frer: staged entry applied outside a commit");

  a_writes_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      a_last |-> !ind_write_q.valid && !rcvy_write_q.valid)
  else $error("sdr_frer: a recovery write still owed when the next result is due");

  a_gen_write_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      cm_gen_write |-> !(b_valid_q && b_active_q && b_map_q.gen_en))
  else $error("sdr_frer: generator written by a commit and a frame together");

  a_expire_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      expire |-> !(b_valid_q && ((b_ind_q && b_map_q.ind == decide_func) ||
      (b_rcvy_q && b_map_q.rcvy == decide_func))))
  else $error("sdr_frer: scan expiry met a frame of the same function");

  a_known_ctl :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid_i, out_ready_i, stage_valid_i, hrd_valid_i}
  ))
  else $error("sdr_frer: unknown handshake");
`endif

endmodule
