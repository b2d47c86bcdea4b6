// =============================================================================
// sdr_frer_scan_m43_fv.sv : miter of the scan init sweep and mutant M43
// =============================================================================

`include "m43_init.svh"

module sdr_frer_scan_m43_fv
  import sdr_pkg::*;
  import sdr_frer_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         token,
    input logic                         pipe_busy,
    input logic                         commit_end,
    input logic                         cm_write,
    input logic       [FRER_FUNC_W-1:0] cm_index,
    input frer_scan_t                   cm_scan,
    input logic                         free,
    input logic                         room,
    input frer_func_t                   word,
    input logic                         touch,
    input logic       [ SDR_TIME_W-1:0] mono,
    input logic                         decide_take
);

  // as in sdr_frer, two stream handles per recovery function
  localparam int unsigned FUNCS = 1 << FRER_FUNC_W;
  localparam int unsigned HANDLES = 2 * FUNCS;
  localparam int unsigned HANDLE_W = $clog2(HANDLES);
  localparam int unsigned FUNC_W = FRER_FUNC_W;

  logic sweep;
  logic [HANDLE_W-1:0] init_index;
  logic mode_run;
  logic mode_commit;

  /* verilator lint_off PINCONNECTEMPTY */
  sdr_table_mode #(
      .SWEEP   (HANDLES),
      .INTERVAL(4)
  ) u_mode (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_ready_i (1'b1),
      .token_i      (token),
      .pipe_busy_i  (pipe_busy),
      .commit_end_i (commit_end),
      .sweep_o      (sweep),
      .sweep_index_o(init_index),
      .ready_o      (),
      .run_o        (mode_run),
      .drain_o      (),
      .commit_o     (mode_commit),
      .phase_o      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic       [1:0]                  read;
  logic       [1:0][FRER_FUNC_W-1:0] func;
  logic       [1:0][FRER_FUNC_W-1:0] watch;
  logic       [1:0][  FRER_MS_W-1:0] ms;
  logic       [1:0][FRER_FUNC_W-1:0] decide_func;
  logic       [1:0]                  expire;
  sdr_stat_evt_t [1:0]               stat;
  logic       [1:0]                  busy;

  sdr_frer_scan u_gold (
      .clk          (clk),
      .rst_n        (rst_n),
      .run_i        (mode_run),
      .init_i       (`M43_GOLD),
      .init_index_i (init_index[FUNC_W-1:0]),
      .cm_write_i   (cm_write),
      .cm_index_i   (cm_index),
      .cm_scan_i    (cm_scan),
      .free_i       (free),
      .room_i       (room),
      .read_o       (read[0]),
      .func_o       (func[0]),
      .word_i       (word),
      .watch_o      (watch[0]),
      .touch_i      (touch),
      .mono_i       (mono),
      .ms_o         (ms[0]),
      .decide_func_o(decide_func[0]),
      .decide_take_i(decide_take),
      .expire_o     (expire[0]),
      .stat_o       (stat[0]),
      .busy_o       (busy[0])
  );

  sdr_frer_scan u_mutant (
      .clk          (clk),
      .rst_n        (rst_n),
      .run_i        (mode_run),
      .init_i       (`M43_MUTANT),
      .init_index_i (init_index[FUNC_W-1:0]),
      .cm_write_i   (cm_write),
      .cm_index_i   (cm_index),
      .cm_scan_i    (cm_scan),
      .free_i       (free),
      .room_i       (room),
      .read_o       (read[1]),
      .func_o       (func[1]),
      .word_i       (word),
      .watch_o      (watch[1]),
      .touch_i      (touch),
      .mono_i       (mono),
      .ms_o         (ms[1]),
      .decide_func_o(decide_func[1]),
      .decide_take_i(decide_take),
      .expire_o     (expire[1]),
      .stat_o       (stat[1]),
      .busy_o       (busy[1])
  );

  // ===========================================================================
  // State of both copies
  // ===========================================================================

  // Registers without reset power up alike in both copies, and every
  // register outside the scan RAM is equal at all times. The scan RAMs may
  // differ only while the init sweep runs: the original writes every word in
  // the first half of the sweep and the mutant in the second, with zeros, and
  // the scan is idle until the sweep ends.
  localparam logic [1:0] MODE_INIT = 2'd0;
  localparam int unsigned HALF = FUNCS;

  logic started_q;
  logic same_control;
  logic same_data;
  logic init;
  logic [HANDLE_W-1:0] index;
  logic [FUNCS-1:0] same_word;
  logic [FUNCS-1:0] zero_gold;
  logic [FUNCS-1:0] zero_mutant;
  logic [FUNCS-1:0] ram_ok;

  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign same_control = (u_gold.ms_step_q == u_mutant.ms_step_q) &&
      (u_gold.ms_q == u_mutant.ms_q) &&
      (u_gold.next_ms_q == u_mutant.next_ms_q) &&
      (u_gold.hi_gt_q == u_mutant.hi_gt_q) &&
      (u_gold.hi_eq_q == u_mutant.hi_eq_q) &&
      (u_gold.lo_ge_q == u_mutant.lo_ge_q) &&
      (u_gold.carry_q == u_mutant.carry_q) &&
      (u_gold.visit_tick_q == u_mutant.visit_tick_q) &&
      (u_gold.due_q == u_mutant.due_q) &&
      (u_gold.data_valid_q == u_mutant.data_valid_q) &&
      (u_gold.ptr_q == u_mutant.ptr_q) &&
      (u_gold.s0_valid_q == u_mutant.s0_valid_q) &&
      (u_gold.s1_valid_q == u_mutant.s1_valid_q) &&
      (u_gold.s2_valid_q == u_mutant.s2_valid_q) &&
      (u_gold.s3_valid_q == u_mutant.s3_valid_q) &&
      (u_gold.s3_test_q == u_mutant.s3_test_q) &&
      (u_gold.s3_expire_q == u_mutant.s3_expire_q);
  assign same_data = (u_gold.func_q == u_mutant.func_q) &&
      (u_gold.touched_q == u_mutant.touched_q) &&
      (u_gold.s0_func_q == u_mutant.s0_func_q) &&
      (u_gold.s0_word_q == u_mutant.s0_word_q) &&
      (u_gold.s0_scan_q == u_mutant.s0_scan_q) &&
      (u_gold.s0_mono_q == u_mutant.s0_mono_q) &&
      (u_gold.s1_func_q == u_mutant.s1_func_q) &&
      (u_gold.s1_timeout_on_q == u_mutant.s1_timeout_on_q) &&
      (u_gold.s1_take_q == u_mutant.s1_take_q) &&
      (u_gold.s1_diff_lo_q == u_mutant.s1_diff_lo_q) &&
      (u_gold.s1_mono_hi_q == u_mutant.s1_mono_hi_q) &&
      (u_gold.s1_last_hi_q == u_mutant.s1_last_hi_q) &&
      (u_gold.s1_timeout_ns_q == u_mutant.s1_timeout_ns_q) &&
      (u_gold.s1_passed_q == u_mutant.s1_passed_q) &&
      (u_gold.s1_discarded_q == u_mutant.s1_discarded_q) &&
      (u_gold.s1_passed_delta_q == u_mutant.s1_passed_delta_q) &&
      (u_gold.s1_discarded_delta_q == u_mutant.s1_discarded_delta_q) &&
      (u_gold.s1_paths_q == u_mutant.s1_paths_q) &&
      (u_gold.s1_latent_diff_q == u_mutant.s1_latent_diff_q) &&
      (u_gold.s1_test_q == u_mutant.s1_test_q) &&
      (u_gold.s1_next_due_q == u_mutant.s1_next_due_q) &&
      (u_gold.s2_func_q == u_mutant.s2_func_q) &&
      (u_gold.s2_timeout_on_q == u_mutant.s2_timeout_on_q) &&
      (u_gold.s2_take_q == u_mutant.s2_take_q) &&
      (u_gold.s2_diff_hi_q == u_mutant.s2_diff_hi_q) &&
      (u_gold.s2_lo_ge_q == u_mutant.s2_lo_ge_q) &&
      (u_gold.s2_timeout_hi_q == u_mutant.s2_timeout_hi_q) &&
      (u_gold.s2_product_q == u_mutant.s2_product_q) &&
      (u_gold.s2_latent_q == u_mutant.s2_latent_q) &&
      (u_gold.s2_discarded_delta_q == u_mutant.s2_discarded_delta_q) &&
      (u_gold.s2_latent_diff_q == u_mutant.s2_latent_diff_q) &&
      (u_gold.s2_test_q == u_mutant.s2_test_q) &&
      (u_gold.s3_func_q == u_mutant.s3_func_q) &&
      (u_gold.s3_d_q == u_mutant.s3_d_q) &&
      (u_gold.s3_latent_diff_q == u_mutant.s3_latent_diff_q) &&
      (u_gold.s3_latent_q == u_mutant.s3_latent_q);

  assign init  = (u_mode.mode_q == MODE_INIT);
  assign index = u_mode.index_q;

  for (genvar k = 0; k < FUNCS; k++) begin : g_word
    assign same_word[k] = (u_gold.u_scan_ram.g_behav.mem[k] ==
                           u_mutant.u_scan_ram.g_behav.mem[k]);
    assign zero_gold[k] = (u_gold.u_scan_ram.g_behav.mem[k] == '0);
    assign zero_mutant[k] = (u_mutant.u_scan_ram.g_behav.mem[k] == '0);
    always_comb begin
      if (!init) begin
        ram_ok[k] = same_word[k];
      end else if (32'(index) >= HALF) begin
        ram_ok[k] = zero_gold[k] && (zero_mutant[k] || (32'(k) >= 32'(index) - HALF));
      end else begin
        ram_ok[k] = zero_gold[k] || (32'(k) >= 32'(index));
      end
    end
  end

  // A commit writes the scan RAM only in commit mode (asserted in
  // sdr_frer_commit as a_write_in_commit).
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
      assume (same_data);
    end
    if (cm_write) begin
      assume (mode_commit);
    end
  end

  // ===========================================================================
  // Outputs and state
  // ===========================================================================

  always_comb begin
    if (started_q) begin
      assert (read[0] == read[1]);
      assert (func[0] == func[1]);
      assert (watch[0] == watch[1]);
      assert (ms[0] == ms[1]);
      assert (decide_func[0] == decide_func[1]);
      assert (expire[0] == expire[1]);
      assert (stat[0] == stat[1]);
      assert (busy[0] == busy[1]);

      // state, which makes the proof inductive
      assert (same_control && same_data);
      assert (init == u_mode.sweep_q);
      if (init) begin
        assert (!u_gold.busy_o && !u_gold.s3_test_q);
      end
      assert (&ram_ok);
      if (u_gold.data_valid_q) begin
        assert (u_gold.u_scan_ram.g_behav.rdata_q == u_mutant.u_scan_ram.g_behav.rdata_q);
      end
    end
  end

endmodule
