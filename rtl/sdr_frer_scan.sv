// =============================================================================
// sdr_frer_scan.sv : reset timeout scan and latent error test
// =============================================================================

module sdr_frer_scan
  import sdr_pkg::*;
  import sdr_frer_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            run_i,
    // scan RAM writes of the init sweep and of a commit
    input  logic                            init_i,
    input  logic          [FRER_FUNC_W-1:0] init_index_i,
    input  logic                            cm_write_i,
    input  logic          [FRER_FUNC_W-1:0] cm_index_i,
    input  frer_scan_t                      cm_scan_i,
    // a visit reads bank A in a free cycle, with room for its event
    input  logic                            free_i,
    input  logic                            room_i,
    output logic                            read_o,
    output logic          [FRER_FUNC_W-1:0] func_o,
    input  frer_func_t                      word_i,
    // frames on the visited function, from the read to the decision
    output logic          [FRER_FUNC_W-1:0] watch_o,
    input  logic                            touch_i,
    input  logic          [ SDR_TIME_W-1:0] mono_i,
    output logic          [  FRER_MS_W-1:0] ms_o,
    // take-any flags of the function at the decision
    output logic          [FRER_FUNC_W-1:0] decide_func_o,
    input  logic                            decide_take_i,
    // expiry, visible to frames from the next cycle
    output logic                            expire_o,
    // RESETS and LATENT_ERRORS of one visit, as one event
    output sdr_stat_evt_t                   stat_o,
    output logic                            busy_o
);

  // ===========================================================================
  // Millisecond count
  // ===========================================================================

  // The 64-bit compare is split into halves registered a cycle ahead, and a
  // tick adds 10^6 to the next boundary over two cycles. The compare is
  // taken again only after a cycle on the new boundary, because a compare
  // registered against the old one would count the boundary twice.
  localparam logic [SDR_TIME_W-1:0] MS_NS = SDR_TIME_W'(1_000_000);

  typedef enum logic [1:0] {
    MS_WATCH,
    MS_LOW,
    MS_HIGH,
    MS_SETTLE
  } ms_step_e;

  ms_step_e ms_step_q;
  logic [FRER_MS_W-1:0] ms_q;
  logic [SDR_TIME_W-1:0] next_ms_q;
  logic hi_gt_q;
  logic hi_eq_q;
  logic lo_ge_q;
  logic carry_q;
  logic [32:0] lo_sum;

  assign lo_sum = {1'b0, next_ms_q[31:0]} + {1'b0, MS_NS[31:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_step_q <= MS_WATCH;
      next_ms_q <= MS_NS;
      hi_gt_q   <= 1'b0;
      hi_eq_q   <= 1'b0;
      lo_ge_q   <= 1'b0;
      carry_q   <= 1'b0;
      ms_q      <= '0;
    end else begin
      hi_gt_q <= mono_i[63:32] > next_ms_q[63:32];
      hi_eq_q <= mono_i[63:32] == next_ms_q[63:32];
      lo_ge_q <= mono_i[31:0] >= next_ms_q[31:0];
      unique case (ms_step_q)
        MS_LOW: begin
          next_ms_q[31:0] <= lo_sum[31:0];
          carry_q         <= lo_sum[32];
          ms_step_q       <= MS_HIGH;
        end
        MS_HIGH: begin
          next_ms_q[63:32] <= next_ms_q[63:32] + 32'(carry_q);
          ms_step_q        <= MS_SETTLE;
        end
        MS_SETTLE: begin
          ms_step_q <= MS_WATCH;
        end
        default: begin
          if (hi_gt_q || (hi_eq_q && lo_ge_q)) begin
            ms_q      <= ms_q + FRER_MS_W'(1);
            ms_step_q <= MS_LOW;
          end
        end
      endcase
    end
  end

  assign ms_o = ms_q;

  // ===========================================================================
  // Visits
  // ===========================================================================

  // One visit every 8 cycles walks 256 functions in 2,048 cycles (3.56 us),
  // inside the reset timeout bound of 3.6 us. A visit is due every
  // SCAN_PERIOD cycles and waits for a free cycle of bank A, so the walk
  // does not slip. It also waits for room in the event queue and pauses
  // during a commit.
  localparam int unsigned SCAN_PERIOD = 8;
  localparam int unsigned VISIT_TICK_W = $clog2(SCAN_PERIOD);
  localparam int unsigned SCAN_W = $bits(frer_scan_t);

  logic [VISIT_TICK_W-1:0] visit_tick_q;
  logic due_q;
  logic go;
  logic data_valid_q;
  logic [FRER_FUNC_W-1:0] ptr_q;
  logic [FRER_FUNC_W-1:0] func_q;
  logic touched_q;
  logic latent_valid;
  logic [FRER_FUNC_W-1:0] latent_func;
  frer_scan_t latent_word;

  assign go = run_i && due_q && free_i && !latent_valid && !busy_o && room_i;
  assign read_o = go;
  assign func_o = ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_tick_q <= '0;
      due_q        <= 1'b0;
      data_valid_q <= 1'b0;
      ptr_q        <= '0;
    end else begin
      visit_tick_q <= visit_tick_q + VISIT_TICK_W'(1);
      data_valid_q <= go;
      if (visit_tick_q == '1) begin
        due_q <= 1'b1;
      end else if (go) begin
        due_q <= 1'b0;
      end
      if (go) begin
        ptr_q <= ptr_q + FRER_FUNC_W'(1);
      end
    end
  end

  // Frame operations on the visited function between the read and the
  // decision, from a map read to the last write, make the visit leave the
  // function alone.
  assign watch_o = go ? ptr_q : func_q;

  always_ff @(posedge clk) begin
    if (go) begin
      func_q    <= ptr_q;
      touched_q <= touch_i;
    end else begin
      touched_q <= touched_q || touch_i;
    end
  end

  // ===========================================================================
  // Scan RAM
  // ===========================================================================

  logic scan_req;
  logic scan_we;
  logic [FRER_FUNC_W-1:0] scan_addr;
  logic [SCAN_W-1:0] scan_wdata;
  logic [SCAN_W-1:0] scan_rdata;

  always_comb begin
    scan_req   = 1'b0;
    scan_we    = 1'b0;
    scan_addr  = ptr_q;
    scan_wdata = '0;
    if (init_i) begin
      scan_req  = 1'b1;
      scan_we   = 1'b1;
      scan_addr = init_index_i;
    end else if (cm_write_i) begin
      scan_req   = 1'b1;
      scan_we    = 1'b1;
      scan_addr  = cm_index_i;
      scan_wdata = cm_scan_i;
    end else if (latent_valid) begin
      scan_req   = 1'b1;
      scan_we    = 1'b1;
      scan_addr  = latent_func;
      scan_wdata = latent_word;
    end else if (go) begin
      scan_req = 1'b1;
    end
  end

  sdr_ram_sp #(
      .WIDTH       (SCAN_W),
      .DEPTH       (1 << FRER_FUNC_W),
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
  // Stage 0: words
  // ===========================================================================

  logic s0_valid_q;
  logic [FRER_FUNC_W-1:0] s0_func_q;
  // the scan reads the timeout, the latent fields and the counts
  /* verilator lint_off UNUSEDSIGNAL */
  frer_func_t s0_word_q;
  /* verilator lint_on UNUSEDSIGNAL */
  frer_scan_t s0_scan_q;
  logic [SDR_TIME_W-1:0] s0_mono_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= data_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid_q) begin
      s0_func_q <= func_q;
      s0_word_q <= word_i;
      s0_scan_q <= frer_scan_t'(scan_rdata);
      s0_mono_q <= mono_i;
    end
  end

  // ===========================================================================
  // Stage 1: differences
  // ===========================================================================

  logic s1_valid_q;
  logic [FRER_FUNC_W-1:0] s1_func_q;
  logic s1_timeout_on_q;
  logic s1_take_q;
  logic [32:0] s1_diff_lo_q;
  logic [31:0] s1_mono_hi_q;
  logic [31:0] s1_last_hi_q;
  logic [FRER_TIMEOUT_NS_W-1:0] s1_timeout_ns_q;
  logic [FRER_COUNT_W-1:0] s1_passed_q;
  logic [FRER_COUNT_W-1:0] s1_discarded_q;
  logic [FRER_COUNT_W-1:0] s1_passed_delta_q;
  logic [FRER_COUNT_W-1:0] s1_discarded_delta_q;
  logic [FRER_PATHS_W-1:0] s1_paths_q;
  logic [15:0] s1_latent_diff_q;
  logic s1_test_q;
  logic [FRER_MS_W-1:0] s1_next_due_q;

  logic [FRER_MS_W-1:0] ms_since_due;
  assign ms_since_due = ms_q - s0_scan_q.due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_valid_q) begin
      s1_func_q <= s0_func_q;
      s1_timeout_on_q <= s0_word_q.valid && (s0_word_q.reset_timeout != '0);
      s1_take_q <= s0_word_q.take_any;
      s1_diff_lo_q <= {1'b0, s0_mono_q[31:0]} - {1'b0, s0_word_q.last_pass[31:0]};
      s1_mono_hi_q <= s0_mono_q[63:32];
      s1_last_hi_q <= s0_word_q.last_pass[63:32];
      s1_timeout_ns_q <= frer_timeout_ns(s0_word_q.reset_timeout);
      s1_passed_q <= s0_word_q.passed;
      s1_discarded_q <= s0_word_q.discarded;
      s1_passed_delta_q <= s0_word_q.passed - s0_scan_q.passed_base;
      s1_discarded_delta_q <= s0_word_q.discarded - s0_scan_q.discarded_base;
      s1_paths_q <= s0_word_q.paths - FRER_PATHS_W'(1);
      s1_latent_diff_q <= s0_word_q.latent_diff;
      s1_test_q            <= s0_word_q.valid && s0_word_q.latent_en &&
          (s0_word_q.latent_period != '0) && !ms_since_due[FRER_MS_W-1];
      s1_next_due_q <= s0_scan_q.due + FRER_MS_W'(s0_word_q.latent_period);
    end
  end

  // ===========================================================================
  // Stage 2: high difference and (PATHS - 1) x P
  // ===========================================================================

  logic s2_valid_q;
  logic [FRER_FUNC_W-1:0] s2_func_q;
  logic s2_timeout_on_q;
  logic s2_take_q;
  logic [31:0] s2_diff_hi_q;
  logic s2_lo_ge_q;
  logic [1:0] s2_timeout_hi_q;
  logic [FRER_COUNT_W+FRER_PATHS_W-1:0] s2_product_q;
  frer_scan_t s2_latent_q;
  logic [FRER_COUNT_W-1:0] s2_discarded_delta_q;
  logic [15:0] s2_latent_diff_q;
  logic s2_test_q;

  logic [FRER_COUNT_W+FRER_PATHS_W-1:0] product;

  always_comb begin
    product = '0;
    for (int b = 0; b < FRER_PATHS_W; b++) begin
      if (s1_paths_q[b]) begin
        product = product + ((FRER_COUNT_W + FRER_PATHS_W)'(s1_passed_delta_q) << b);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_func_q <= s1_func_q;
      s2_timeout_on_q <= s1_timeout_on_q;
      s2_take_q <= s1_take_q;
      s2_diff_hi_q <= s1_mono_hi_q - s1_last_hi_q - 32'(s1_diff_lo_q[32]);
      s2_lo_ge_q <= s1_diff_lo_q[31:0] >= s1_timeout_ns_q[31:0];
      s2_timeout_hi_q <= s1_timeout_ns_q[33:32];
      s2_product_q <= product;
      s2_latent_q <= '{
          passed_base: s1_passed_q,
          discarded_base: s1_discarded_q,
          due: s1_next_due_q
      };
      s2_discarded_delta_q <= s1_discarded_delta_q;
      s2_latent_diff_q <= s1_latent_diff_q;
      s2_test_q <= s1_test_q;
    end
  end

  // ===========================================================================
  // Stage 3: expiry decision and D
  // ===========================================================================

  // A function that a frame has read and not yet written is left alone. That
  // frame checks the timeout itself, and the next visit catches the rest.
  logic elapsed;

  assign elapsed = !s2_diff_hi_q[31] && ((s2_diff_hi_q > 32'(s2_timeout_hi_q)) ||
                   ((s2_diff_hi_q == 32'(s2_timeout_hi_q)) && s2_lo_ge_q));
  assign decide_func_o = s2_func_q;
  assign expire_o = s2_valid_q && !(touched_q || touch_i) && s2_timeout_on_q && !s2_take_q &&
      !decide_take_i && elapsed;

  localparam int unsigned D_W = FRER_COUNT_W + FRER_PATHS_W + 1;

  logic s3_valid_q;
  logic s3_test_q;
  logic s3_expire_q;
  logic [FRER_FUNC_W-1:0] s3_func_q;
  logic signed [D_W-1:0] s3_d_q;
  logic [15:0] s3_latent_diff_q;
  frer_scan_t s3_latent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q  <= 1'b0;
      s3_test_q   <= 1'b0;
      s3_expire_q <= 1'b0;
    end else begin
      s3_valid_q  <= s2_valid_q;
      s3_test_q   <= s2_valid_q && s2_test_q;
      s3_expire_q <= expire_o;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_func_q        <= s2_func_q;
      s3_d_q           <= $signed(D_W'(s2_product_q)) - $signed(D_W'(s2_discarded_delta_q));
      s3_latent_diff_q <= s2_latent_diff_q;
      s3_latent_q      <= s2_latent_q;
    end
  end

  // ===========================================================================
  // Stage 4: latent error
  // ===========================================================================

  logic [D_W-1:0] magnitude;
  logic latent_error;

  assign magnitude = s3_d_q[D_W-1] ? D_W'(-s3_d_q) : D_W'(s3_d_q);

  assign latent_valid = s3_test_q;
  assign latent_error = s3_test_q && (magnitude > D_W'(s3_latent_diff_q));
  assign latent_func = s3_func_q;
  assign latent_word = s3_latent_q;
  assign busy_o = data_valid_q || s0_valid_q || s1_valid_q || s2_valid_q || s3_valid_q;

  // one event per visit
  always_comb begin
    stat_o = '0;
    stat_o.valid = s3_expire_q || latent_error;
    stat_o.index = SDR_HANDLE_W'(s3_func_q);
    stat_o.incr[SDR_RF_RESETS] = s3_expire_q;
    stat_o.incr[SDR_RF_LATENT_ERRORS] = latent_error;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_valid_q |-> !(s0_valid_q || s1_valid_q || s2_valid_q || s3_valid_q))
  else $error("sdr_frer_scan: visit started while the last one runs");

  a_expire_visit :
  assert property (@(posedge clk) disable iff (!rst_n) s3_expire_q |-> s3_valid_q)
  else $error("sdr_frer_scan: expiry outside a visit");

  // An expiry resets a function to take any number, so the idle time is
  // checked again here in one 64-bit step. Visits do not overlap, so the
  // register of stage 0 holds until the decision.
  logic [SDR_TIME_W-1:0] chk_idle_q;
  logic [SDR_TIME_W-1:0] chk_limit_q;
  logic chk_armed_q;

  always_ff @(posedge clk) begin
    if (s0_valid_q) begin
      chk_idle_q  <= s0_mono_q - s0_word_q.last_pass;
      chk_limit_q <= SDR_TIME_W'(frer_timeout_ns(s0_word_q.reset_timeout));
      chk_armed_q <= s0_word_q.valid && (s0_word_q.reset_timeout != '0) && !s0_word_q.take_any;
    end
  end

  a_expire_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      expire_o |-> chk_armed_q && !chk_idle_q[SDR_TIME_W-1] && (chk_idle_q >= chk_limit_q))
  else
    $error("sdr_frer_scan: function %0d reset %0d ns after its last pass", s2_func_q, chk_idle_q);
`endif

endmodule
