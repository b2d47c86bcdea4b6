// =============================================================================
// sdr_psfp_gphase.sv : stream gate cycle phase after a time step
// =============================================================================

module sdr_psfp_gphase
  import sdr_pkg::*;
  import sdr_psfp_gate_pkg::*;
#(
    parameter type tag_t = logic
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start_i,
    input  logic                  skip_i,
    input  logic                  abort_i,
    input  logic                  take_i,
    input  logic [ SDR_SEC_W-1:0] base_sec_i,
    input  logic [  SDR_NS_W-1:0] base_ns_i,
    input  logic [          31:0] cycle_i,
    input  logic [SDR_TIME_W-1:0] ref_i,
    input  tag_t                  tag_i,
    output logic                  busy_o,
    output logic                  valid_o,
    output logic [          31:0] cycle_o,
    output logic [          31:0] phase_o,
    output logic [SDR_TIME_W-1:0] ref_o,
    output logic [SDR_TIME_W-1:0] end_o,
    output logic [SDR_TIME_W-1:0] end_next_o,
    output tag_t                  tag_o
);

  // The phase is (R - B) mod C with a floor, so a reference time before the
  // base still lands in cycle B + k x C for a negative k. end_o ends that
  // cycle and end_next_o the one after it. A result holds
  // from valid_o until take_i, and abort_i drops a job at any point. A job
  // started with skip_i only carries its tag.

  localparam int unsigned HALF_W = SDR_TIME_W / 2;
  localparam int unsigned PAIRS = (SG_TERMS + 1) / 2;
  localparam int unsigned DIV_STEPS = SDR_TIME_W / 2;
  localparam int unsigned COUNT_W = 5;

  typedef enum logic [3:0] {
    P_IDLE,
    P_SUM,
    P_DIFF_LO,
    P_DIFF_HI,
    P_NEG_LO,
    P_NEG_HI,
    P_DIV,
    P_FIX,
    P_EDGE_LO,
    P_EDGE_HI,
    P_NEXT_LO,
    P_NEXT_HI,
    P_DONE
  } phase_e;

  phase_e                  state_q;
  logic   [   COUNT_W-1:0] count_q;
  logic   [ SDR_SEC_W-1:0] sec_q;
  logic   [  SDR_NS_W-1:0] ns_q;
  logic   [          31:0] cycle_q;
  logic   [          33:0] cycle3_q;
  logic   [SDR_TIME_W-1:0] ref_q;
  logic   [SDR_TIME_W-1:0] sum_q;
  logic   [SDR_TIME_W-1:0] carry_q;
  logic   [SDR_TIME_W-1:0] mag_q;
  logic                    neg_q;
  logic                    half_carry_q;
  logic   [          31:0] rem_q;
  logic   [          31:0] phase_q;
  logic   [          31:0] room_q;
  logic   [SDR_TIME_W-1:0] end_q;
  logic   [SDR_TIME_W-1:0] end_next_q;
  tag_t                    tag_q;

  // ===========================================================================
  // R - B in carry-save form, two terms a cycle
  // ===========================================================================

  logic [SDR_TIME_W-1:0] term_a;
  logic [SDR_TIME_W-1:0] term_b;
  logic [SDR_TIME_W-1:0] sum_a;
  logic [SDR_TIME_W-1:0] carry_a;
  logic [SDR_TIME_W-1:0] sum_b;
  logic [SDR_TIME_W-1:0] carry_b;

  assign term_a  = sg_term(2 * count_q, sec_q, ns_q);
  assign term_b  = sg_term(2 * count_q + 1, sec_q, ns_q);
  assign sum_a   = sum_q ^ carry_q ^ term_a;
  assign carry_a = ((sum_q & carry_q) | (sum_q & term_a) | (carry_q & term_a)) << 1;
  assign sum_b   = sum_a ^ carry_a ^ term_b;
  assign carry_b = ((sum_a & carry_a) | (sum_a & term_b) | (carry_a & term_b)) << 1;

  // ===========================================================================
  // Halves of the 64-bit adds
  // ===========================================================================

  logic [HALF_W:0] diff_half;
  logic [HALF_W:0] neg_half;

  assign diff_half = (state_q == P_DIFF_LO) ?
      {1'b0, sum_q[HALF_W-1:0]} + {1'b0, carry_q[HALF_W-1:0]} :
      {1'b0, sum_q[SDR_TIME_W-1:HALF_W]} + {1'b0, carry_q[SDR_TIME_W-1:HALF_W]} +
      (HALF_W + 1)'(half_carry_q);
  assign neg_half = (state_q == P_NEG_LO) ? {1'b0, ~mag_q[HALF_W-1:0]} + (HALF_W + 1)'(1) :
      {1'b0, ~mag_q[SDR_TIME_W-1:HALF_W]} + (HALF_W + 1)'(half_carry_q);

  // ===========================================================================
  // Remainder, two bits a cycle
  // ===========================================================================

  logic [33:0] shifted;
  logic [31:0] rem_next;

  assign shifted = {rem_q, mag_q[SDR_TIME_W-1-:2]};
  assign rem_next = sg_rem_step(shifted, cycle_q, cycle3_q);

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= P_IDLE;
      count_q <= '0;
    end else if (abort_i) begin
      state_q <= P_IDLE;
    end else begin
      unique case (state_q)
        P_IDLE: begin
          if (start_i) begin
            state_q <= skip_i ? P_DONE : P_SUM;
            count_q <= '0;
          end
        end
        P_SUM: begin
          count_q <= count_q + COUNT_W'(1);
          if (count_q == COUNT_W'(PAIRS - 1)) begin
            state_q <= P_DIFF_LO;
          end
        end
        P_DIFF_LO: state_q <= P_DIFF_HI;
        P_DIFF_HI: begin
          count_q <= '0;
          state_q <= diff_half[HALF_W-1] ? P_NEG_LO : P_DIV;
        end
        P_NEG_LO: state_q <= P_NEG_HI;
        P_NEG_HI: state_q <= P_DIV;
        P_DIV: begin
          count_q <= count_q + COUNT_W'(1);
          if (count_q == COUNT_W'(DIV_STEPS - 1)) begin
            state_q <= P_FIX;
          end
        end
        P_FIX: state_q <= P_EDGE_LO;
        P_EDGE_LO: state_q <= P_EDGE_HI;
        P_EDGE_HI: state_q <= P_NEXT_LO;
        P_NEXT_LO: state_q <= P_NEXT_HI;
        P_NEXT_HI: state_q <= P_DONE;
        P_DONE: begin
          if (take_i) begin
            state_q <= P_IDLE;
          end
        end
        default: state_q <= P_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Datapath
  // ===========================================================================

  logic [HALF_W:0] end_low;
  logic [HALF_W:0] next_low;

  assign end_low  = {1'b0, ref_q[HALF_W-1:0]} + {1'b0, room_q};
  assign next_low = {1'b0, end_q[HALF_W-1:0]} + {1'b0, cycle_q};

  always_ff @(posedge clk) begin
    unique case (state_q)
      P_IDLE: begin
        if (start_i) begin
          sec_q   <= base_sec_i;
          ns_q    <= base_ns_i;
          cycle_q <= cycle_i;
          ref_q   <= ref_i;
          tag_q   <= tag_i;
          sum_q   <= ref_i;
          carry_q <= SDR_TIME_W'(SG_TERMS);
        end
      end
      P_SUM: begin
        sum_q    <= sum_b;
        carry_q  <= carry_b;
        cycle3_q <= {2'b00, cycle_q} + {1'b0, cycle_q, 1'b0};
      end
      P_DIFF_LO: begin
        mag_q[HALF_W-1:0] <= diff_half[HALF_W-1:0];
        half_carry_q      <= diff_half[HALF_W];
      end
      P_DIFF_HI: begin
        mag_q[SDR_TIME_W-1:HALF_W] <= diff_half[HALF_W-1:0];
        neg_q                      <= diff_half[HALF_W-1];
        rem_q                      <= '0;
      end
      P_NEG_LO: begin
        mag_q[HALF_W-1:0] <= neg_half[HALF_W-1:0];
        half_carry_q      <= neg_half[HALF_W];
      end
      P_NEG_HI: begin
        mag_q[SDR_TIME_W-1:HALF_W] <= neg_half[HALF_W-1:0];
      end
      P_DIV: begin
        rem_q <= rem_next;
        mag_q <= mag_q << 2;
      end
      // a negative difference counts back from the next cycle start
      P_FIX: begin
        if (neg_q && rem_q != '0) begin
          phase_q <= cycle_q - rem_q;
          room_q  <= rem_q;
        end else begin
          phase_q <= neg_q ? '0 : rem_q;
          room_q  <= neg_q ? cycle_q : cycle_q - rem_q;
        end
      end
      P_EDGE_LO: begin
        end_q[HALF_W-1:0] <= end_low[HALF_W-1:0];
        half_carry_q      <= end_low[HALF_W];
      end
      P_EDGE_HI: begin
        end_q[SDR_TIME_W-1:HALF_W] <= ref_q[SDR_TIME_W-1:HALF_W] + HALF_W'(half_carry_q);
      end
      P_NEXT_LO: begin
        end_next_q[HALF_W-1:0] <= next_low[HALF_W-1:0];
        half_carry_q           <= next_low[HALF_W];
      end
      P_NEXT_HI: begin
        end_next_q[SDR_TIME_W-1:HALF_W] <= end_q[SDR_TIME_W-1:HALF_W] + HALF_W'(half_carry_q);
      end
      default: begin
      end
    endcase
  end

  assign busy_o     = (state_q != P_IDLE);
  assign valid_o    = (state_q == P_DONE);
  assign cycle_o    = cycle_q;
  assign phase_o    = phase_q;
  assign ref_o      = ref_q;
  assign end_o      = end_q;
  assign end_next_o = end_next_q;
  assign tag_o      = tag_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> (state_q == P_IDLE) || abort_i)
  else $error("sdr_psfp_gphase: start while a job is held");

  a_take_done :
  assert property (@(posedge clk) disable iff (!rst_n) take_i |-> valid_o)
  else $error("sdr_psfp_gphase: take with no result");

  logic skipped_q;

  always_ff @(posedge clk) begin
    if (start_i && state_q == P_IDLE) begin
      skipped_q <= skip_i;
    end
  end

  // the phase from B = sec x 10^9 + ns, as a signed difference
  logic signed [SDR_TIME_W:0] diff_model;
  logic [SDR_TIME_W-1:0] base_model;
  logic [SDR_TIME_W-1:0] wrap_model;
  logic [SDR_TIME_W:0] phase_model;

  assign base_model = SDR_TIME_W'(sec_q) * SDR_TIME_W'(1_000_000_000) + SDR_TIME_W'(ns_q);
  assign wrap_model = ref_q - base_model;
  assign diff_model = $signed({wrap_model[SDR_TIME_W-1], wrap_model});
  assign phase_model = (SDR_TIME_W + 1)'(((diff_model % $signed(
      {1'b0, 32'd0, cycle_q}
  )) + $signed(
      {1'b0, 32'd0, cycle_q}
  )) % $signed(
      {1'b0, 32'd0, cycle_q}
  ));

  a_phase_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_o && !skipped_q |-> phase_model == (SDR_TIME_W + 1)'(phase_q))
  else $error("sdr_psfp_gphase: phase %0d, expected %0d", phase_q, phase_model);

  a_phase_in_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) valid_o && !skipped_q |-> phase_q < cycle_q)
  else $error("sdr_psfp_gphase: phase not below the cycle time");

  // the cycle holds the reference time and is one cycle long
  a_cycle_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_o && !skipped_q |-> (end_q - ref_q == SDR_TIME_W'(cycle_q - phase_q)) &&
      (end_next_q - end_q == SDR_TIME_W'(cycle_q)))
  else $error("sdr_psfp_gphase: cycle edges do not match the phase");
`endif

endmodule
