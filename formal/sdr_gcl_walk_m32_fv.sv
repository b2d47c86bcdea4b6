// =============================================================================
// sdr_gcl_walk_m32_fv.sv : miter of sdr_gcl_walk and its mutant M32
// =============================================================================

module sdr_gcl_walk_m32_fv
  import sdr_pkg::*;
  import sdr_gcl_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic        [SDR_TIME_W-1:0] sched,
    input gcl_params_t [           1:0] params,
    input logic                         oper_bank,
    input logic                         change,
    input logic        [SDR_TIME_W-1:0] change_time,
    input logic                         restart,
    input gcl_pos_t                     restart_pos,
    input logic                         restart_emit,
    input logic                         stop,
    input logic                         rd_gnt,
    input gcl_entry_t                   rd_data,
    input logic                         ev_ready
);

  logic [1:0] rd_req;
  logic [1:0][GCL_ADDR_W-1:0] rd_addr;
  logic [1:0] ev_valid;
  gcl_event_t [1:0] ev;
  logic [1:0] busy;

  sdr_gcl_walk u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .sched_i       (sched),
      .params_i      (params),
      .oper_bank_i   (oper_bank),
      .change_i      (change),
      .change_time_i (change_time),
      .restart_i     (restart),
      .restart_pos_i (restart_pos),
      .restart_emit_i(restart_emit),
      .stop_i        (stop),
      .rd_req_o      (rd_req[0]),
      .rd_addr_o     (rd_addr[0]),
      .rd_gnt_i      (rd_gnt),
      .rd_data_i     (rd_data),
      .ev_valid_o    (ev_valid[0]),
      .ev_o          (ev[0]),
      .ev_ready_i    (ev_ready),
      .busy_o        (busy[0])
  );

  sdr_gcl_walk_mutant u_mutant (
      .clk           (clk),
      .rst_n         (rst_n),
      .sched_i       (sched),
      .params_i      (params),
      .oper_bank_i   (oper_bank),
      .change_i      (change),
      .change_time_i (change_time),
      .restart_i     (restart),
      .restart_pos_i (restart_pos),
      .restart_emit_i(restart_emit),
      .stop_i        (stop),
      .rd_req_o      (rd_req[1]),
      .rd_addr_o     (rd_addr[1]),
      .rd_gnt_i      (rd_gnt),
      .rd_data_i     (rd_data),
      .ev_valid_o    (ev_valid[1]),
      .ev_o          (ev[1]),
      .ev_ready_i    (ev_ready),
      .busy_o        (busy[1])
  );

  // ===========================================================================
  // State of both copies
  // ===========================================================================

  // Registers without reset power up alike in both copies. Every register
  // but the mutated flag is equal at all times, and the flag may differ only
  // while the walker is idle, which it leaves only through a restart.
  logic started_q;
  logic same_data;
  logic same_control;
  logic same_flag;

  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign same_data = (u_gold.entry_q == u_mutant.entry_q) && (u_gold.spec_q == u_mutant.spec_q) &&
      (u_gold.now_low_q == u_mutant.now_low_q) && (u_gold.now_high_q == u_mutant.now_high_q) &&
      (u_gold.now_borrow_q == u_mutant.now_borrow_q) && (u_gold.tc_low_q == u_mutant.tc_low_q) &&
      (u_gold.tc_high_q == u_mutant.tc_high_q) && (u_gold.tc_borrow_q == u_mutant.tc_borrow_q) &&
      (u_gold.next_low_q == u_mutant.next_low_q) &&
      (u_gold.next_carry_q == u_mutant.next_carry_q) &&
      (u_gold.start_high_q == u_mutant.start_high_q) && (u_gold.live_q == u_mutant.live_q) &&
      (u_gold.tc_off_q == u_mutant.tc_off_q) && (u_gold.next_start_q == u_mutant.next_start_q) &&
      (u_gold.end_q == u_mutant.end_q) && (u_gold.time_low_q == u_mutant.time_low_q) &&
      (u_gold.time_carry_q == u_mutant.time_carry_q) && (u_gold.time_q == u_mutant.time_q) &&
      (u_gold.last_q == u_mutant.last_q) && (u_gold.f_wrap_q == u_mutant.f_wrap_q) &&
      (u_gold.f_end_tc_q == u_mutant.f_end_tc_q) && (u_gold.f_cycle_tc_q == u_mutant.f_cycle_tc_q) &&
      (u_gold.f_last_boundary_q == u_mutant.f_last_boundary_q) &&
      (u_gold.f_stretch_q == u_mutant.f_stretch_q) &&
      (u_gold.f_end_past_q == u_mutant.f_end_past_q) &&
      (u_gold.f_cycle_past_q == u_mutant.f_cycle_past_q) &&
      (u_gold.f_tc_past_q == u_mutant.f_tc_past_q);
  assign same_control = (u_gold.state_q == u_mutant.state_q) && (u_gold.pos_q == u_mutant.pos_q) &&
      (u_gold.emit_q == u_mutant.emit_q) && (u_gold.rd_valid_q == u_mutant.rd_valid_q) &&
      (u_gold.spec_req_q == u_mutant.spec_req_q);
  assign same_flag = (u_gold.spec_ok_q == u_mutant.spec_ok_q) || (u_gold.state_q == '0);

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
      assume (same_data);
    end
    if (started_q && rst_n) begin
      // outputs equal
      assert (rd_req[0] == rd_req[1]);
      assert (ev_valid[0] == ev_valid[1]);
      assert (busy[0] == busy[1]);
      if (rd_req[0]) begin
        assert (rd_addr[0] == rd_addr[1]);
      end
      if (ev_valid[0]) begin
        assert (ev[0] == ev[1]);
      end
    end
    // state equal, in reset as well, which makes the proof inductive
    if (started_q) begin
      assert (same_data && same_control && same_flag);
    end
  end

endmodule
