// =============================================================================
// sdr_psfp_meter.sv : two-rate three-colour meters with bucket bypass
// =============================================================================

module sdr_psfp_meter
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    localparam int unsigned INDEX_W = $clog2(CFG.num_meters)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    output logic                      init_done_o,
    // frame request, the go decision three cycles later and the verdict in
    // the combinational result six cycles after the request
    input  logic                      req_i,
    input  logic [       INDEX_W-1:0] req_index_i,
    input  logic [    SDR_TIME_W-1:0] req_mono_i,
    input  logic [     SDR_LEN_W-1:0] req_len_i,
    input  logic                      go_i,
    output logic                      res_valid_o,
    output logic                      res_drop_o,
    output logic                      res_yellow_o,
    // host read, data one cycle after the request
    input  logic                      hrd_i,
    input  logic [       INDEX_W-1:0] hrd_index_i,
    output logic [SDR_TBL_DATA_W-1:0] hrd_data_o,
    // commit write
    input  logic                      cw_i,
    output logic                      cw_ready_o,
    input  logic [       INDEX_W-1:0] cw_index_i,
    // the host word also holds reserved bits and the RO MARK_RED bit
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [SDR_TBL_DATA_W-1:0] cw_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [    SDR_TIME_W-1:0] mono_i,
    input  logic                      cw_end_i,
    output logic                      busy_o
);

  localparam int unsigned METERS = CFG.num_meters;
  localparam int unsigned RATE_W = 24;
  localparam int unsigned BURST_W = 24;
  localparam int unsigned BUCKET_W = 48;
  localparam int unsigned HALF_W = SDR_TIME_W / 2;
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned DEPTH = 8;

  typedef struct packed {
    logic valid;
    logic mark_red_en;
    logic drop_yellow;
    logic coupling;
    logic [RATE_W-1:0] cir;
    logic [RATE_W-1:0] eir;
    logic [BURST_W-1:0] cbs;
    logic [BURST_W-1:0] ebs;
    logic [BUCKET_W-1:0] cap_c;
    logic [BUCKET_W-1:0] cap_e;
  } meter_cfg_t;

  typedef struct packed {
    logic [BUCKET_W-1:0]   tc;
    logic [BUCKET_W-1:0]   te;
    logic [SDR_TIME_W-1:0] last;
  } meter_state_t;

  // the newest meter update, for a frame of the same meter right behind
  typedef struct packed {
    logic valid;
    logic [INDEX_W-1:0] index;
    logic [SDR_TIME_W-1:0] last;
  } meta_t;

  typedef struct packed {
    logic red;
    logic [BUCKET_W-1:0] tc;
    logic [BUCKET_W-1:0] te;
  } bucket_t;

  // x 8 x 10^6 = x 15,625 x 2^9, as two shift-add halves
  function automatic logic [BUCKET_W-1:0] scale_high(input logic [BURST_W-1:0] value);
    return (BUCKET_W'(value) << 14) - (BUCKET_W'(value) << 10);
  endfunction

  function automatic logic [BUCKET_W-1:0] scale_low(input logic [BURST_W-1:0] value);
    return (BUCKET_W'(value) << 8) + (BUCKET_W'(value) << 3) + BUCKET_W'(value);
  endfunction

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  logic init_done_q;
  logic [INDEX_W-1:0] init_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q  <= 1'b0;
      init_index_q <= '0;
    end else if (!init_done_q) begin
      init_index_q <= init_index_q + INDEX_W'(1);
      if (init_index_q == INDEX_W'(METERS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // ===========================================================================
  // Commit writes
  // ===========================================================================

  logic cw_q;
  logic [1:0] cw_step_q;
  logic cw_take;
  logic cw_flush;
  logic cw_read;
  logic cw_write;
  logic [BUCKET_W-1:0] old_cap_c_q;
  logic [BUCKET_W-1:0] old_cap_e_q;
  meter_state_t old_state_q;
  logic [METERS-1:0] clip_this_q;
  logic [INDEX_W-1:0] cw_index_q;
  meter_cfg_t cw_cfg_q;
  logic [BUCKET_W-1:0] cw_cap_c_high_q;
  logic [BUCKET_W-1:0] cw_cap_c_low_q;
  logic [BUCKET_W-1:0] cw_cap_e_high_q;
  logic [BUCKET_W-1:0] cw_cap_e_low_q;
  meter_cfg_t cw_cfg;
  logic cw_fresh;
  logic [METERS-1:0] valid_q;
  logic [METERS-1:0] valid_new_q;
  logic [METERS-1:0] clip_q;
  logic [METERS-1:0] red_q;

  // A meter still waiting for the clip of an earlier commit is clipped to
  // those burst sizes first, by a read and write of its state, because the
  // lazy clip only knows the newest sizes.
  assign cw_flush = clip_q[cw_index_q] && !clip_this_q[cw_index_q];
  assign cw_read = cw_q && (cw_step_q == 2'd0) && cw_flush;
  assign cw_write = cw_q && (((cw_step_q == 2'd0) && !cw_flush) || (cw_step_q == 2'd2));
  assign cw_ready_o = !cw_q || cw_write;
  assign cw_take = cw_i && cw_ready_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_q      <= 1'b0;
      cw_step_q <= '0;
    end else begin
      if (cw_take) begin
        cw_q <= 1'b1;
      end else if (cw_write) begin
        cw_q <= 1'b0;
      end
      if (cw_write) begin
        cw_step_q <= '0;
      end else if (cw_read || cw_step_q == 2'd1) begin
        cw_step_q <= cw_step_q + 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cw_take) begin
      cw_index_q <= cw_index_i;
      cw_cfg_q <= '{
          valid: cw_data_i[31],
          mark_red_en: cw_data_i[26],
          drop_yellow: cw_data_i[25],
          coupling: cw_data_i[24],
          cir: cw_data_i[23:0],
          eir: cw_data_i[55:32],
          cbs: cw_data_i[87:64],
          ebs: cw_data_i[119:96],
          cap_c: '0,
          cap_e: '0
      };
      cw_cap_c_high_q <= scale_high(cw_data_i[87:64]);
      cw_cap_c_low_q <= scale_low(cw_data_i[87:64]);
      cw_cap_e_high_q <= scale_high(cw_data_i[119:96]);
      cw_cap_e_low_q <= scale_low(cw_data_i[119:96]);
    end
  end

  always_comb begin
    cw_cfg = cw_cfg_q;
    cw_cfg.cap_c = (cw_cap_c_high_q + cw_cap_c_low_q) << 9;
    cw_cfg.cap_e = (cw_cap_e_high_q + cw_cap_e_low_q) << 9;
  end

  // A meter made valid starts full, and one already valid is clipped when
  // its next frame reads it. valid_q holds the state before the commit, so
  // several writes to one meter act as the last one alone.
  assign cw_fresh = cw_write && cw_cfg_q.valid && !valid_q[cw_index_q];

  // ===========================================================================
  // Configuration and state RAMs
  // ===========================================================================

  logic cfg_req;
  logic cfg_we;
  logic [INDEX_W-1:0] cfg_addr;
  meter_cfg_t cfg_wdata;
  meter_cfg_t cfg_rdata;
  logic st_req;
  logic st_we;
  logic [INDEX_W-1:0] st_addr;
  meter_state_t st_wdata;
  meter_state_t st_rdata;
  logic wb_valid;
  logic [INDEX_W-1:0] wb_index;
  meter_state_t wb_state;

  always_comb begin
    cfg_req   = 1'b0;
    cfg_we    = 1'b0;
    cfg_addr  = req_index_i;
    cfg_wdata = cw_cfg;
    st_req    = 1'b0;
    st_we     = 1'b0;
    st_addr   = req_index_i;
    st_wdata  = wb_state;
    if (!init_done_q) begin
      cfg_req   = 1'b1;
      cfg_we    = 1'b1;
      cfg_addr  = init_index_q;
      cfg_wdata = '0;
      st_req    = 1'b1;
      st_we     = 1'b1;
      st_addr   = init_index_q;
      st_wdata  = '0;
    end else if (cw_read) begin
      cfg_req  = 1'b1;
      cfg_addr = cw_index_q;
      st_req   = 1'b1;
      st_addr  = cw_index_q;
    end else if (cw_write) begin
      cfg_req  = 1'b1;
      cfg_we   = 1'b1;
      cfg_addr = cw_index_q;
      st_req   = cw_fresh || (cw_step_q == 2'd2);
      st_we    = 1'b1;
      st_addr  = cw_index_q;
      if (cw_fresh) begin
        st_wdata = '{tc: cw_cfg.cap_c, te: cw_cfg.cap_e, last: mono_i};
      end else begin
        st_wdata = '{
            tc: (old_state_q.tc > old_cap_c_q) ? old_cap_c_q : old_state_q.tc,
            te: (old_state_q.te > old_cap_e_q) ? old_cap_e_q : old_state_q.te,
            last: old_state_q.last
        };
      end
    end else
    if (cw_q) begin
    end else begin
      cfg_req = req_i || hrd_i;
      if (hrd_i) begin
        cfg_addr = hrd_index_i;
      end
      st_req = req_i || wb_valid;
      if (wb_valid) begin
        st_we   = 1'b1;
        st_addr = wb_index;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cw_step_q == 2'd1) begin
      old_cap_c_q <= cfg_rdata.cap_c;
      old_cap_e_q <= cfg_rdata.cap_e;
      old_state_q <= st_rdata;
    end
  end

  sdr_ram_sp #(
      .WIDTH       ($bits(meter_cfg_t)),
      .DEPTH       (METERS),
      .READ_LATENCY(1)
  ) u_cfg_ram (
      .clk    (clk),
      .req_i  (cfg_req),
      .we_i   (cfg_we),
      .addr_i (cfg_addr),
      .wdata_i(cfg_wdata),
      .rdata_o(cfg_rdata)
  );

  sdr_ram_sp #(
      .WIDTH       ($bits(meter_state_t)),
      .DEPTH       (METERS),
      .READ_LATENCY(1)
  ) u_state_ram (
      .clk    (clk),
      .req_i  (st_req),
      .we_i   (st_we),
      .addr_i (st_addr),
      .wdata_i(st_wdata),
      .rdata_o(st_rdata)
  );

  // ===========================================================================
  // Host read
  // ===========================================================================

  logic [INDEX_W-1:0] hrd_index_q;

  always_ff @(posedge clk) begin
    if (hrd_i) begin
      hrd_index_q <= hrd_index_i;
    end
  end

  always_comb begin
    hrd_data_o         = '0;
    hrd_data_o[23:0]   = cfg_rdata.cir;
    hrd_data_o[24]     = cfg_rdata.coupling;
    hrd_data_o[25]     = cfg_rdata.drop_yellow;
    hrd_data_o[26]     = cfg_rdata.mark_red_en;
    hrd_data_o[31]     = cfg_rdata.valid;
    hrd_data_o[55:32]  = cfg_rdata.eir;
    hrd_data_o[87:64]  = cfg_rdata.cbs;
    hrd_data_o[119:96] = cfg_rdata.ebs;
    hrd_data_o[127]    = red_q[hrd_index_q];
  end

  // ===========================================================================
  // Stage valid
  // ===========================================================================

  // stage_q[s] marks a frame s cycles after its request
  logic [DEPTH-1:1] stage_q;
  logic wb_pend_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[DEPTH-2:1], req_i};
    end
  end

  assign busy_o = (stage_q != '0) || wb_pend_q || cw_q;

  // ===========================================================================
  // Newest update of a meter
  // ===========================================================================

  // meta_q names the meter and time of the newest frame that updated a meter,
  // from its go stage on, and res_q holds its buckets from its result stage
  // on. A request at least four cycles behind it finds both in time, so
  // one frame of bypass covers the state RAM write-back.
  meta_t meta_q;
  bucket_t res_q;

  // ===========================================================================
  // Request (stage 0)
  // ===========================================================================

  logic [INDEX_W-1:0] index1_q;
  logic [SDR_TIME_W-1:0] mono1_q;
  logic [BUCKET_W-1:0] bits_high1_q;
  logic [BUCKET_W-1:0] bits_low1_q;
  logic match1_q;
  logic clip1_q;
  logic red1_q;

  always_ff @(posedge clk) begin
    index1_q     <= req_index_i;
    mono1_q      <= req_mono_i;
    bits_high1_q <= scale_high(BURST_W'(req_len_i));
    bits_low1_q  <= scale_low(BURST_W'(req_len_i));
    match1_q     <= meta_q.valid && (meta_q.index == req_index_i);
    clip1_q      <= clip_q[req_index_i];
    red1_q       <= red_q[req_index_i];
  end

  // ===========================================================================
  // Elapsed time (stage 1)
  // ===========================================================================

  logic [SDR_TIME_W-1:0] last_prev;

  assign last_prev = match1_q ? meta_q.last : st_rdata.last;

  logic [HALF_W:0] dt_low2_q;
  logic [HALF_W-1:0] dt_high2_q;
  // only the bits that tell a long time are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HALF_W-1:0] dt_high_less1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HALF_W-1:CHUNK_W-1] dt_high_less2_q;
  logic high_gt2_q;
  logic high_eq2_q;
  logic low_gt2_q;
  logic [SDR_TIME_W-1:0] last2_q;
  logic [SDR_TIME_W-1:0] mono2_q;
  logic [INDEX_W-1:0] index2_q;
  logic match2_q;
  logic red2_q;
  meter_cfg_t cfg2_q;
  logic [RATE_W:0] rate_sum2_q;
  logic [BUCKET_W-1:0] tc2_q;
  logic [BUCKET_W-1:0] te2_q;
  logic [BUCKET_W-1:0] bits2_q;

  // both high halves are formed, the borrow of the low half picks one
  assign dt_high_less1 = mono1_q[SDR_TIME_W-1:HALF_W] + ~last_prev[SDR_TIME_W-1:HALF_W];

  always_ff @(posedge clk) begin
    dt_low2_q       <= {1'b0, mono1_q[HALF_W-1:0]} - {1'b0, last_prev[HALF_W-1:0]};
    dt_high2_q      <= mono1_q[SDR_TIME_W-1:HALF_W] - last_prev[SDR_TIME_W-1:HALF_W];
    dt_high_less2_q <= dt_high_less1[HALF_W-1:CHUNK_W-1];
    high_gt2_q      <= mono1_q[SDR_TIME_W-1:HALF_W] > last_prev[SDR_TIME_W-1:HALF_W];
    high_eq2_q      <= mono1_q[SDR_TIME_W-1:HALF_W] == last_prev[SDR_TIME_W-1:HALF_W];
    low_gt2_q       <= mono1_q[HALF_W-1:0] > last_prev[HALF_W-1:0];
    last2_q         <= last_prev;
    mono2_q         <= mono1_q;
    index2_q        <= index1_q;
    match2_q        <= match1_q;
    red2_q          <= red1_q;
    cfg2_q          <= cfg_rdata;
    rate_sum2_q     <= (RATE_W + 1)'(cfg_rdata.cir) + (RATE_W + 1)'(cfg_rdata.eir);
    tc2_q           <= (clip1_q && st_rdata.tc > cfg_rdata.cap_c) ? cfg_rdata.cap_c : st_rdata.tc;
    te2_q           <= (clip1_q && st_rdata.te > cfg_rdata.cap_e) ? cfg_rdata.cap_e : st_rdata.te;
    bits2_q         <= (bits_high1_q + bits_low1_q) << 9;
  end

  // ===========================================================================
  // Rate products (stages 2 to 6)
  // ===========================================================================

  logic later2;
  logic huge2;

  // Any product of 2^47 or more fills every bucket, so a time that long
  // saturates the products and the high time chunk stays below 2^15.
  assign later2 = high_gt2_q || (high_eq2_q && low_gt2_q);
  assign huge2 = dt_low2_q[HALF_W] ? (dt_high_less2_q != '0) :
      (dt_high2_q[HALF_W-1:CHUNK_W-1] != '0);

  logic [BUCKET_W-1:0] prod_c;
  logic [BUCKET_W-1:0] prod_e;
  logic [BUCKET_W-1:0] prod_ce;

  sdr_psfp_mul #(
      .RATE_W(RATE_W)
  ) u_mul_c (
      .clk      (clk),
      .rate_i   (cfg2_q.cir),
      .dt_low_i (dt_low2_q[HALF_W-1:0]),
      .dt_high_i(dt_high2_q[CHUNK_W-1:0]),
      .borrow_i (dt_low2_q[HALF_W]),
      .zero_i   (!later2),
      .huge_i   (huge2),
      .prod_o   (prod_c)
  );

  sdr_psfp_mul #(
      .RATE_W(RATE_W)
  ) u_mul_e (
      .clk      (clk),
      .rate_i   (cfg2_q.eir),
      .dt_low_i (dt_low2_q[HALF_W-1:0]),
      .dt_high_i(dt_high2_q[CHUNK_W-1:0]),
      .borrow_i (dt_low2_q[HALF_W]),
      .zero_i   (!later2),
      .huge_i   (huge2),
      .prod_o   (prod_e)
  );

  // the coupled excess fill takes both products at once
  sdr_psfp_mul #(
      .RATE_W(RATE_W + 2)
  ) u_mul_ce (
      .clk      (clk),
      .rate_i   ((RATE_W + 2)'(rate_sum2_q)),
      .dt_low_i (dt_low2_q[HALF_W-1:0]),
      .dt_high_i(dt_high2_q[CHUNK_W-1:0]),
      .borrow_i (dt_low2_q[HALF_W]),
      .zero_i   (!later2),
      .huge_i   (huge2),
      .prod_o   (prod_ce)
  );

  logic [SDR_TIME_W-1:0] last3_q;
  logic [INDEX_W-1:0] index3_q;
  logic match3_q;
  logic red3_q;
  meter_cfg_t cfg3_q;
  logic [BUCKET_W-1:0] tc3_q;
  logic [BUCKET_W-1:0] te3_q;
  logic [BUCKET_W-1:0] bits3_q;

  always_ff @(posedge clk) begin
    last3_q  <= later2 ? mono2_q : last2_q;
    index3_q <= index2_q;
    match3_q <= match2_q;
    red3_q   <= red2_q;
    cfg3_q   <= cfg2_q;
    tc3_q    <= tc2_q;
    te3_q    <= te2_q;
    bits3_q  <= bits2_q;
  end

  // ===========================================================================
  // Go decision and bucket bypass (stage 3)
  // ===========================================================================

  logic used3;

  assign used3 = stage_q[3] && go_i && cfg3_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= '0;
    end else if (cw_i) begin
      meta_q.valid <= 1'b0;
    end else if (used3) begin
      meta_q <= '{valid: 1'b1, index: index3_q, last: last3_q};
    end
  end

  logic used4_q;
  logic [SDR_TIME_W-1:0] last4_q;
  logic [INDEX_W-1:0] index4_q;
  // the burst sizes in bytes ride along unused, to keep one struct
  /* verilator lint_off UNUSEDSIGNAL */
  meter_cfg_t cfg4_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic red4_q;
  logic [BUCKET_W-1:0] tc4_q;
  logic [BUCKET_W-1:0] te4_q;
  logic [BUCKET_W-1:0] bits4_q;

  always_ff @(posedge clk) begin
    used4_q  <= used3;
    last4_q  <= last3_q;
    index4_q <= index3_q;
    cfg4_q   <= cfg3_q;
    red4_q   <= match3_q ? res_q.red : red3_q;
    tc4_q    <= match3_q ? res_q.tc : tc3_q;
    te4_q    <= match3_q ? res_q.te : te3_q;
    bits4_q  <= bits3_q;
  end

  // ===========================================================================
  // Thresholds and colour (stages 4 to 6)
  // ===========================================================================

  logic used6_q;
  logic [SDR_TIME_W-1:0] last6_q;
  logic [INDEX_W-1:0] index6_q;
  logic drop6;
  logic yellow6;
  logic red_state6;
  logic [BUCKET_W-1:0] tc_new6;
  logic [BUCKET_W-1:0] te_new6;

  sdr_psfp_mcolour #(
      .INDEX_W (INDEX_W),
      .BUCKET_W(BUCKET_W)
  ) u_colour (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid_i      (stage_q[6]),
      .used_i       (used4_q),
      .last_i       (last4_q),
      .index_i      (index4_q),
      .red_i        (red4_q),
      .tc_i         (tc4_q),
      .te_i         (te4_q),
      .bits_i       (bits4_q),
      .cap_c_i      (cfg4_q.cap_c),
      .cap_e_i      (cfg4_q.cap_e),
      .mark_red_en_i(cfg4_q.mark_red_en),
      .drop_yellow_i(cfg4_q.drop_yellow),
      .coupling_i   (cfg4_q.coupling),
      .prod_c_i     (prod_c),
      .prod_e_i     (prod_e),
      .prod_ce_i    (prod_ce),
      .used_o       (used6_q),
      .last_o       (last6_q),
      .index_o      (index6_q),
      .drop_o       (drop6),
      .yellow_o     (yellow6),
      .red_state_o  (red_state6),
      .tc_o         (tc_new6),
      .te_o         (te_new6)
  );

  assign res_valid_o  = stage_q[6];
  assign res_drop_o   = stage_q[6] && used6_q && drop6;
  assign res_yellow_o = stage_q[6] && used6_q && yellow6;

  // The write-back waits a cycle when a request takes the state RAM. The next
  // result is at least four cycles away, and a request of the same meter in
  // between takes the buckets from res_q.
  logic [SDR_TIME_W-1:0] wb_last_q;
  logic [INDEX_W-1:0] wb_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_pend_q <= 1'b0;
    end else if (stage_q[6] && used6_q) begin
      wb_pend_q <= 1'b1;
    end else if (wb_valid) begin
      wb_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_q[6] && used6_q) begin
      res_q      <= '{red: red_state6, tc: tc_new6, te: te_new6};
      wb_last_q  <= last6_q;
      wb_index_q <= index6_q;
    end
  end

  // ===========================================================================
  // State write-back and per-meter flags
  // ===========================================================================

  assign wb_valid = wb_pend_q && !req_i;
  assign wb_index = wb_index_q;
  assign wb_state = '{tc: res_q.tc, te: res_q.te, last: wb_last_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q     <= '0;
      valid_new_q <= '0;
      clip_q      <= '0;
      clip_this_q <= '0;
      red_q       <= '0;
    end else begin
      if (cw_write) begin
        valid_new_q[cw_index_q] <= cw_cfg_q.valid;
        clip_q[cw_index_q]      <= cw_cfg_q.valid && valid_q[cw_index_q];
        clip_this_q[cw_index_q] <= 1'b1;
        red_q[cw_index_q]       <= 1'b0;
      end
      if (cw_end_i) begin
        valid_q     <= valid_new_q;
        clip_this_q <= '0;
      end
      if (wb_valid) begin
        clip_q[wb_index] <= 1'b0;
      end
      if (stage_q[6] && used6_q && red_state6) begin
        red_q[index6_q] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_req_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) req_i |-> (stage_q[3:1] == '0))
  else $error("sdr_psfp_meter: requests closer than four cycles");

  a_wb_slot :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> !req_i && !cw_q)
  else $error("sdr_psfp_meter: state write-back meets a read");

  a_wb_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) stage_q[6] && used6_q |-> !wb_pend_q)
  else $error("sdr_psfp_meter: result while the previous write-back waits");

  a_host_slot :
  assert property (@(posedge clk) disable iff (!rst_n) hrd_i |-> !req_i && !cw_q && init_done_q)
  else $error("sdr_psfp_meter: host read meets another access");

  a_end_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) cw_end_i |-> !cw_q && !cw_i)
  else $error("sdr_psfp_meter: commit ended with a write in flight");

  a_commit_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) cw_i |-> (stage_q == '0) && !req_i)
  else $error("sdr_psfp_meter: commit write with frames in flight");

  a_one_colour :
  assert property (@(posedge clk) disable iff (!rst_n) !(res_drop_o && res_yellow_o))
  else $error("sdr_psfp_meter: frame both dropped and passed yellow");
`endif

endmodule
