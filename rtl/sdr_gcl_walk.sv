// =============================================================================
// sdr_gcl_walk.sv : list walker, one entry per three or four cycles
// =============================================================================

module sdr_gcl_walk
  import sdr_pkg::*;
  import sdr_gcl_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic        [SDR_TIME_W-1:0] sched_i,
    // parameters by RAM bank, the oper bank and the change time
    input  gcl_params_t [           1:0] params_i,
    input  logic                         oper_bank_i,
    input  logic                         change_i,
    input  logic        [SDR_TIME_W-1:0] change_time_i,
    // restart at a place; emit_i = 0 steps past it without an event
    input  logic                         restart_i,
    input  gcl_pos_t                     restart_pos_i,
    input  logic                         restart_emit_i,
    input  logic                         stop_i,
    // list RAM, data valid the cycle after a grant
    output logic                         rd_req_o,
    output logic        [GCL_ADDR_W-1:0] rd_addr_o,
    input  logic                         rd_gnt_i,
    input  gcl_entry_t                   rd_data_i,
    // entry starts, in time order
    output logic                         ev_valid_o,
    output gcl_event_t                   ev_o,
    input  logic                         ev_ready_i,
    output logic                         busy_o
);

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_PARK,
    WALK_READ,
    WALK_DATA,
    WALK_FLAGS,
    WALK_NEXT
  } walk_state_e;

  walk_state_e                 state_q;
  gcl_pos_t                    pos_q;
  logic                        emit_q;
  gcl_entry_t                  entry_q;
  logic                        rd_valid_q;
  logic                        spec_req_q;
  logic                        spec_ok_q;
  gcl_entry_t                  spec_q;

  logic                        spec_have;
  gcl_entry_t                  spec_data;
  // the walker reads the list fields, and leaves the base time and the hold
  // advances to the engine
  /* verilator lint_off UNUSEDSIGNAL */
  gcl_params_t                 params;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        change;
  logic        [GCL_OFF_W-1:0] cycle_off;
  gcl_entry_t                  entry;

  assign params    = params_i[pos_q.bank];
  assign change    = change_i && (pos_q.bank == oper_bank_i);
  assign cycle_off = GCL_OFF_W'(params.cycle);
  assign entry     = rd_valid_q ? rd_data_i : entry_q;
  assign spec_have = spec_ok_q || spec_req_q;
  assign spec_data = spec_req_q ? rd_data_i : spec_q;

  // ===========================================================================
  // Times derived from the cycle start
  // ===========================================================================

  // Each 64-bit sum is formed in two registered halves. The walker leaves a
  // new cycle start two cycles before it reads these, so they are current.

  logic [          31:0] now_low_q;
  logic [          31:0] now_high_q;
  logic                  now_borrow_q;
  logic [          31:0] tc_low_q;
  logic [          31:0] tc_high_q;
  logic                  tc_borrow_q;
  logic [          31:0] next_low_q;
  logic                  next_carry_q;
  logic [          31:0] start_high_q;

  logic [ GCL_OFF_W-1:0] live_q;
  logic [ GCL_OFF_W-1:0] tc_off_q;
  logic [SDR_TIME_W-1:0] next_start_q;

  always_ff @(posedge clk) begin
    {now_borrow_q, now_low_q} <= {1'b0, sched_i[31:0]} - {1'b0, pos_q.start[31:0]};
    {tc_borrow_q, tc_low_q} <= {1'b0, change_time_i[31:0]} - {1'b0, pos_q.start[31:0]};
    {next_carry_q, next_low_q} <= {1'b0, pos_q.start[31:0]} + {1'b0, params.cycle};
    now_high_q <= sched_i[63:32];
    tc_high_q <= change_time_i[63:32];
    start_high_q <= pos_q.start[63:32];

    live_q <= gcl_clip_diff(gcl_high_diff(now_high_q, start_high_q, now_borrow_q), now_low_q);
    tc_off_q <= gcl_clip_diff(gcl_high_diff(tc_high_q, start_high_q, tc_borrow_q), tc_low_q);
    next_start_q <= {start_high_q + 32'(next_carry_q), next_low_q};
  end

  // ===========================================================================
  // Step arithmetic
  // ===========================================================================

  logic [GCL_OFF_W-1:0] end_q;
  logic [31:0] time_low_q;
  logic time_carry_q;
  logic [SDR_TIME_W-1:0] time_q;
  logic last_q;

  // flags of the step, from registered operands
  logic f_wrap_q;
  logic f_end_tc_q;
  logic f_cycle_tc_q;
  logic f_last_boundary_q;
  logic f_stretch_q;
  logic f_end_past_q;
  logic f_cycle_past_q;
  logic f_tc_past_q;

  always_ff @(posedge clk) begin
    if (state_q == WALK_DATA) begin
      end_q <= pos_q.off + GCL_OFF_W'(entry.interval);
      {time_carry_q, time_low_q} <= {1'b0, pos_q.start[31:0]} + {1'b0, pos_q.off[31:0]};
      last_q <= (GCL_LEN_W'(pos_q.idx) == params.len - 1'b1);
    end

    if (state_q == WALK_FLAGS) begin
      time_q <= {
        pos_q.start[63:32] + 32'(pos_q.off[GCL_OFF_W-1:32]) + 32'(time_carry_q), time_low_q
      };
      f_wrap_q <= last_q || !gcl_le(end_q, cycle_off - 1'b1);
      f_end_tc_q <= gcl_le(tc_off_q, end_q);
      f_cycle_tc_q <= gcl_le(tc_off_q, cycle_off);
      f_last_boundary_q <= !gcl_le({cycle_off[GCL_OFF_W-2:0], 1'b0}, tc_off_q);
      f_stretch_q <= !gcl_le(GCL_OFF_W'(params.ext) + cycle_off, tc_off_q);
      f_end_past_q <= gcl_le(end_q, live_q);
      f_cycle_past_q <= gcl_le(cycle_off, live_q);
      f_tc_past_q <= gcl_le(tc_off_q, live_q);
    end
  end

  // ===========================================================================
  // Next place
  // ===========================================================================

  gcl_pos_t next_pos;
  logic next_past;
  logic next_plain;

  always_comb begin
    next_pos = pos_q;
    next_pos.wrap = 1'b0;
    next_pos.takeover = 1'b0;
    next_plain = 1'b0;
    if (!f_wrap_q && !(change && f_end_tc_q)) begin
      next_pos.idx = pos_q.idx + 1'b1;
      next_pos.off = end_q;
      next_past = f_end_past_q;
      next_plain = 1'b1;
    end else if (f_wrap_q && !(change && (f_cycle_tc_q || (f_last_boundary_q && f_stretch_q))))
        begin
      next_pos.idx = '0;
      next_pos.start = next_start_q;
      next_pos.off = '0;
      next_pos.wrap = 1'b1;
      next_past = f_cycle_past_q;
    end else begin
      // cut at, or stretched to, the change time
      next_pos.bank = !oper_bank_i;
      next_pos.idx = '0;
      next_pos.start = change_time_i;
      next_pos.off = '0;
      next_pos.takeover = 1'b1;
      next_past = f_tc_past_q;
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic disabled;
  logic emit;
  logic skip;
  gcl_pos_t takeover_pos;

  assign disabled = !params.enable || (params.len == '0);
  // the takeover entry is never skipped, because its event starts the takeover
  assign skip = !emit_q || (next_past && !pos_q.takeover);
  assign emit = (state_q == WALK_NEXT) && !skip;

  always_comb begin
    takeover_pos = '0;
    takeover_pos.bank = !oper_bank_i;
    takeover_pos.start = change_time_i;
    takeover_pos.takeover = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= WALK_IDLE;
      pos_q      <= '0;
      emit_q     <= 1'b0;
      rd_valid_q <= 1'b0;
      spec_req_q <= 1'b0;
      spec_ok_q  <= 1'b0;
    end else begin
      rd_valid_q <= rd_req_o && rd_gnt_i && (state_q == WALK_READ);
      spec_req_q <= rd_req_o && rd_gnt_i && (state_q == WALK_FLAGS);
      if (spec_req_q) begin
        spec_ok_q <= 1'b1;
      end

      if (stop_i) begin
        state_q    <= WALK_IDLE;
        rd_valid_q <= 1'b0;
        spec_req_q <= 1'b0;
      end else if (restart_i) begin
        state_q    <= WALK_READ;
        pos_q      <= restart_pos_i;
        emit_q     <= restart_emit_i;
        rd_valid_q <= 1'b0;
        spec_req_q <= 1'b0;
        spec_ok_q  <= 1'b0;
      end else begin
        unique case (state_q)
          WALK_READ: begin
            spec_ok_q <= 1'b0;
            if (disabled) begin
              state_q <= WALK_PARK;
            end else if (rd_gnt_i) begin
              state_q <= WALK_DATA;
            end
          end

          WALK_DATA: begin
            state_q <= WALK_FLAGS;
          end

          WALK_FLAGS: begin
            state_q <= WALK_NEXT;
          end

          WALK_NEXT: begin
            if (skip || ev_ready_i) begin
              pos_q     <= next_pos;
              emit_q    <= 1'b1;
              spec_ok_q <= 1'b0;
              // a plain step with its entry read ahead skips the read
              if (next_plain && spec_have) begin
                state_q <= WALK_DATA;
              end else begin
                state_q <= WALK_READ;
              end
            end
          end

          // A disabled list gives one event, its takeover, and then waits
          // for a change that replaces it.
          WALK_PARK: begin
            if (!disabled) begin
              state_q <= WALK_READ;
            end else if (emit_q && pos_q.takeover) begin
              if (ev_ready_i) begin
                emit_q <= 1'b0;
              end
            end else if (change) begin
              pos_q  <= takeover_pos;
              emit_q <= 1'b1;
            end
          end

          default: begin
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid_q) begin
      entry_q <= rd_data_i;
    end
    if (spec_req_q) begin
      spec_q <= rd_data_i;
    end
    if (state_q == WALK_NEXT && next_plain && spec_have && (skip || ev_ready_i)) begin
      entry_q <= spec_data;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  logic park_emit;

  assign park_emit = (state_q == WALK_PARK) && disabled && emit_q && pos_q.takeover;

  always_comb begin
    rd_req_o  = 1'b0;
    rd_addr_o = {pos_q.bank, pos_q.idx};
    if (state_q == WALK_READ && !disabled) begin
      rd_req_o = 1'b1;
    end else if (state_q == WALK_FLAGS && !last_q) begin
      rd_req_o  = 1'b1;
      rd_addr_o = {pos_q.bank, pos_q.idx + 1'b1};
    end
  end

  // the payload follows the state alone, so the bank multiplexers that decide
  // a park event stay off the event time
  logic parked;

  assign parked = (state_q == WALK_PARK);

  always_comb begin
    ev_valid_o = emit || park_emit;
    ev_o.at    = parked ? pos_q.start : time_q;
    ev_o.gates = parked ? params.gates : entry.gates;
    ev_o.op    = parked ? GCL_OP_SET : entry.op;
    ev_o.pos   = pos_q;
  end

  assign busy_o = (state_q != WALK_IDLE) && (state_q != WALK_PARK);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_event_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop_i || restart_i)
      ev_valid_o && !ev_ready_i |=> ev_valid_o && $stable(
      ev_o.at
  ))
  else $error("sdr_gcl_walk: event changed while waiting");

  a_interval_min :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == WALK_DATA) && !disabled |-> (entry.interval >= GCL_MIN_INTERVAL))
  else $error("sdr_gcl_walk: entry interval below the minimum");
`endif

endmodule
