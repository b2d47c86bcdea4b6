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
    // frame request, then the go decision four cycles later
    input  logic                      req_i,
    input  logic [       INDEX_W-1:0] req_index_i,
    input  logic [    SDR_TIME_W-1:0] req_mono_i,
    input  logic [     SDR_LEN_W-1:0] req_len_i,
    input  logic                      go_i,
    // verdict twelve cycles after the request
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
  localparam int unsigned HIST = 4;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned HALF_W = SDR_TIME_W / 2;
  localparam int unsigned DEPTH = 14;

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

  typedef struct packed {
    logic used;
    logic [INDEX_W-1:0] index;
    logic mark_red_en;
    logic drop_yellow;
    logic coupling;
    logic [BUCKET_W-1:0] cap_c;
    logic [BUCKET_W-1:0] cap_e;
    logic [BUCKET_W-1:0] tc;
    logic [BUCKET_W-1:0] te;
    logic [BUCKET_W-1:0] bits;
    logic [SDR_TIME_W-1:0] last;
  } slot_t;

  typedef struct packed {
    logic valid;
    logic [INDEX_W-1:0] index;
    logic [SDR_TIME_W-1:0] last;
  } last_hist_t;

  typedef struct packed {
    logic valid;
    logic [INDEX_W-1:0] index;
    logic red;
    logic [BUCKET_W-1:0] tc;
    logic [BUCKET_W-1:0] te;
  } bucket_hist_t;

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
  // Stage valid and slot pipeline
  // ===========================================================================

  logic [DEPTH-1:0] stage_q;
  logic [DEPTH-2:0][SLOT_W-1:0] stage_slot_q;
  logic [SLOT_W-1:0] slot_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q     <= '0;
      slot_next_q <= '0;
    end else begin
      stage_q <= {stage_q[DEPTH-2:0], req_i};
      if (req_i) begin
        slot_next_q <= slot_next_q + SLOT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_slot_q <= {stage_slot_q[DEPTH-3:0], slot_next_q};
  end

  assign busy_o = (stage_q != '0) || cw_q;

  // ===========================================================================
  // Read capture and frame bits (stages 1 and 2)
  // ===========================================================================

  logic [INDEX_W-1:0] index1_q;
  logic [INDEX_W-1:0] index2_q;
  logic [SDR_TIME_W-1:0] mono1_q;
  logic [SDR_TIME_W-1:0] mono2_q;
  logic [BUCKET_W-1:0] bits_high1_q;
  logic [BUCKET_W-1:0] bits_low1_q;
  logic [BUCKET_W-1:0] bits2_q;
  meter_cfg_t cfg2_q;
  meter_state_t st2_q;
  logic clip2_q;

  always_ff @(posedge clk) begin
    index1_q     <= req_index_i;
    mono1_q      <= req_mono_i;
    bits_high1_q <= scale_high(BURST_W'(req_len_i));
    bits_low1_q  <= scale_low(BURST_W'(req_len_i));
    index2_q     <= index1_q;
    mono2_q      <= mono1_q;
    bits2_q      <= (bits_high1_q + bits_low1_q) << 9;
    cfg2_q       <= cfg_rdata;
    st2_q        <= st_rdata;
    clip2_q      <= clip_q[index1_q];
  end

  // ===========================================================================
  // Elapsed time (stages 2 and 3)
  // ===========================================================================

  last_hist_t [HIST-1:0] lhist_q;
  logic [SDR_TIME_W-1:0] last_prev;
  logic [BUCKET_W-1:0] tc_clip;
  logic [BUCKET_W-1:0] te_clip;

  // newest matching update not yet in the state RAM
  always_comb begin
    last_prev = st2_q.last;
    for (int h = HIST - 1; h >= 0; h--) begin
      if (lhist_q[h].valid && lhist_q[h].index == index2_q) begin
        last_prev = lhist_q[h].last;
      end
    end
  end

  assign tc_clip = (clip2_q && st2_q.tc > cfg2_q.cap_c) ? cfg2_q.cap_c : st2_q.tc;
  assign te_clip = (clip2_q && st2_q.te > cfg2_q.cap_e) ? cfg2_q.cap_e : st2_q.te;

  logic [HALF_W:0] dt_low3_q;
  logic [HALF_W-1:0] dt_high3_q;
  logic high_gt3_q;
  logic high_eq3_q;
  logic low_gt3_q;
  logic [SDR_TIME_W-1:0] last3_q;
  logic [SDR_TIME_W-1:0] mono3_q;
  logic [INDEX_W-1:0] index3_q;
  // the burst sizes in bytes ride along unused, to keep one struct
  /* verilator lint_off UNUSEDSIGNAL */
  meter_cfg_t cfg3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BUCKET_W-1:0] tc3_q;
  logic [BUCKET_W-1:0] te3_q;
  logic [BUCKET_W-1:0] bits3_q;

  always_ff @(posedge clk) begin
    dt_low3_q  <= {1'b0, mono2_q[HALF_W-1:0]} - {1'b0, last_prev[HALF_W-1:0]};
    dt_high3_q <= mono2_q[SDR_TIME_W-1:HALF_W] - last_prev[SDR_TIME_W-1:HALF_W];
    high_gt3_q <= mono2_q[SDR_TIME_W-1:HALF_W] > last_prev[SDR_TIME_W-1:HALF_W];
    high_eq3_q <= mono2_q[SDR_TIME_W-1:HALF_W] == last_prev[SDR_TIME_W-1:HALF_W];
    low_gt3_q  <= mono2_q[HALF_W-1:0] > last_prev[HALF_W-1:0];
    last3_q    <= last_prev;
    mono3_q    <= mono2_q;
    index3_q   <= index2_q;
    cfg3_q     <= cfg2_q;
    tc3_q      <= tc_clip;
    te3_q      <= te_clip;
    bits3_q    <= bits2_q;
  end

  logic later3;
  logic [HALF_W-1:0] dt_high3;
  logic [SDR_TIME_W-1:0] last_new3;

  assign later3 = high_gt3_q || (high_eq3_q && low_gt3_q);
  assign dt_high3 = dt_high3_q - HALF_W'(dt_low3_q[HALF_W]);
  assign last_new3 = later3 ? mono3_q : last3_q;

  logic [BUCKET_W-1:0] dt4_q;
  logic [RATE_W-1:0] cir4_q;
  logic [RATE_W-1:0] eir4_q;
  slot_t slot4_q;

  // dt of 2^48 ns or more fills any bucket at the smallest rate, so it is
  // clipped there and the product stays within 48 bits
  always_ff @(posedge clk) begin
    if (!later3) begin
      dt4_q <= '0;
    end else if (dt_high3[HALF_W-1:BUCKET_W-HALF_W] != '0) begin
      dt4_q <= '1;
    end else begin
      dt4_q <= {dt_high3[BUCKET_W-HALF_W-1:0], dt_low3_q[HALF_W-1:0]};
    end
    cir4_q <= cfg3_q.cir;
    eir4_q <= cfg3_q.eir;
    slot4_q <= '{
        used: cfg3_q.valid,
        index: index3_q,
        mark_red_en: cfg3_q.mark_red_en,
        drop_yellow: cfg3_q.drop_yellow,
        coupling: cfg3_q.coupling,
        cap_c: cfg3_q.cap_c,
        cap_e: cfg3_q.cap_e,
        tc: tc3_q,
        te: te3_q,
        bits: bits3_q,
        last: last_new3
    };
  end

  // ===========================================================================
  // Go decision and frame slots (stage 4)
  // ===========================================================================

  slot_t slot_q[SLOTS];
  logic  used4;

  assign used4 = go_i && slot4_q.used;

  always_ff @(posedge clk) begin
    if (stage_q[3]) begin
      slot_q[stage_slot_q[3]] <= slot4_q;
      slot_q[stage_slot_q[3]].used <= used4;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lhist_q <= '0;
    end else if (cw_i) begin
      lhist_q <= '0;
    end else if (stage_q[3] && used4) begin
      lhist_q <= {
        lhist_q[HIST-2:0], last_hist_t'{valid: 1'b1, index: slot4_q.index, last: slot4_q.last}
      };
    end
  end

  // ===========================================================================
  // Rate products (stages 4 to 8)
  // ===========================================================================

  logic [BUCKET_W-1:0] prod_c;
  logic [BUCKET_W-1:0] prod_e;

  sdr_psfp_mul #(
      .RATE_W(RATE_W),
      .TIME_W(BUCKET_W)
  ) u_mul_c (
      .clk   (clk),
      .rate_i(cir4_q),
      .time_i(dt4_q),
      .prod_o(prod_c)
  );

  sdr_psfp_mul #(
      .RATE_W(RATE_W),
      .TIME_W(BUCKET_W)
  ) u_mul_e (
      .clk   (clk),
      .rate_i(eir4_q),
      .time_i(dt4_q),
      .prod_o(prod_e)
  );

  // ===========================================================================
  // Bucket bypass select (stage 7 for stage 8)
  // ===========================================================================

  bucket_hist_t [HIST-1:0] bhist_q;
  bucket_hist_t [HIST-1:0] bhist_next;
  bucket_hist_t bucket_push;
  logic bucket_push_en;
  logic [HIST-1:0] match8_q;
  logic any8_q;
  // each stage reads only the slot fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t slot7;
  slot_t slot8;
  /* verilator lint_on UNUSEDSIGNAL */

  assign slot7 = slot_q[stage_slot_q[6]];
  assign slot8 = slot_q[stage_slot_q[7]];

  always_comb begin
    bhist_next = bhist_q;
    if (bucket_push_en) begin
      bhist_next = {bhist_q[HIST-2:0], bucket_push};
    end
  end

  // Matches are taken against the history as it will be in the next cycle,
  // which already holds the frame four cycles ahead.
  always_ff @(posedge clk) begin
    any8_q   <= 1'b0;
    match8_q <= '0;
    for (int h = HIST - 1; h >= 0; h--) begin
      if (bhist_next[h].valid && bhist_next[h].index == slot7.index) begin
        match8_q <= HIST'(1) << h;
        any8_q   <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Bucket fill (stages 8 and 9)
  // ===========================================================================

  logic [BUCKET_W-1:0] tc_in;
  logic [BUCKET_W-1:0] te_in;
  logic red_in;

  always_comb begin
    tc_in  = slot8.tc;
    te_in  = slot8.te;
    red_in = red_q[slot8.index];
    for (int h = 0; h < HIST; h++) begin
      if (any8_q && match8_q[h]) begin
        tc_in  = bhist_q[h].tc;
        te_in  = bhist_q[h].te;
        red_in = bhist_q[h].red;
      end
    end
  end

  logic [BUCKET_W:0] fill_c9_q;
  logic [BUCKET_W:0] fill_e9_q;
  logic red9_q;

  always_ff @(posedge clk) begin
    fill_c9_q <= (BUCKET_W + 1)'(tc_in) + (BUCKET_W + 1)'(prod_c);
    fill_e9_q <= (BUCKET_W + 1)'(te_in) + (BUCKET_W + 1)'(prod_e);
    red9_q    <= red_in;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  slot_t slot9;
  slot_t slot10;
  slot_t slot11;
  /* verilator lint_on UNUSEDSIGNAL */

  assign slot9  = slot_q[stage_slot_q[8]];
  assign slot10 = slot_q[stage_slot_q[9]];
  assign slot11 = slot_q[stage_slot_q[10]];

  // committed bucket overflow and green test, both sides in parallel
  logic over10_q;
  logic [BUCKET_W:0] spill10_q;
  logic fit_fill10_q;
  logic fit_cap10_q;
  logic [BUCKET_W-1:0] left_fill10_q;
  logic [BUCKET_W-1:0] left_cap10_q;
  logic [BUCKET_W-1:0] fill_c10_q;
  logic [BUCKET_W:0] fill_e10_q;
  logic red10_q;

  always_ff @(posedge clk) begin
    over10_q      <= fill_c9_q > (BUCKET_W + 1)'(slot9.cap_c);
    spill10_q     <= fill_c9_q - (BUCKET_W + 1)'(slot9.cap_c);
    fit_fill10_q  <= (BUCKET_W + 1)'(slot9.bits) <= fill_c9_q;
    fit_cap10_q   <= slot9.bits <= slot9.cap_c;
    left_fill10_q <= BUCKET_W'(fill_c9_q - (BUCKET_W + 1)'(slot9.bits));
    left_cap10_q  <= slot9.cap_c - slot9.bits;
    fill_c10_q    <= BUCKET_W'(fill_c9_q);
    fill_e10_q    <= fill_e9_q;
    red10_q       <= red9_q;
  end

  // ===========================================================================
  // Green decision and excess fill (stage 10)
  // ===========================================================================

  logic green10;
  logic [BUCKET_W-1:0] tc_full10;

  assign green10   = !red10_q && (over10_q ? fit_cap10_q : fit_fill10_q);
  assign tc_full10 = over10_q ? slot10.cap_c : fill_c10_q;

  logic green11_q;
  logic red11_q;
  logic [BUCKET_W-1:0] tc11_q;
  logic [BUCKET_W+1:0] fill_e11_q;

  always_ff @(posedge clk) begin
    green11_q <= green10;
    red11_q <= red10_q;
    tc11_q <= green10 ? (over10_q ? left_cap10_q : left_fill10_q) : tc_full10;
    fill_e11_q <= (BUCKET_W + 2)'(fill_e10_q) +
        ((slot10.coupling && over10_q) ? (BUCKET_W + 2)'(spill10_q) : '0);
  end

  // ===========================================================================
  // Yellow decision and results (stage 11)
  // ===========================================================================

  logic excess_over11;
  logic fit_e_fill11;
  logic fit_e_cap11;
  logic yellow11;
  logic red11;
  logic red_state11;
  logic [BUCKET_W-1:0] te11;

  assign excess_over11 = fill_e11_q > (BUCKET_W + 2)'(slot11.cap_e);
  assign fit_e_fill11 = (BUCKET_W + 2)'(slot11.bits) <= fill_e11_q;
  assign fit_e_cap11 = slot11.bits <= slot11.cap_e;
  assign yellow11 = !green11_q && !red11_q && fit_e_fill11 && fit_e_cap11;
  assign red11 = !green11_q && !yellow11;
  assign red_state11 = red11_q || (red11 && slot11.mark_red_en);

  always_comb begin
    if (yellow11) begin
      te11 = excess_over11 ? slot11.cap_e - slot11.bits :
          BUCKET_W'(fill_e11_q - (BUCKET_W + 2)'(slot11.bits));
    end else begin
      te11 = excess_over11 ? slot11.cap_e : BUCKET_W'(fill_e11_q);
    end
  end

  assign bucket_push_en = stage_q[10] && slot11.used;
  assign bucket_push = '{
          valid: 1'b1,
          index: slot11.index,
          red: red_state11,
          tc: tc11_q,
          te: te11
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bhist_q <= '0;
    end else if (cw_i) begin
      bhist_q <= '0;
    end else begin
      bhist_q <= bhist_next;
    end
  end

  logic res_valid_q;
  logic res_drop_q;
  logic res_yellow_q;
  logic [BUCKET_W-1:0] tc12_q;
  logic [BUCKET_W-1:0] te12_q;
  logic [BUCKET_W-1:0] tc13_q;
  logic [BUCKET_W-1:0] te13_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_q  <= 1'b0;
      res_drop_q   <= 1'b0;
      res_yellow_q <= 1'b0;
    end else begin
      res_valid_q  <= stage_q[10];
      res_drop_q   <= stage_q[10] && slot11.used && (red11 || (yellow11 && slot11.drop_yellow));
      res_yellow_q <= stage_q[10] && slot11.used && yellow11 && !slot11.drop_yellow;
    end
  end

  always_ff @(posedge clk) begin
    tc12_q <= tc11_q;
    te12_q <= te11;
    tc13_q <= tc12_q;
    te13_q <= te12_q;
  end

  assign res_valid_o  = res_valid_q;
  assign res_drop_o   = res_drop_q;
  assign res_yellow_o = res_yellow_q;

  // ===========================================================================
  // State write-back (stage 13) and per-meter flags
  // ===========================================================================

  // The write-back waits one cycle past the result, because stage 12 falls
  // on the read slot of the next frames.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t slot13;
  /* verilator lint_on UNUSEDSIGNAL */

  assign slot13   = slot_q[stage_slot_q[12]];
  assign wb_valid = stage_q[12] && slot13.used;
  assign wb_index = slot13.index;
  assign wb_state = '{tc: tc13_q, te: te13_q, last: slot13.last};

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
      if (bucket_push_en && red_state11) begin
        red_q[slot11.index] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_req_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) req_i |-> (stage_q[2:0] == '0))
  else $error("sdr_psfp_meter: requests closer than four cycles");

  a_wb_slot :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> !req_i && !cw_q)
  else $error("sdr_psfp_meter: state write-back meets a read");

  a_host_slot :
  assert property (@(posedge clk) disable iff (!rst_n) hrd_i |-> !req_i && !cw_q && init_done_q)
  else $error("sdr_psfp_meter: host read meets another access");

  a_end_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) cw_end_i |-> !cw_q && !cw_i)
  else $error("sdr_psfp_meter: commit ended with a write in flight");

  a_commit_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) cw_i |-> (stage_q == '0) && !req_i && !wb_valid)
  else $error("sdr_psfp_meter: commit write with frames in flight");

  a_buckets_capped :
  assert property (@(posedge clk) disable iff (!rst_n)
      bucket_push_en |-> (tc11_q <= slot11.cap_c) && (te11 <= slot11.cap_e))
  else $error("sdr_psfp_meter: bucket above its burst size");

  a_one_colour :
  assert property (@(posedge clk) disable iff (!rst_n) !(res_drop_q && res_yellow_q))
  else $error("sdr_psfp_meter: frame both dropped and passed yellow");
`endif

endmodule
