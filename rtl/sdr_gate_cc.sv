// =============================================================================
// sdr_gate_cc.sv : gate list change time by shift-add and shift-subtract
// =============================================================================

module sdr_gate_cc
  import sdr_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start_i,
    input  logic [ SDR_SEC_W-1:0] base_sec_i,
    input  logic [  SDR_NS_W-1:0] base_ns_i,
    input  logic [          31:0] cycle_i,
    input  logic [SDR_TIME_W-1:0] ref_i,
    output logic                  busy_o,
    output logic                  done_o,
    output logic [SDR_TIME_W-1:0] change_o
);

  // A start while busy restarts with the new inputs. done_o follows start_i
  // by at most CC_CYCLES cycles (132), and change_o holds from done_o until
  // the next start. A cycle time of 0 gives max(B, R).

  localparam int unsigned HALF_W = SDR_TIME_W / 2;
  localparam int unsigned MUL_STEPS = 30;
  localparam int unsigned DIV_STEPS = SDR_TIME_W;
  localparam logic [MUL_STEPS-1:0] NS_PER_SEC = 30'd1_000_000_000;
  localparam int unsigned CC_CYCLES = 2 * MUL_STEPS + 2 + 2 + DIV_STEPS + 1 + 2 + 1;
  localparam int unsigned COUNT_W = 6;

  // bit i is the multiplier bit of step i, most significant first
  function automatic logic [31:0] mul_order();
    logic [31:0] order;
    order = '0;
    for (int i = 0; i < int'(MUL_STEPS); i++) begin
      order[i] = NS_PER_SEC[int'(MUL_STEPS)-1-i];
    end
    return order;
  endfunction

  localparam logic [31:0] MUL_ORDER = mul_order();

  typedef enum logic [2:0] {
    CC_IDLE,
    CC_MUL,
    CC_NS,
    CC_DIFF,
    CC_DIV,
    CC_GAP,
    CC_ADD
  } cc_state_e;

  cc_state_e                  state_q;
  logic                       high_q;
  logic      [   COUNT_W-1:0] count_q;
  logic                       done_q;

  logic      [ SDR_SEC_W-1:0] sec_q;
  logic      [  SDR_NS_W-1:0] ns_q;
  logic      [    HALF_W-1:0] cycle_q;
  logic      [SDR_TIME_W-1:0] ref_q;
  logic      [SDR_TIME_W-1:0] acc_q;
  logic      [SDR_TIME_W-1:0] diff_q;
  logic      [    HALF_W-1:0] rem_q;
  logic      [    HALF_W-1:0] gap_q;
  logic                       carry_q;
  logic                       shift_q;

  // ===========================================================================
  // Shared 32-bit adder
  // ===========================================================================

  // Every 64-bit add runs as a low half and then a high half with the carry
  // held in carry_q, so no cycle has more than one 33-bit add.

  logic                       mul_bit;
  logic      [    HALF_W-1:0] add_a;
  logic      [    HALF_W-1:0] add_b;
  logic                       add_cin;
  logic      [      HALF_W:0] add_sum;

  assign mul_bit = MUL_ORDER[count_q[4:0]];

  always_comb begin
    add_a   = '0;
    add_b   = '0;
    add_cin = high_q ? carry_q : 1'b0;
    unique case (state_q)
      CC_MUL: begin
        if (high_q) begin
          add_a = {acc_q[SDR_TIME_W-2:HALF_W], shift_q};
          add_b = mul_bit ? HALF_W'(sec_q[SDR_SEC_W-1:HALF_W]) : '0;
        end else begin
          add_a = {acc_q[HALF_W-2:0], 1'b0};
          add_b = mul_bit ? sec_q[HALF_W-1:0] : '0;
        end
      end
      CC_NS: begin
        add_a = high_q ? acc_q[SDR_TIME_W-1:HALF_W] : acc_q[HALF_W-1:0];
        add_b = high_q ? '0 : HALF_W'(ns_q);
      end
      CC_DIFF: begin
        add_a   = high_q ? ref_q[SDR_TIME_W-1:HALF_W] : ref_q[HALF_W-1:0];
        add_b   = high_q ? ~acc_q[SDR_TIME_W-1:HALF_W] : ~acc_q[HALF_W-1:0];
        add_cin = high_q ? carry_q : 1'b1;
      end
      CC_ADD: begin
        add_a = high_q ? ref_q[SDR_TIME_W-1:HALF_W] : ref_q[HALF_W-1:0];
        add_b = high_q ? '0 : gap_q;
      end
      default: begin
      end
    endcase
  end

  assign add_sum = {1'b0, add_a} + {1'b0, add_b} + (HALF_W + 1)'(add_cin);

  // ===========================================================================
  // Remainder step
  // ===========================================================================

  logic [HALF_W+1:0] trial;
  logic [  HALF_W:0] shifted;

  assign shifted = {rem_q, diff_q[SDR_TIME_W-1]};
  assign trial   = {1'b0, shifted} - {2'b00, cycle_q};

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CC_IDLE;
      high_q  <= 1'b0;
      count_q <= '0;
      done_q  <= 1'b0;
      acc_q   <= '0;
    end else begin
      done_q <= 1'b0;

      if (start_i) begin
        state_q <= CC_MUL;
        high_q  <= 1'b0;
        count_q <= '0;
        acc_q   <= '0;
      end else begin
        unique case (state_q)
          CC_MUL: begin
            high_q <= !high_q;
            if (high_q) begin
              acc_q[SDR_TIME_W-1:HALF_W] <= add_sum[HALF_W-1:0];
              count_q <= count_q + 1'b1;
              if (count_q == COUNT_W'(MUL_STEPS - 1)) begin
                state_q <= CC_NS;
              end
            end else begin
              acc_q[HALF_W-1:0] <= add_sum[HALF_W-1:0];
            end
          end

          CC_NS: begin
            high_q <= !high_q;
            if (high_q) begin
              acc_q[SDR_TIME_W-1:HALF_W] <= add_sum[HALF_W-1:0];
              state_q <= CC_DIFF;
            end else begin
              acc_q[HALF_W-1:0] <= add_sum[HALF_W-1:0];
            end
          end

          // acc_q holds B here; a borrow out of R - B means B is already
          // at or after R
          CC_DIFF: begin
            high_q <= !high_q;
            if (high_q) begin
              count_q <= '0;
              if (!add_sum[HALF_W]) begin
                state_q <= CC_IDLE;
                done_q  <= 1'b1;
              end else if (cycle_q == '0) begin
                state_q <= CC_GAP;
              end else begin
                state_q <= CC_DIV;
              end
            end
          end

          CC_DIV: begin
            count_q <= count_q + 1'b1;
            if (count_q == COUNT_W'(DIV_STEPS - 1)) begin
              state_q <= CC_GAP;
            end
          end

          CC_GAP: begin
            state_q <= CC_ADD;
          end

          CC_ADD: begin
            high_q <= !high_q;
            if (high_q) begin
              acc_q[SDR_TIME_W-1:HALF_W] <= add_sum[HALF_W-1:0];
              state_q <= CC_IDLE;
              done_q <= 1'b1;
            end else begin
              acc_q[HALF_W-1:0] <= add_sum[HALF_W-1:0];
            end
          end

          default: begin
          end
        endcase
      end
    end
  end

  // ===========================================================================
  // Datapath registers
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (start_i) begin
      sec_q   <= base_sec_i;
      ns_q    <= base_ns_i;
      cycle_q <= cycle_i;
      ref_q   <= ref_i;
    end

    if (state_q == CC_MUL && !high_q) begin
      shift_q <= acc_q[HALF_W-1];
    end

    if (!high_q) begin
      carry_q <= add_sum[HALF_W];
    end

    // R - B, then shifted out into the remainder one bit per cycle
    if (state_q == CC_DIFF) begin
      if (high_q) begin
        diff_q[SDR_TIME_W-1:HALF_W] <= add_sum[HALF_W-1:0];
      end else begin
        diff_q[HALF_W-1:0] <= add_sum[HALF_W-1:0];
      end
      rem_q <= '0;
    end

    if (state_q == CC_DIV) begin
      diff_q <= {diff_q[SDR_TIME_W-2:0], 1'b0};
      rem_q  <= trial[HALF_W+1] ? shifted[HALF_W-1:0] : trial[HALF_W-1:0];
    end

    // Tc = R + (C - (R - B) mod C), or R itself when the remainder is 0
    if (state_q == CC_GAP) begin
      gap_q <= (rem_q == '0) ? '0 : cycle_q - rem_q;
    end
  end

  assign busy_o   = (state_q != CC_IDLE);
  assign done_o   = done_q;
  assign change_o = acc_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_known_start :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(start_i))
  else $error("sdr_gate_cc: unknown start");

  a_rem_below_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == CC_GAP) |-> (rem_q < cycle_q || cycle_q == '0))
  else $error("sdr_gate_cc: remainder not below the cycle time");

  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) done_o |-> !busy_o)
  else $error("sdr_gate_cc: done while busy");

  a_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (start_i ##1 !start_i [* CC_CYCLES]) |-> (!busy_o || start_i))
  else $error("sdr_gate_cc: busy past %0d cycles", CC_CYCLES);
`endif

endmodule
