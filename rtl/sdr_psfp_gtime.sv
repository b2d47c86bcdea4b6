// =============================================================================
// sdr_psfp_gtime.sv : stream gate walker reference and window times
// =============================================================================

module sdr_psfp_gtime
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter logic [31:0] AHEAD_NS = 32'd8_000,
    parameter logic [31:0] SOON_NS = 32'd4_000
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // the schedule time, its steps and the commit done event only
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdr_now_t                         now_i,
    input  sdr_commit_evt_t                  commit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            [SDR_TIME_W-1:0] ref_o,
    output logic            [SDR_TIME_W-1:0] step_ref_o,
    output logic            [SDR_TIME_W-1:0] ahead_o,
    output logic            [SDR_TIME_W-1:0] soon_o,
    output logic            [SDR_TIME_W-1:0] behind_o
);

  localparam int unsigned HALF_W = SDR_TIME_W / 2;
  localparam logic [31:0] LEAD_NS = 32'(CFG.config_change_lead_ns);

  // ===========================================================================
  // Reference time of changes
  // ===========================================================================

  // R = commit time + lead, or schedule time + lead after a step, added in
  // two halves
  logic [SDR_TIME_W-1:0] ref_q;
  logic [SDR_TIME_W-1:0] ref_base_q;
  logic [1:0] ref_step_q;
  // the reference of the last step alone, which a change time recomputed
  // after that step keeps although a later commit moves ref_q
  logic [SDR_TIME_W-1:0] step_ref_q;
  logic [1:0] ref_of_step_q;
  logic [HALF_W-1:0] ref_high;
  logic ref_carry_q;
  logic [HALF_W:0] ref_low;

  assign ref_low  = {1'b0, ref_base_q[HALF_W-1:0]} + {1'b0, LEAD_NS};
  assign ref_high = ref_base_q[SDR_TIME_W-1:HALF_W] + HALF_W'(ref_carry_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_q         <= '0;
      ref_base_q    <= '0;
      ref_step_q    <= '0;
      ref_carry_q   <= 1'b0;
      step_ref_q    <= '0;
      ref_of_step_q <= '0;
    end else begin
      ref_step_q <= {ref_step_q[0], commit_i.done || now_i.step};
      ref_of_step_q <= {ref_of_step_q[0], now_i.step && !commit_i.done};
      if (commit_i.done) begin
        ref_base_q <= commit_i.done_time;
      end else if (now_i.step) begin
        ref_base_q <= now_i.sched;
      end
      if (ref_step_q[0]) begin
        ref_q[HALF_W-1:0] <= ref_low[HALF_W-1:0];
        ref_carry_q       <= ref_low[HALF_W];
      end
      if (ref_step_q[1]) begin
        ref_q[SDR_TIME_W-1:HALF_W] <= ref_high;
      end
      if (ref_step_q[1] && ref_of_step_q[1]) begin
        step_ref_q <= {ref_high, ref_q[HALF_W-1:0]};
      end
    end
  end

  assign ref_o      = ref_q;
  assign step_ref_o = step_ref_q;

  // ===========================================================================
  // Schedule time ahead and behind, added in two halves
  // ===========================================================================

  logic [HALF_W:0] ahead_low_q;
  logic [HALF_W:0] soon_low_q;
  logic [HALF_W:0] behind_low_q;
  logic [HALF_W-1:0] now_high_q;

  always_ff @(posedge clk) begin
    ahead_low_q  <= {1'b0, now_i.sched[HALF_W-1:0]} + {1'b0, AHEAD_NS};
    soon_low_q   <= {1'b0, now_i.sched[HALF_W-1:0]} + {1'b0, SOON_NS};
    behind_low_q <= {1'b0, now_i.sched[HALF_W-1:0]} - {1'b0, AHEAD_NS};
    now_high_q   <= now_i.sched[SDR_TIME_W-1:HALF_W];
    ahead_o      <= {now_high_q + HALF_W'(ahead_low_q[HALF_W]), ahead_low_q[HALF_W-1:0]};
    soon_o       <= {now_high_q + HALF_W'(soon_low_q[HALF_W]), soon_low_q[HALF_W-1:0]};
    behind_o     <= {now_high_q - HALF_W'(behind_low_q[HALF_W]), behind_low_q[HALF_W-1:0]};
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_ref_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(ref_step_q[1]) && (ref_step_q == '0) |-> ref_q == ref_base_q + SDR_TIME_W'(LEAD_NS))
  else $error("sdr_psfp_gtime: reference time is not the base plus the lead");
`endif

endmodule
