// =============================================================================
// sdr_psfp_gchange.sv : stream gate change times, pipelined over lanes
// =============================================================================

module sdr_psfp_gchange
  import sdr_pkg::*;
  import sdr_psfp_gate_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    localparam int unsigned GATES = CFG.num_stream_gates,
    localparam int unsigned GATE_W = $clog2(CFG.num_stream_gates)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     run_i,
    input  logic                     step_i,
    input  logic                     commit_done_i,
    input  logic                     cancel_i,
    input  logic    [SDR_TIME_W-1:0] ref_i,
    input  logic    [SDR_TIME_W-1:0] step_ref_i,
    // lowest gate that wants a change time and is not in flight
    input  logic                     pick_any_i,
    input  logic    [    GATE_W-1:0] pick_i,
    input  logic    [     GATES-1:0] want_i,
    input  logic    [     GATES-1:0] recalc_i,
    output logic                     ref_free_o,
    output logic                     ref_ready_o,
    output logic                     issue_o,
    output logic                     finish_o,
    output logic    [    GATE_W-1:0] finish_gate_o,
    output logic                     flush_o,
    // admin parameters
    output logic                     ap_req_o,
    output logic    [    GATE_W-1:0] ap_addr_o,
    input  logic                     ap_gnt_i,
    // the base time and cycle time only
    /* verilator lint_off UNUSEDSIGNAL */
    input  gparam_t                  ap_rdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // change times
    output logic                     tc_req_o,
    output logic    [    GATE_W-1:0] tc_addr_o,
    output logic    [SDR_TIME_W-1:0] tc_wdata_o,
    input  logic                     tc_gnt_i,
    output logic    [     GATES-1:0] known_o
);

  // A gate starts every 6 cycles and a lane takes 34 cycles, so six lanes
  // keep the start rate. 256 gates are known about 1,590 cycles after a
  // commit done.
  localparam int unsigned LANES = 6;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned HALF_W = SDR_TIME_W / 2;
  localparam int unsigned GROUP = 5;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_W = $clog2(SLOTS);

  typedef struct packed {
    logic step_ref;
    logic [SLOT_W-1:0] slot;
    logic [GATE_W-1:0] gate;
  } tag_t;

  // ===========================================================================
  // Reference times, one per commit
  // ===========================================================================

  // A commit done or a step moves ref_i over the next two cycles, and the
  // reload then writes it into a free slot. Every gate that the commit
  // latched takes that slot, and each job carries its gate's slot, so a gate
  // of an earlier commit keeps its own reference. A step writes the new
  // reference into every slot, as every waiting gate then restarts from the
  // schedule time after the step. A step, or a cancel, drops every job in
  // flight, and the gates are started again. The cancel acts a cycle late,
  // for the clock, which is safe because a cancelled gate wants no change
  // time and cannot be latched again that soon.
  logic [SDR_TIME_W-1:0] slot_ref_q[SLOTS];
  logic [SLOT_W-1:0] gate_slot_q[GATES];
  logic [GATES-1:0] tagged_q;
  logic [SLOTS-1:0] slot_used_q;
  logic [SLOT_W-1:0] last_slot_q;
  logic [SLOTS-1:0] slot_free;
  logic [SLOT_W-1:0] free_slot;
  logic [SLOT_W-1:0] new_slot;
  logic [1:0] moved_q;
  logic ref_wait_q;
  logic stepped_q;
  logic cancel_q;
  logic reload;
  logic claim;
  logic flush;

  assign flush  = step_i || cancel_q;
  assign reload = ref_wait_q && moved_q == '0 && !commit_done_i && !step_i;
  assign claim  = reload && !stepped_q && (want_i & ~tagged_q) != '0;

  // the slot of the last commit stays reserved until the next one
  always_comb begin
    slot_free = ~slot_used_q;
    slot_free[last_slot_q] = 1'b0;
    free_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_free[s]) begin
        free_slot = SLOT_W'(s);
      end
    end
  end

  assign ref_free_o = |slot_free;

  // A commit done claims its slot at the reload a few cycles later, so a
  // free slot is offered to the next commit only once no reload waits.
  assign ref_ready_o = ref_free_o && !ref_wait_q;

  // after a step every slot holds the same reference, so the gates that a
  // step finds untagged take the reserved slot and leave the free ones free
  assign new_slot = stepped_q ? last_slot_q : free_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moved_q     <= '0;
      ref_wait_q  <= 1'b0;
      stepped_q   <= 1'b0;
      cancel_q    <= 1'b0;
      tagged_q    <= '0;
      slot_used_q <= '0;
      last_slot_q <= '0;
    end else begin
      cancel_q <= cancel_i;
      moved_q <= {moved_q[0], commit_done_i || step_i};
      ref_wait_q <= (ref_wait_q || commit_done_i || step_i) && !reload;
      stepped_q <= (stepped_q || step_i) && !reload;
      tagged_q <= (tagged_q | (reload ? want_i : '0)) & want_i;
      for (int s = 0; s < SLOTS; s++) begin
        logic used;
        used = 1'b0;
        for (int g = 0; g < GATES; g++) begin
          used |= tagged_q[g] && (gate_slot_q[g] == SLOT_W'(s));
        end
        slot_used_q[s] <= used;
      end
      if (claim) begin
        last_slot_q <= free_slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reload) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (stepped_q || (claim && free_slot == SLOT_W'(s))) begin
          slot_ref_q[s] <= ref_i;
        end
      end
      for (int g = 0; g < GATES; g++) begin
        if (want_i[g] && !tagged_q[g]) begin
          gate_slot_q[g] <= new_slot;
        end
      end
    end
  end

  // ===========================================================================
  // Front: R - B in carry-save form, five terms a cycle
  // ===========================================================================

  typedef enum logic [2:0] {
    F_IDLE,
    F_READ,
    F_SUM0,
    F_SUM1,
    F_SUM2,
    F_ADD_LO,
    F_ADD_HI
  } front_e;

  front_e                       front_q;
  tag_t                         front_tag_q;
  logic        [ SDR_SEC_W-1:0] sec_q;
  logic        [  SDR_NS_W-1:0] ns_q;
  logic        [          31:0] cycle_q;
  logic        [SDR_TIME_W-1:0] sum_q;
  logic        [SDR_TIME_W-1:0] carry_q;
  logic        [    HALF_W-1:0] low_q;
  logic                         low_carry_q;

  logic        [ SDR_SEC_W-1:0] sec_in;
  logic        [  SDR_NS_W-1:0] ns_in;
  logic        [SDR_TIME_W-1:0] sum_in;
  logic        [SDR_TIME_W-1:0] carry_in;
  logic        [SDR_TIME_W-1:0] sum_out;
  logic        [SDR_TIME_W-1:0] carry_out;
  int unsigned                  group;
  logic        [SDR_TIME_W-1:0] job_ref;

  assign job_ref = front_tag_q.step_ref ? step_ref_i : slot_ref_q[front_tag_q.slot];

  always_comb begin
    unique case (front_q)
      F_SUM1:  group = 1;
      F_SUM2:  group = 2;
      default: group = 0;
    endcase
    sec_in   = (front_q == F_SUM0) ? ap_rdata_i.base_sec : sec_q;
    ns_in    = (front_q == F_SUM0) ? ap_rdata_i.base_ns : ns_q;
    sum_in   = (front_q == F_SUM0) ? job_ref : sum_q;
    carry_in = (front_q == F_SUM0) ? SDR_TIME_W'(SG_TERMS) : carry_q;
    sum_out  = sum_in;
    carry_out = carry_in;
    for (int k = 0; k < int'(GROUP); k++) begin
      logic [SDR_TIME_W-1:0] t;
      logic [SDR_TIME_W-1:0] s;
      t = sg_term(group * GROUP + k, sec_in, ns_in);
      s = sum_out ^ carry_out ^ t;
      carry_out = ((sum_out & carry_out) | (sum_out & t) | (carry_out & t)) << 1;
      sum_out = s;
    end
  end

  logic [HALF_W:0] low_sum;
  logic [HALF_W-1:0] high_sum;
  logic [SDR_TIME_W-1:0] diff;
  logic [33:0] cycle3;

  assign low_sum = {1'b0, sum_q[HALF_W-1:0]} + {1'b0, carry_q[HALF_W-1:0]};
  assign high_sum = sum_q[SDR_TIME_W-1:HALF_W] + carry_q[SDR_TIME_W-1:HALF_W] +
      HALF_W'(low_carry_q);
  assign diff = {high_sum, low_q};
  assign cycle3 = {2'b00, cycle_q} + {1'b0, cycle_q, 1'b0};

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic [LANES-1:0] lane_free;
  logic [LANES-1:0] lane_done;
  logic [LANES-1:0] lane_load;
  logic [LANES-1:0] lane_take;
  logic [SDR_TIME_W-1:0] lane_gap[LANES];
  logic [LANES-1:0] lane_negate;
  tag_t lane_tag[LANES];
  logic free_any;
  logic [LANE_W-1:0] free_pick;
  logic done_any;
  logic [LANE_W-1:0] done_pick;
  logic hand_off;

  always_comb begin
    free_any  = 1'b0;
    free_pick = '0;
    done_any  = 1'b0;
    done_pick = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (lane_free[l]) begin
        free_any  = 1'b1;
        free_pick = LANE_W'(l);
      end
      if (lane_done[l]) begin
        done_any  = 1'b1;
        done_pick = LANE_W'(l);
      end
    end
  end

  assign hand_off = (front_q == F_ADD_HI) && free_any && !flush;

  // B lies after R exactly when R - B modulo 2^64 exceeds R. The halves are
  // compared a cycle after the hand-off, in the lane's first step.
  logic after_low_q;
  logic after_high_q;
  logic equal_high_q;
  logic after;

  always_ff @(posedge clk) begin
    if (hand_off) begin
      after_low_q  <= low_q > job_ref[HALF_W-1:0];
      after_high_q <= high_sum > job_ref[SDR_TIME_W-1:HALF_W];
      equal_high_q <= high_sum == job_ref[SDR_TIME_W-1:HALF_W];
    end
  end

  assign after = after_high_q || (equal_high_q && after_low_q);

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign lane_load[l] = hand_off && (free_pick == LANE_W'(l));

    sdr_psfp_glane #(
        .tag_t(tag_t)
    ) u_lane (
        .clk     (clk),
        .rst_n   (rst_n),
        .flush_i (flush),
        .load_i  (lane_load[l]),
        .diff_i  (diff),
        .after_i (after),
        .cycle_i (cycle_q),
        .cycle3_i(cycle3),
        .tag_i   (front_tag_q),
        .free_o  (lane_free[l]),
        .done_o  (lane_done[l]),
        .take_i  (lane_take[l]),
        .gap_o   (lane_gap[l]),
        .negate_o(lane_negate[l]),
        .tag_o   (lane_tag[l])
    );
  end

  // ===========================================================================
  // Front sequence
  // ===========================================================================

  logic start;

  assign start = run_i && pick_any_i && !ref_wait_q && !commit_done_i && !flush &&
      (front_q == F_IDLE || hand_off);
  assign issue_o = start;
  assign ap_req_o = (front_q == F_READ);
  assign ap_addr_o = front_tag_q.gate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_q <= F_IDLE;
    end else if (flush) begin
      front_q <= F_IDLE;
    end else begin
      unique case (front_q)
        F_IDLE: begin
          if (start) begin
            front_q <= F_READ;
          end
        end
        F_READ: begin
          if (ap_gnt_i) begin
            front_q <= F_SUM0;
          end
        end
        F_SUM0:   front_q <= F_SUM1;
        F_SUM1:   front_q <= F_SUM2;
        F_SUM2:   front_q <= F_ADD_LO;
        F_ADD_LO: front_q <= F_ADD_HI;
        F_ADD_HI: begin
          if (hand_off) begin
            front_q <= start ? F_READ : F_IDLE;
          end
        end
        default:  front_q <= F_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      front_tag_q.gate <= pick_i;
    end
    if (front_q == F_READ) begin
      front_tag_q.step_ref <= recalc_i[front_tag_q.gate];
      front_tag_q.slot     <= gate_slot_q[front_tag_q.gate];
    end
    if (front_q == F_SUM0) begin
      sec_q   <= ap_rdata_i.base_sec;
      ns_q    <= ap_rdata_i.base_ns;
      cycle_q <= ap_rdata_i.cycle;
    end
    if (front_q == F_SUM0 || front_q == F_SUM1 || front_q == F_SUM2) begin
      sum_q   <= sum_out;
      carry_q <= carry_out;
    end
    if (front_q == F_ADD_LO) begin
      low_q       <= low_sum[HALF_W-1:0];
      low_carry_q <= low_sum[HALF_W];
    end
  end

  // ===========================================================================
  // Back end: Tc = R + gap, in two halves, then the change time RAM
  // ===========================================================================

  typedef enum logic [1:0] {
    B_IDLE,
    B_LOW,
    B_HIGH,
    B_WRITE
  } back_e;

  back_e back_q;
  tag_t back_tag_q;
  logic [SDR_TIME_W-1:0] back_value_q;
  logic back_carry_q;
  logic [SDR_TIME_W-1:0] back_ref;
  logic [HALF_W:0] back_low;
  logic [HALF_W-1:0] back_high;
  logic keep;

  assign back_ref = back_tag_q.step_ref ? step_ref_i : slot_ref_q[back_tag_q.slot];
  assign back_low  = {1'b0, back_ref[HALF_W-1:0]} + {1'b0, back_value_q[HALF_W-1:0]} +
      (HALF_W + 1)'(back_carry_q);
  assign back_high = back_ref[SDR_TIME_W-1:HALF_W] + back_value_q[SDR_TIME_W-1:HALF_W] +
      HALF_W'(back_carry_q);

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_take[l] = (back_q == B_IDLE) && done_any && !flush && (done_pick == LANE_W'(l));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_q <= B_IDLE;
    end else if (flush) begin
      back_q <= B_IDLE;
    end else begin
      unique case (back_q)
        B_IDLE: begin
          if (done_any) begin
            back_q <= B_LOW;
          end
        end
        B_LOW:   back_q <= B_HIGH;
        B_HIGH:  back_q <= B_WRITE;
        B_WRITE: begin
          if (tc_gnt_i || !keep) begin
            back_q <= B_IDLE;
          end
        end
        default: back_q <= B_IDLE;
      endcase
    end
  end

  // the carry register holds the negation's one until the low half is added
  always_ff @(posedge clk) begin
    unique case (back_q)
      B_IDLE: begin
        back_tag_q   <= lane_tag[done_pick];
        back_value_q <= lane_gap[done_pick];
        back_carry_q <= lane_negate[done_pick];
      end
      B_LOW: begin
        back_value_q[HALF_W-1:0] <= back_low[HALF_W-1:0];
        back_carry_q             <= back_low[HALF_W];
      end
      B_HIGH: back_value_q[SDR_TIME_W-1:HALF_W] <= back_high;
      default: begin
      end
    endcase
  end

  // The result is kept only if the gate still wants it. A takeover in the
  // same cycle clears the flags that the result sets.
  assign keep          = want_i[back_tag_q.gate];

  assign tc_req_o      = (back_q == B_WRITE) && keep && !flush;
  assign tc_addr_o     = back_tag_q.gate;
  assign tc_wdata_o    = back_value_q;
  assign finish_o      = (back_q == B_WRITE) && !flush && (tc_gnt_i || !keep);
  assign finish_gate_o = back_tag_q.gate;
  assign flush_o       = flush;

  always_comb begin
    known_o = '0;
    known_o[back_tag_q.gate] = finish_o && keep;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_issue_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_o |-> (front_q == F_IDLE) || (front_q == F_ADD_HI))
  else $error("sdr_psfp_gchange: gate started while the front is busy");

  // B = sec x 10^9 + ns, so R - B as the front forms it
  logic [SDR_TIME_W-1:0] diff_model;

  assign diff_model = job_ref -
      (SDR_TIME_W'(sec_q) * SDR_TIME_W'(SG_NS_PER_SEC) + SDR_TIME_W'(ns_q));

  a_diff_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      (front_q == F_ADD_HI) && !flush |-> diff == diff_model)
  else $error("sdr_psfp_gchange: R - B %0h, expected %0h", diff, diff_model);

  // the first boundary at or after R, formed with a divide in simulation
  logic [SDR_TIME_W-1:0] expect_q [GATES];
  logic [SDR_TIME_W-1:0] hand_ref;
  logic [SDR_TIME_W-1:0] hand_rem;

  assign hand_ref = job_ref;
  assign hand_rem = (cycle_q == '0) ? '0 : diff % SDR_TIME_W'(cycle_q);

  always_ff @(posedge clk) begin
    if (hand_off) begin
      if (diff > hand_ref) begin
        expect_q[front_tag_q.gate] <= hand_ref - diff;
      end else if (hand_rem == '0) begin
        expect_q[front_tag_q.gate] <= hand_ref;
      end else begin
        expect_q[front_tag_q.gate] <= hand_ref + SDR_TIME_W'(cycle_q) - hand_rem;
      end
    end
  end

  a_change_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_req_o |-> tc_wdata_o == expect_q[back_tag_q.gate])
  else
    $error(
        "sdr_psfp_gchange: gate %0d change time %0d, expected %0d",
        back_tag_q.gate,
        tc_wdata_o,
        expect_q[back_tag_q.gate]
    );

  a_start_tagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> tagged_q[pick_i] || recalc_i[pick_i])
  else $error("sdr_psfp_gchange: gate %0d started with no reference", pick_i);

  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> ref_free_o)
  else $error("sdr_psfp_gchange: commit done with every reference slot in use");
`endif

endmodule
