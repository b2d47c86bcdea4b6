// =============================================================================
// sdr_gcl_seek.sv : entry in force after a realignment
// =============================================================================

module sdr_gcl_seek
  import sdr_pkg::*;
  import sdr_gcl_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [SDR_TIME_W-1:0] sched_i,
    // cycle in force and the oper list
    input  logic                  start_i,
    input  logic                  abort_i,
    input  logic [SDR_TIME_W-1:0] cycle_start_i,
    input  logic [ GCL_LEN_W-1:0] len_i,
    input  logic [          31:0] cycle_i,
    // list RAM reads of the oper bank, data the cycle after a grant
    output logic                  rd_req_o,
    output logic [ GCL_IDX_W-1:0] rd_idx_o,
    input  logic                  rd_gnt_i,
    // the gates of an entry play no part in the seek
    /* verilator lint_off UNUSEDSIGNAL */
    input  gcl_entry_t            rd_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // entry found, its offset in the cycle and the last hold or release op
    // met before it
    output logic                  done_o,
    output logic [ GCL_IDX_W-1:0] idx_o,
    output logic [ GCL_OFF_W-1:0] off_o,
    output logic                  hold_seen_o,
    output logic                  hold_set_o
);

  // ===========================================================================
  // Phase of now in the cycle
  // ===========================================================================

  // The phase is two cycles old, so it can only stop the seek early, and the
  // walkers then pass the last entries themselves.

  logic [SDR_TIME_W-1:0] cycle_start_q;
  logic [31:0] phase_low_q;
  logic phase_borrow_q;
  logic [32:0] phase_high_q;
  logic [GCL_OFF_W-1:0] phase_q;

  always_ff @(posedge clk) begin
    if (start_i) begin
      cycle_start_q <= cycle_start_i;
    end
    {phase_borrow_q, phase_low_q} <= {1'b0, sched_i[31:0]} - {1'b0, cycle_start_q[31:0]};
    phase_high_q <= {1'b0, sched_i[63:32]} - {1'b0, cycle_start_q[63:32]};
    phase_q <= gcl_clip_diff({phase_high_q[32], phase_high_q} - 34'(phase_borrow_q), phase_low_q);
  end

  // ===========================================================================
  // Read, sum, check
  // ===========================================================================

  logic [2:0] setup_q;
  logic run_q;
  logic [GCL_IDX_W-1:0] rd_idx_q;
  logic rd_fire;
  logic rd_last_q;

  logic pend_q;
  logic data_valid_q;
  logic [31:0] data_interval_q;
  logic [1:0] data_op_q;
  logic [GCL_IDX_W-1:0] pend_idx_q;
  logic [GCL_IDX_W-1:0] data_idx_q;

  // entry being summed: its start offset, then its end
  logic [GCL_OFF_W-1:0] off_q;
  logic sum_valid_q;
  logic [GCL_IDX_W-1:0] sum_idx_q;
  logic [GCL_OFF_W-1:0] sum_off_q;
  logic [GCL_OFF_W-1:0] end_q;
  logic [1:0] sum_op_q;

  logic stop;
  logic done_q;

  assign rd_req_o = run_q && (setup_q == '0) && !rd_last_q;
  assign rd_idx_o = rd_idx_q;
  assign rd_fire = rd_req_o && rd_gnt_i;

  // the entry checked is in force when it ends after the phase, reaches the
  // cycle end or is the last one
  assign stop = sum_valid_q && ((GCL_LEN_W'(sum_idx_q) == len_i - 1'b1) ||
                                !gcl_le(end_q, phase_q) ||
                                !gcl_le(end_q, GCL_OFF_W'(cycle_i) - 1'b1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q <= '0;
      run_q <= 1'b0;
      rd_idx_q <= '0;
      rd_last_q <= 1'b0;
      pend_q <= 1'b0;
      data_valid_q <= 1'b0;
      sum_valid_q <= 1'b0;
      off_q <= '0;
      done_q <= 1'b0;
      hold_seen_o <= 1'b0;
      hold_set_o <= 1'b0;
    end else begin
      done_q <= 1'b0;
      setup_q <= {setup_q[1:0], 1'b0};
      pend_q <= rd_fire;
      data_valid_q <= pend_q;
      sum_valid_q <= data_valid_q;

      if (rd_fire) begin
        rd_idx_q  <= rd_idx_q + 1'b1;
        rd_last_q <= (GCL_LEN_W'(rd_idx_q) == len_i - 1'b1);
      end

      // running sum of the intervals
      if (data_valid_q) begin
        off_q <= off_q + GCL_OFF_W'(data_interval_q);
      end

      // ops of the entries passed
      if (sum_valid_q && !stop && (sum_op_q != GCL_OP_SET)) begin
        hold_seen_o <= 1'b1;
        hold_set_o  <= (sum_op_q == GCL_OP_HOLD);
      end

      if (stop) begin
        run_q <= 1'b0;
        pend_q <= 1'b0;
        data_valid_q <= 1'b0;
        sum_valid_q <= 1'b0;
        done_q <= 1'b1;
      end

      // the phase of the new cycle start takes three cycles
      if (start_i) begin
        setup_q <= 3'b001;
        run_q <= 1'b1;
        rd_idx_q <= '0;
        rd_last_q <= 1'b0;
        off_q <= '0;
        pend_q <= 1'b0;
        data_valid_q <= 1'b0;
        sum_valid_q <= 1'b0;
        done_q <= 1'b0;
        hold_seen_o <= 1'b0;
      end else if (abort_i) begin
        run_q <= 1'b0;
        pend_q <= 1'b0;
        data_valid_q <= 1'b0;
        sum_valid_q <= 1'b0;
        done_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    pend_idx_q <= rd_idx_q;
    data_interval_q <= rd_data_i.interval;
    data_op_q <= rd_data_i.op;
    data_idx_q <= pend_idx_q;

    sum_idx_q <= data_idx_q;
    sum_off_q <= off_q;
    end_q <= off_q + GCL_OFF_W'(data_interval_q);
    sum_op_q <= data_op_q;

    if (stop) begin
      idx_o <= sum_idx_q;
      off_o <= sum_off_q;
    end
  end

  assign done_o = done_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_read_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_o |-> (GCL_LEN_W'(rd_idx_o) < len_i))
  else $error("sdr_gcl_seek: read past the list length");

  a_known_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rd_req_o && rd_gnt_i))
  else $error("sdr_gcl_seek: unknown read grant");
`endif

endmodule
