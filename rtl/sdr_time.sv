// =============================================================================
// sdr_time.sv : PTP, schedule and monotonic time base
// =============================================================================

module sdr_time
  import sdr_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // no size of the time base depends on the build
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE
    // verilator lint_on UNUSEDPARAM
) (
    input  logic      clk,
    input  logic      rst_n,
    input  sdr_tctl_t tctl_i,
    output sdr_now_t  now_o
);

  localparam logic [31:0] NS_PER_SEC = 32'd1_000_000_000;
  // two bits of the 30-bit constant per cycle
  localparam int unsigned MUL_CYCLES = 15;
  localparam int unsigned SEC_HI_W = SDR_SEC_W - 32;

  // ===========================================================================
  // Adders
  // ===========================================================================

  // three 32-bit operands to sum and shifted carry vectors
  function automatic logic [63:0] csa32(input logic [31:0] a, input logic [31:0] b,
                                        input logic [31:0] c);
    logic [31:0] sum;
    logic [31:0] maj;
    sum = a ^ b ^ c;
    maj = (a & b) | (a & c) | (b & c);
    return {maj, sum};
  endfunction

  // a + b + c + cin with a 2-bit carry out: carry-save, then one 32-bit add
  function automatic logic [33:0] add3(input logic [31:0] a, input logic [31:0] b,
                                       input logic [31:0] c, input logic cin);
    logic [63:0] vectors;
    logic [32:0] total;
    vectors = csa32(a, b, c);
    total   = {1'b0, vectors[31:0]} + {1'b0, vectors[62:32], cin};
    return {2'(total[32]) + 2'(vectors[63]), total[31:0]};
  endfunction

  // ===========================================================================
  // Increment
  // ===========================================================================

  logic [SDR_FRAC_W-1:0] incr_frac_q;
  logic [7:0] incr_ns_q;
  logic [7:0] incr_ns_dly_q;

  // the ns part is used one cycle after the fraction that carries into it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      incr_frac_q   <= SDR_INCR_DEFAULT[SDR_FRAC_W-1:0];
      incr_ns_q     <= SDR_INCR_DEFAULT[SDR_FRAC_W+:8];
      incr_ns_dly_q <= SDR_INCR_DEFAULT[SDR_FRAC_W+:8];
    end else begin
      if (tctl_i.incr_we) begin
        incr_frac_q <= tctl_i.incr[SDR_FRAC_W-1:0];
        incr_ns_q   <= tctl_i.incr[SDR_FRAC_W+:8];
      end
      incr_ns_dly_q <= incr_ns_q;
    end
  end

  // ===========================================================================
  // Adjust preparation
  // ===========================================================================

  typedef enum logic [1:0] {
    ADJ_IDLE,
    ADJ_PREP,
    ADJ_APPLY
  } adj_state_e;

  adj_state_e adj_state_q;
  logic is_set_q;
  logic [5:0] prep_cycle_q;
  logic [3:0] apply_q;

  // operands
  logic step_neg_q;
  logic signed [SDR_NS_W:0] step_ns_q;
  logic [SDR_SEC_W-1:0] op_sec_q;
  logic [SDR_NS_W-1:0] set_ns_q;

  // seconds times 10^9 plus ns, in carry-save form
  logic [63:0] mul_sum_q;
  logic [63:0] mul_carry_q;
  logic [63:0] mul_x_q;
  logic [32:0] res_lo_q;
  logic [63:0] offset_q;

  // PTP addends of a step
  logic [31:0] ns_norm_q;
  logic [2:0][31:0] ns_add_q;
  logic [32:0] sec_adj_lo_q;
  logic [SEC_HI_W-1:0] sec_adj_hi_q;

  logic start;
  logic [63:0] mul_sum_mid;
  logic [63:0] mul_carry_mid;
  logic [63:0] mul_sum_next;
  logic [63:0] mul_carry_next;
  logic [1:0] mul_bits;

  // one carry-save level per constant bit, two levels per cycle
  function automatic logic [127:0] csa64(input logic [63:0] sum, input logic [63:0] carry,
                                         input logic [63:0] addend);
    logic [62:0] maj;
    maj = (sum[62:0] & carry[62:0]) | (sum[62:0] & addend[62:0]) | (carry[62:0] & addend[62:0]);
    return {maj, 1'b0, sum ^ carry ^ addend};
  endfunction

  assign start = (adj_state_q == ADJ_IDLE) && (tctl_i.step || tctl_i.set);

  assign mul_bits = NS_PER_SEC[2*prep_cycle_q[3:0]+:2];
  assign {mul_carry_mid, mul_sum_mid} = csa64(mul_sum_q, mul_carry_q, mul_bits[0] ? mul_x_q : '0);
  assign {mul_carry_next, mul_sum_next} = csa64(
      mul_sum_mid, mul_carry_mid, mul_bits[1] ? {mul_x_q[62:0], 1'b0} : '0
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adj_state_q  <= ADJ_IDLE;
      is_set_q     <= 1'b0;
      prep_cycle_q <= '0;
      apply_q      <= '0;
    end else begin
      apply_q <= {apply_q[2:0], 1'b0};
      unique case (adj_state_q)
        ADJ_IDLE: begin
          if (start) begin
            adj_state_q  <= ADJ_PREP;
            is_set_q     <= tctl_i.set;
            prep_cycle_q <= '0;
          end
        end
        ADJ_PREP: begin
          prep_cycle_q <= prep_cycle_q + 6'd1;
          if (prep_cycle_q == 6'(MUL_CYCLES + 1)) begin
            adj_state_q <= ADJ_APPLY;
            apply_q[0]  <= 1'b1;
          end
        end
        default: begin
          if (apply_q[3]) begin
            adj_state_q <= ADJ_IDLE;
          end
        end
      endcase
    end
  end

  // shift-add multiply, one bit of 10^9 per cycle, then two half adds
  always_ff @(posedge clk) begin
    if (start) begin
      step_neg_q <= tctl_i.step && tctl_i.step_ns[SDR_NS_W];
      step_ns_q <= tctl_i.step_ns;
      set_ns_q <= tctl_i.set_ns;
      op_sec_q <= tctl_i.set ? tctl_i.set_sec : tctl_i.step_sec;
      mul_carry_q <= '0;
      if (tctl_i.set) begin
        mul_sum_q <= 64'(tctl_i.set_ns);
        mul_x_q   <= 64'(tctl_i.set_sec);
      end else begin
        mul_sum_q <= 64'(signed'(tctl_i.step_ns));
        mul_x_q   <= 64'(signed'(tctl_i.step_sec));
      end
    end else if (adj_state_q == ADJ_PREP) begin
      if (prep_cycle_q < 6'(MUL_CYCLES)) begin
        mul_sum_q   <= mul_sum_next;
        mul_carry_q <= mul_carry_next;
        mul_x_q     <= {mul_x_q[61:0], 2'b00};
      end
      if (prep_cycle_q == 6'(MUL_CYCLES)) begin
        res_lo_q <= {1'b0, mul_sum_q[31:0]} + {1'b0, mul_carry_q[31:0]};
      end
      if (prep_cycle_q == 6'(MUL_CYCLES + 1)) begin
        offset_q <= {mul_sum_q[63:32] + mul_carry_q[63:32] + 32'(res_lo_q[32]), res_lo_q[31:0]};
      end

      // ns into [0, 10^9) with a borrow from the seconds
      unique case (prep_cycle_q)
        6'd0: begin
          ns_norm_q    <= 32'(step_ns_q) + (step_neg_q ? NS_PER_SEC : 32'd0);
          sec_adj_lo_q <= {1'b0, op_sec_q[31:0]} - 33'(step_neg_q);
        end
        6'd1: begin
          ns_add_q[0]  <= ns_norm_q;
          ns_add_q[1]  <= ns_norm_q - NS_PER_SEC;
          ns_add_q[2]  <= ns_norm_q - 2 * NS_PER_SEC;
          sec_adj_hi_q <= op_sec_q[SDR_SEC_W-1:32] - SEC_HI_W'(sec_adj_lo_q[32]);
        end
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Running times
  // ===========================================================================

  // Low halves of instant k are formed in cycle k and high halves in cycle
  // k + 1 from a registered carry, and the PTP seconds one stage later
  // again, so the output stage lines every part up on the same instant.
  logic [SDR_FRAC_W-1:0] frac_q;
  logic frac_carry_q;
  logic [SDR_NS_W-1:0] ns_q;
  logic [1:0] ns_carry_q;
  logic [31:0] sec_lo_q;
  logic [1:0] sec_carry_q;
  logic [SEC_HI_W-1:0] sec_hi_q;
  logic [31:0] sched_lo_q;
  logic [1:0] sched_carry_q;
  logic [31:0] sched_hi_q;
  logic [31:0] mono_lo_q;
  logic mono_carry_q;
  logic [31:0] mono_hi_q;

  logic is_step_apply;
  logic [32:0] frac_sum;
  logic [2:0][33:0] ns_cand;
  logic [33:0] sec_lo_sum;
  logic [33:0] sched_lo_sum;
  logic [31:0] sched_hi_sum;
  logic [32:0] mono_lo_sum;
  logic [2:0][31:0] ns_const;

  assign is_step_apply = !is_set_q;
  assign frac_sum = {1'b0, frac_q} + {1'b0, incr_frac_q};

  // ns candidates for no, one and two seconds carried out
  for (genvar j = 0; j < 3; j++) begin : g_ns_cand
    assign ns_const[j] = (apply_q[0] && is_step_apply) ? ns_add_q[j] : -(32'(j) * NS_PER_SEC);
    assign ns_cand[j]  = add3(32'(ns_q), 32'(incr_ns_dly_q), ns_const[j], frac_carry_q);
  end

  assign sec_lo_sum = add3(
      sec_lo_q, (apply_q[1] && is_step_apply) ? sec_adj_lo_q[31:0] : 32'd0, 32'(ns_carry_q), 1'b0
  );
  assign sched_lo_sum = add3(
      sched_lo_q,
      32'(incr_ns_dly_q),
      (apply_q[0] && is_step_apply) ? offset_q[31:0] : 32'd0,
      frac_carry_q
  );
  // the schedule time wraps at 2^64
  assign sched_hi_sum = 32'(add3(
      sched_hi_q, (apply_q[1] && is_step_apply) ? offset_q[63:32] : 32'd0, 32'(sched_carry_q), 1'b0
  ));
  assign mono_lo_sum = {1'b0, mono_lo_q} + 33'(incr_ns_dly_q) + 33'(frac_carry_q);

  // Fraction, one instant ahead of the ns. It leaves reset with the first
  // increment already added, so the carry of instant k reaches the ns in k.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frac_q       <= SDR_INCR_DEFAULT[SDR_FRAC_W-1:0];
      frac_carry_q <= 1'b0;
    end else begin
      frac_q       <= frac_sum[31:0];
      frac_carry_q <= frac_sum[32];
    end
  end

  // PTP ns and seconds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ns_q        <= '0;
      ns_carry_q  <= '0;
      sec_lo_q    <= '0;
      sec_carry_q <= '0;
      sec_hi_q    <= '0;
    end else begin
      if (apply_q[0] && is_set_q) begin
        ns_q       <= set_ns_q;
        ns_carry_q <= '0;
      end else if (!ns_cand[2][31]) begin
        ns_q       <= ns_cand[2][SDR_NS_W-1:0];
        ns_carry_q <= 2'd2;
      end else if (!ns_cand[1][31]) begin
        ns_q       <= ns_cand[1][SDR_NS_W-1:0];
        ns_carry_q <= 2'd1;
      end else begin
        ns_q       <= ns_cand[0][SDR_NS_W-1:0];
        ns_carry_q <= 2'd0;
      end

      if (apply_q[1] && is_set_q) begin
        sec_lo_q    <= op_sec_q[31:0];
        sec_carry_q <= '0;
      end else begin
        sec_lo_q    <= sec_lo_sum[31:0];
        sec_carry_q <= sec_lo_sum[33:32];
      end

      if (apply_q[2] && is_set_q) begin
        sec_hi_q <= op_sec_q[SDR_SEC_W-1:32];
      end else begin
        sec_hi_q <= sec_hi_q + ((apply_q[2] && is_step_apply) ? sec_adj_hi_q : '0)
            + SEC_HI_W'(sec_carry_q);
      end
    end
  end

  // schedule and monotonic ns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_lo_q    <= '0;
      sched_carry_q <= '0;
      sched_hi_q    <= '0;
      mono_lo_q     <= '0;
      mono_carry_q  <= 1'b0;
      mono_hi_q     <= '0;
    end else begin
      if (apply_q[0] && is_set_q) begin
        sched_lo_q    <= offset_q[31:0];
        sched_carry_q <= '0;
      end else begin
        sched_lo_q    <= sched_lo_sum[31:0];
        sched_carry_q <= sched_lo_sum[33:32];
      end

      if (apply_q[1] && is_set_q) begin
        sched_hi_q <= offset_q[63:32];
      end else begin
        sched_hi_q <= sched_hi_sum[31:0];
      end

      mono_lo_q    <= mono_lo_sum[31:0];
      mono_carry_q <= mono_lo_sum[32];
      mono_hi_q    <= mono_hi_q + 32'(mono_carry_q);
    end
  end

  // ===========================================================================
  // Output alignment
  // ===========================================================================

  logic [1:0][SDR_NS_W-1:0] ns_dly_q;
  logic [31:0] sec_lo_dly_q;
  logic [1:0][31:0] sched_lo_dly_q;
  logic [31:0] sched_hi_dly_q;
  logic [1:0][31:0] mono_lo_dly_q;
  logic [31:0] mono_hi_dly_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ns_dly_q       <= '0;
      sec_lo_dly_q   <= '0;
      sched_lo_dly_q <= '0;
      sched_hi_dly_q <= '0;
      mono_lo_dly_q  <= '0;
      mono_hi_dly_q  <= '0;
    end else begin
      ns_dly_q       <= {ns_dly_q[0], ns_q};
      sec_lo_dly_q   <= sec_lo_q;
      sched_lo_dly_q <= {sched_lo_dly_q[0], sched_lo_q};
      sched_hi_dly_q <= sched_hi_q;
      mono_lo_dly_q  <= {mono_lo_dly_q[0], mono_lo_q};
      mono_hi_dly_q  <= mono_hi_q;
    end
  end

  assign now_o.sec   = {sec_hi_q, sec_lo_dly_q};
  assign now_o.ns    = ns_dly_q[1];
  assign now_o.sched = {sched_hi_dly_q, sched_lo_dly_q[1]};
  assign now_o.mono  = {mono_hi_dly_q, mono_lo_dly_q[1]};
  assign now_o.step  = apply_q[3];
  assign now_o.sched_next = {sched_hi_q, sched_lo_dly_q[0]};
  assign now_o.step_next = apply_q[2];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_ns_range :
  assert property (@(posedge clk) disable iff (!rst_n) ns_q < NS_PER_SEC[SDR_NS_W-1:0])
  else $error("sdr_time: ns out of range");
  a_adjust_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tctl_i.step || tctl_i.set) |-> (adj_state_q == ADJ_IDLE))
  else $error("sdr_time: adjust request while one is in progress");
  a_adjust_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(tctl_i.step && tctl_i.set))
  else $error("sdr_time: step and set together");
  a_step_ns_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      tctl_i.step |-> (tctl_i.step_ns < 31'sd1_000_000_000) && (tctl_i.step_ns > -31'sd1_000_000_000))
  else $error("sdr_time: step ns out of range");
  a_set_ns_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      tctl_i.set |-> tctl_i.set_ns < NS_PER_SEC[SDR_NS_W-1:0])
  else $error("sdr_time: set ns out of range");
  a_known_ctl :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tctl_i.incr_we, tctl_i.step, tctl_i.set}
  ))
  else $error("sdr_time: unknown request");
`endif

endmodule
