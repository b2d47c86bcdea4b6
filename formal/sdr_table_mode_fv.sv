// =============================================================================
// sdr_table_mode_fv.sv : commit atomicity and bound harness for sdr_table_mode
// =============================================================================

module sdr_table_mode_fv #(
    parameter int unsigned STAGE_MAX  = 3,
    parameter int unsigned DRAIN_MAX  = 4,
    parameter int unsigned COMMIT_MAX = 8
) (
    input logic       clk,
    input logic       rst_n,
    input logic       init_ready,
    input logic       token,
    input logic       desc_take,
    input logic       desc_done,
    input logic       pipe_busy,
    input logic       apply,
    input logic       commit_end,
    input logic [1:0] staged
);

  localparam int unsigned COMMIT_BOUND = DRAIN_MAX + COMMIT_MAX + 1;

  logic sweep;
  logic ready;
  logic run;
  logic drain;
  logic commit;

  /* verilator lint_off PINCONNECTEMPTY */
  sdr_table_mode #(
      .SWEEP   (4),
      .INTERVAL(4)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_ready_i (init_ready),
      .token_i      (token),
      .pipe_busy_i  (pipe_busy),
      .commit_end_i (commit_end),
      .sweep_o      (sweep),
      .sweep_index_o(),
      .ready_o      (ready),
      .run_o        (run),
      .drain_o      (drain),
      .commit_o     (commit),
      .phase_o      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Owning unit
  // ===========================================================================

  // Descriptors in the unit's pipeline, the entries staged for the commit
  // that the last token started, and how many of them were applied.
  logic [2:0] inflight_q;
  logic [1:0] staged_q;
  logic [1:0] applied_q;
  logic [3:0] drain_q;
  logic [4:0] commit_q;
  logic [4:0] pending_q;
  logic token_take;

  assign token_take = token && run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
      staged_q   <= '0;
      applied_q  <= '0;
      drain_q    <= '0;
      commit_q   <= '0;
      pending_q  <= '0;
    end else begin
      inflight_q <= inflight_q + 3'(desc_take) - 3'(desc_done);
      if (token_take) begin
        staged_q  <= staged;
        applied_q <= '0;
      end else if (apply) begin
        applied_q <= applied_q + 2'd1;
      end
      drain_q  <= drain ? drain_q + 4'd1 : '0;
      commit_q <= commit ? commit_q + 5'd1 : '0;
      if (token_take) begin
        pending_q <= 5'd1;
      end else if (run) begin
        pending_q <= '0;
      end else if (pending_q != '0) begin
        pending_q <= pending_q + 5'd1;
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The unit takes descriptors and tokens only in run, keeps its pipeline
  // busy while a descriptor is in it, applies staged entries only in a commit
  // and ends the commit after its last entry. Its pipeline drains within
  // DRAIN_MAX cycles and a commit ends within COMMIT_MAX cycles.
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (started_q && rst_n) begin
      assume (32'(staged) <= STAGE_MAX);
      if (desc_take || token) begin
        assume (run);
      end
      if (desc_done) begin
        assume (inflight_q != '0);
      end
      if (inflight_q != '0) begin
        assume (pipe_busy);
      end
      if (apply) begin
        assume (commit && (applied_q != staged_q));
      end
      if (commit_end) begin
        assume (commit && (applied_q == staged_q) && !apply);
      end
      if (drain && (32'(drain_q) + 1 >= DRAIN_MAX)) begin
        assume (!pipe_busy);
      end
      if (commit && (32'(commit_q) + 1 >= COMMIT_MAX)) begin
        assume (commit_end);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (started_q && rst_n) begin
      // a descriptor enters with none or all of the last commit applied
      if (desc_take) begin
        assert ((applied_q == '0) || (applied_q == staged_q));
      end
      // no descriptor is in the pipeline while entries are applied
      if (apply) begin
        assert (inflight_q == '0);
      end
      // one mode at a time
      assert (32'(!ready) + 32'(run) + 32'(drain) + 32'(commit) == 1);
      // a commit returns to run within the bound
      assert (32'(pending_q) <= COMMIT_BOUND);
    end
  end

endmodule
