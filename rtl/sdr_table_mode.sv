// =============================================================================
// sdr_table_mode.sv : table owner init, run, drain and commit sequencer
// =============================================================================

module sdr_table_mode #(
    parameter int unsigned SWEEP = 256,
    parameter int unsigned INTERVAL = 4,
    localparam int unsigned INDEX_W = (SWEEP > 1) ? $clog2(SWEEP) : 1,
    localparam int unsigned PHASE_W = (INTERVAL > 1) ? $clog2(INTERVAL) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    // init may end only with the unit's other sweeps
    input  logic               init_ready_i,
    input  logic               token_i,
    input  logic               pipe_busy_i,
    input  logic               commit_end_i,
    output logic               sweep_o,
    output logic [INDEX_W-1:0] sweep_index_o,
    output logic               ready_o,
    output logic               run_o,
    output logic               drain_o,
    output logic               commit_o,
    output logic [PHASE_W-1:0] phase_o
);

  typedef enum logic [1:0] {
    MODE_INIT,
    MODE_RUN,
    MODE_DRAIN,
    MODE_COMMIT
  } mode_e;

  mode_e mode_q;
  logic sweep_q;
  logic [INDEX_W-1:0] index_q;
  logic [PHASE_W-1:0] phase_q;
  logic sweep_last;

  assign sweep_last = sweep_q && (index_q == INDEX_W'(SWEEP - 1));

  // ===========================================================================
  // Slot phase
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (32'(phase_q) == INTERVAL - 1) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + PHASE_W'(1);
    end
  end

  // ===========================================================================
  // Mode
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q  <= MODE_INIT;
      sweep_q <= 1'b1;
      index_q <= '0;
    end else begin
      unique case (mode_q)
        MODE_INIT: begin
          if (sweep_q) begin
            index_q <= index_q + INDEX_W'(1);
          end
          if (sweep_last) begin
            sweep_q <= 1'b0;
          end
          if ((sweep_last || !sweep_q) && init_ready_i) begin
            mode_q <= MODE_RUN;
          end
        end
        MODE_RUN: begin
          if (token_i) begin
            mode_q <= MODE_DRAIN;
          end
        end
        MODE_DRAIN: begin
          if (!pipe_busy_i) begin
            mode_q <= MODE_COMMIT;
          end
        end
        MODE_COMMIT: begin
          if (commit_end_i) begin
            mode_q <= MODE_RUN;
          end
        end
        default: mode_q <= MODE_INIT;
      endcase
    end
  end

  assign sweep_o = (mode_q == MODE_INIT) && sweep_q;
  assign sweep_index_o = index_q;
  assign ready_o = (mode_q != MODE_INIT);
  assign run_o = (mode_q == MODE_RUN);
  assign drain_o = (mode_q == MODE_DRAIN);
  assign commit_o = (mode_q == MODE_COMMIT);
  assign phase_o = phase_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_mode_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(mode_q))
  else $error("sdr_table_mode: unknown mode");

  a_sweep_only_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_q |-> (mode_q == MODE_INIT))
  else $error("sdr_table_mode: sweep outside init");

  a_commit_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) (mode_q == MODE_COMMIT) && $past(
      mode_q != MODE_COMMIT
  ) |-> $past(
      (mode_q == MODE_DRAIN) && !pipe_busy_i
  ))
  else $error("sdr_table_mode: commit entered with the pipeline busy");

  a_end_in_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_end_i |-> (mode_q == MODE_COMMIT))
  else $error("sdr_table_mode: commit end outside a commit");

  a_token_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {token_i, pipe_busy_i, commit_end_i, init_ready_i}
  ))
  else $error("sdr_table_mode: unknown control input");
`endif

  // ===========================================================================
  // Commit sequence
  // ===========================================================================

`ifndef SYNTHESIS
  // disable iff reads the reset as a condition, not as a synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  a_token_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) token_i |-> (mode_q == MODE_RUN))
  else $error("sdr_table_mode: commit token outside run");

  a_one_mode :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(
      {!ready_o, run_o, drain_o, commit_o}
  ))
  else $error("sdr_table_mode: modes overlap");

  a_run_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) (mode_q == MODE_RUN) && $past(
      mode_q == MODE_COMMIT
  ) |-> $past(
      commit_end_i
  ))
  else $error("sdr_table_mode: run entered before the commit ended");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
