// =============================================================================
// sdr_gcl_port.sv : gate engine of one MAC port
// =============================================================================

module sdr_gcl_port
  import sdr_pkg::*;
  import sdr_gcl_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic          [SDR_TIME_W-1:0] sched_i,
    input  logic                           step_i,
    // schedule time plus the config-change lead, a few cycles old
    input  logic          [SDR_TIME_W-1:0] sched_lead_i,
    input  logic          [          31:0] limit_i,
    // commit: latch, and done with its reference time
    input  logic                           latch_i,
    input  logic                           done_i,
    input  logic          [SDR_TIME_W-1:0] done_ref_i,
    input  logic                           host_fence_i,
    // register access, one at a time, answered by host_done_o
    input  logic                           host_valid_i,
    input  logic                           host_write_i,
    input  logic          [          13:0] host_off_i,
    input  logic          [          31:0] host_wdata_i,
    input  logic          [          31:0] host_interval_i,
    output logic                           host_done_o,
    output sdr_ureg_rsp_t                  host_rsp_o,
    output logic                           pending_o,
    // status
    output logic                           bad_bank_o,
    output logic                           realign_o,
    output logic                           gate_change_o,
    output sdr_gate_t                      gate_o
);

  localparam int unsigned NCLS = SDR_NUM_CLASSES;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  typedef enum logic [2:0] {
    CHG_NONE,
    CHG_LATCHED,
    CHG_COMPUTE,
    CHG_KNOWN,
    CHG_REFILL
  } chg_state_e;

  typedef enum logic [2:0] {
    CC_IDLE,
    CC_CHANGE,
    CC_POSITION,
    CC_START_LOW,
    CC_START_HIGH
  } cc_use_e;

  typedef enum logic [1:0] {
    CUT_IDLE,
    CUT_LOW,
    CUT_HIGH,
    CUT_APPLY
  } cut_state_e;

  gcl_params_t admin_q;
  gcl_params_t oper_q;
  logic oper_bank_q;
  logic written_q;
  logic pending_q;
  chg_state_e chg_q;
  logic [SDR_TIME_W-1:0] tc_q;
  logic cap_valid_q;
  logic [SDR_TIME_W-1:0] cap_q;
  logic walk_change_q;

  gcl_params_t [1:0] params;

  always_comb begin
    params[0] = oper_bank_q ? admin_q : oper_q;
    params[1] = oper_bank_q ? oper_q : admin_q;
  end

  // walkers: 0 gate, 1 hold
  localparam int unsigned NWALK = 2;
  localparam int unsigned W_GATE = 0;
  localparam int unsigned W_HOLD = 1;

  logic [NWALK-1:0] walk_restart;
  gcl_pos_t [NWALK-1:0] walk_pos;
  logic [NWALK-1:0] walk_emit;
  logic [NWALK-1:0] walk_stop;
  logic [NWALK-1:0] walk_rd_req;
  logic [NWALK-1:0][GCL_ADDR_W-1:0] walk_rd_addr;
  logic [NWALK-1:0] walk_rd_gnt;
  logic [NWALK-1:0] walk_ev_valid;
  gcl_event_t [NWALK-1:0] walk_ev;
  logic [NWALK-1:0] walk_ev_ready;
  logic [NWALK-1:0] walk_busy;

  // list RAM
  logic ram_req;
  logic ram_we;
  logic [GCL_ADDR_W-1:0] ram_addr;
  gcl_entry_t ram_wdata;
  gcl_entry_t ram_rdata;

  // seek reads
  logic seek_rd_req;
  logic [GCL_IDX_W-1:0] seek_rd_idx;
  logic seek_rd_gnt;

  // close search reads
  logic search_rd_req;
  logic [GCL_IDX_W-1:0] search_rd_idx;
  logic search_rd_gnt;

  // host and refill RAM requests
  logic host_rd_req;
  logic host_wr_req;
  logic [GCL_ADDR_W-1:0] host_addr;
  gcl_entry_t host_entry;
  logic host_gnt;
  logic copy_rd_req;
  logic copy_wr_req;
  logic copy_gnt;
  logic [GCL_IDX_W-1:0] copy_idx_q;
  gcl_entry_t copy_data_q;
  logic copy_first_q;
  logic clear_bank_q;

  typedef enum logic [1:0] {
    COPY_IDLE,
    COPY_READ,
    COPY_WRITE,
    COPY_CLEAR
  } copy_state_e;

  copy_state_e copy_q;

  // gate state
  logic realign_q;
  logic [NCLS-1:0] gates_q;
  logic [NCLS-1:0] gates_prev_q;
  gcl_pos_t current_q;
  logic [SDR_TIME_W-1:0] current_at_q;
  // entry in force this cycle, including an event that fires now
  gcl_pos_t current;
  logic hold_level_q;
  logic hold_out_q;
  logic hold_fire;
  logic hold_now;

  // ===========================================================================
  // List RAM and its port
  // ===========================================================================

  // Priority: gate walker, hold walker, host, seek, refill, search. Walkers
  // read about once per list entry and stop while the seek runs, so the
  // refill keeps most cycles and the search takes what is left.

  logic [5:0] ram_gnt;

  always_comb begin
    ram_gnt = '0;
    if (walk_rd_req[W_GATE]) begin
      ram_gnt[0] = 1'b1;
    end else if (walk_rd_req[W_HOLD]) begin
      ram_gnt[1] = 1'b1;
    end else if (host_rd_req || host_wr_req) begin
      ram_gnt[2] = 1'b1;
    end else if (copy_rd_req || copy_wr_req) begin
      ram_gnt[3] = 1'b1;
    end else if (search_rd_req) begin
      ram_gnt[4] = 1'b1;
    end
    if (seek_rd_req && !(|ram_gnt[2:0])) begin
      ram_gnt[5:3] = 3'b100;
    end
  end

  assign walk_rd_gnt[W_GATE] = ram_gnt[0];
  assign walk_rd_gnt[W_HOLD] = ram_gnt[1];
  assign search_rd_gnt = ram_gnt[4];
  assign seek_rd_gnt = ram_gnt[5];
  assign host_gnt = ram_gnt[2];
  assign copy_gnt = ram_gnt[3];

  always_comb begin
    ram_req = |ram_gnt;
    ram_we = 1'b0;
    ram_addr = walk_rd_addr[W_GATE];
    ram_wdata = host_entry;
    unique case (1'b1)
      ram_gnt[1]: ram_addr = walk_rd_addr[W_HOLD];
      ram_gnt[2]: begin
        ram_addr = host_addr;
        ram_we   = host_wr_req;
      end
      ram_gnt[3]: begin
        ram_we = copy_wr_req;
        ram_addr = copy_wr_req ? {!oper_bank_q, copy_idx_q} : {oper_bank_q, copy_idx_q};
        ram_wdata = copy_first_q ? ram_rdata : copy_data_q;
        if (copy_q == COPY_CLEAR) begin
          ram_addr  = {clear_bank_q, copy_idx_q};
          ram_wdata = '0;
        end
      end
      ram_gnt[4]: ram_addr = {oper_bank_q, search_rd_idx};
      ram_gnt[5]: ram_addr = {oper_bank_q, seek_rd_idx};
      default: begin
      end
    endcase
  end

  sdr_ram_sp #(
      .WIDTH($bits(gcl_entry_t)),
      .DEPTH(GCL_DEPTH)
  ) u_list (
      .clk    (clk),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Walkers
  // ===========================================================================

  for (genvar w = 0; w < NWALK; w++) begin : g_walk
    sdr_gcl_walk u_walk (
        .clk           (clk),
        .rst_n         (rst_n),
        .sched_i       (sched_i),
        .params_i      (params),
        .oper_bank_i   (oper_bank_q),
        .change_i      (walk_change_q),
        .change_time_i (tc_q),
        .restart_i     (walk_restart[w]),
        .restart_pos_i (walk_pos[w]),
        .restart_emit_i(walk_emit[w]),
        .stop_i        (walk_stop[w]),
        .rd_req_o      (walk_rd_req[w]),
        .rd_addr_o     (walk_rd_addr[w]),
        .rd_gnt_i      (walk_rd_gnt[w]),
        .rd_data_i     (ram_rdata),
        .ev_valid_o    (walk_ev_valid[w]),
        .ev_o          (walk_ev[w]),
        .ev_ready_i    (walk_ev_ready[w]),
        .busy_o        (walk_busy[w])
    );
  end

  // ===========================================================================
  // Gate event queue
  // ===========================================================================

  // Two slots in a ring, each with its own compare, so two events a few ns
  // apart (an entry cut short at a cycle end or change time) both land on
  // their exact cycle.

  gcl_event_t [1:0] slot_q;
  logic [1:0] slot_valid_q;
  logic head_q;
  logic [1:0] slot_load;
  logic [1:0] slot_due;
  logic [1:0] slot_known;
  logic fire_first;
  logic fire_second;
  logic [NCLS-1:0] fired_gates;
  gcl_pos_t fired_pos;
  logic [SDR_TIME_W-1:0] fired_at;
  logic takeover_fire;
  logic cut_busy;

  for (genvar s = 0; s < 2; s++) begin : g_slot
    sdr_gcl_due u_due (
        .clk    (clk),
        .rst_n  (rst_n),
        .sched_i(sched_i),
        .valid_i(slot_valid_q[s]),
        .load_i (slot_load[s]),
        .at_i   (slot_q[s].at),
        .known_o(slot_known[s]),
        .due_o  (slot_due[s])
    );
  end

  assign fire_first = slot_valid_q[head_q] && slot_due[head_q] && !step_i;
  assign fire_second = fire_first && slot_valid_q[!head_q] && slot_due[!head_q];
  assign fired_gates = fire_second ? slot_q[!head_q].gates : slot_q[head_q].gates;
  assign fired_pos = fire_second ? slot_q[!head_q].pos : slot_q[head_q].pos;
  assign fired_at = fire_second ? slot_q[!head_q].at : slot_q[head_q].at;
  assign current = fire_first ? fired_pos : current_q;
  assign takeover_fire = fire_first && (slot_q[head_q].pos.takeover ||
                                        (fire_second && slot_q[!head_q].pos.takeover));

  // the tail slot takes a new event when it was free at the start of the cycle
  logic tail;

  assign tail = slot_valid_q[head_q] ? !head_q : head_q;
  assign walk_ev_ready[W_GATE] = !slot_valid_q[tail] && !cut_busy;
  assign slot_load[0] = walk_ev_valid[W_GATE] && walk_ev_ready[W_GATE] && !tail;
  assign slot_load[1] = walk_ev_valid[W_GATE] && walk_ev_ready[W_GATE] && tail;

  // ===========================================================================
  // Truncation at a known change time or a cancel
  // ===========================================================================

  // When the change time becomes known, queued events at or after it, and a
  // cycle start that the extension stretches over, are dropped, and the gate
  // walker resumes behind the last event kept. A cancel drops the events of
  // the new list.

  cut_state_e cut_q;
  logic cut_want_q;
  logic cut_cancel_q;
  logic [1:0][31:0] cut_low_q;
  logic [1:0] cut_borrow_q;
  logic [1:0] cut_drop_q;
  logic [1:0][GCL_OFF_W-1:0] cut_gap;

  assign cut_busy = (cut_q != CUT_IDLE);

  for (genvar s = 0; s < 2; s++) begin : g_cut
    assign cut_gap[s] = gcl_clip(
        tc_q[63:32] - slot_q[s].at[63:32] - 32'(cut_borrow_q[s]), cut_low_q[s]
    );
  end

  logic [1:0] kept;
  logic keep_head;
  logic keep_tail;
  gcl_pos_t resume_pos;

  always_comb begin
    keep_head     = slot_valid_q[head_q] && !cut_drop_q[head_q];
    keep_tail     = keep_head && slot_valid_q[!head_q] && !cut_drop_q[!head_q];
    kept          = '0;
    kept[head_q]  = keep_head;
    kept[!head_q] = keep_tail;
    resume_pos    = keep_tail ? slot_q[!head_q].pos : keep_head ? slot_q[head_q].pos : current;
  end

  // ===========================================================================
  // Hold events
  // ===========================================================================

  logic hold_valid_q;
  logic hold_load;
  logic hold_due;
  logic hold_known;
  logic hold_set_q;
  logic [SDR_TIME_W-1:0] hold_at_q;
  logic hold_calc_q;
  logic [31:0] hold_low_q;
  logic hold_borrow_q;
  logic [31:0] hold_high_q;
  logic hold_op_q;
  logic hold_skip_q;
  logic hold_first_q;
  logic [31:0] hold_adv;

  sdr_gcl_due u_hold_due (
      .clk    (clk),
      .rst_n  (rst_n),
      .sched_i(sched_i),
      .valid_i(hold_valid_q),
      .load_i (hold_load),
      .at_i   (hold_at_q),
      .known_o(hold_known),
      .due_o  (hold_due)
  );

  assign hold_adv = (walk_ev[W_HOLD].op == GCL_OP_HOLD) ? params[walk_ev[W_HOLD].pos.bank].hold_adv :
      params[walk_ev[W_HOLD].pos.bank].release_adv;
  // The hold walker runs at most HOLD_AHEAD_NS ahead, which covers the
  // largest advance, so it never laps a list without hold entries.
  localparam int unsigned HOLD_AHEAD_NS = 8192;

  logic pace_valid_q;
  logic pace_stable;
  logic pace_due;
  logic pace_known;

  assign pace_stable = walk_ev_valid[W_HOLD] && pace_valid_q;

  sdr_gcl_due #(
      .LEAD_NS(HOLD_AHEAD_NS)
  ) u_pace (
      .clk    (clk),
      .rst_n  (rst_n),
      .sched_i(sched_i),
      .valid_i(pace_stable),
      .load_i (1'b0),
      .at_i   (walk_ev[W_HOLD].at),
      .known_o(pace_known),
      .due_o  (pace_due)
  );

  assign walk_ev_ready[W_HOLD] = !hold_valid_q && !hold_calc_q && pace_due;
  assign hold_load = hold_calc_q;

  // like the gates, the hold level changes in the cycle of its event
  assign hold_fire = hold_valid_q && hold_known && hold_due && !(hold_skip_q && hold_first_q);
  assign hold_now = (takeover_fire && !admin_q.enable) ? 1'b0 :
      hold_fire ? hold_set_q : hold_level_q;

  // ===========================================================================
  // Change time unit
  // ===========================================================================

  cc_use_e cc_use_q;
  logic cc_start;
  logic [SDR_SEC_W-1:0] cc_sec;
  logic [SDR_NS_W-1:0] cc_ns;
  logic [31:0] cc_cycle;
  logic [SDR_TIME_W-1:0] cc_ref;
  logic cc_done;
  logic [SDR_TIME_W-1:0] cc_change;
  logic [SDR_TIME_W-1:0] pos_ref_q;
  logic [1:0] step_delay_q;
  logic [SDR_TIME_W-1:0] step_ref_q;
  logic [31:0] start_low_q;
  logic start_same_q;

  sdr_gate_cc u_cc (
      .clk       (clk),
      .rst_n     (rst_n),
      .start_i   (cc_start),
      .base_sec_i(cc_sec),
      .base_ns_i (cc_ns),
      .cycle_i   (cc_cycle),
      .ref_i     (cc_ref),
      .busy_o    (),
      .done_o    (cc_done),
      .change_o  (cc_change)
  );

  // ===========================================================================
  // Host access
  // ===========================================================================

  typedef enum logic [1:0] {
    HOST_IDLE,
    HOST_RAM,
    HOST_DATA
  } host_state_e;

  host_state_e host_q;
  logic host_word_q;
  logic host_done_q;
  sdr_ureg_rsp_t host_rsp_q;
  logic [GCL_ADDR_W-1:0] host_addr_q;
  gcl_entry_t host_entry_q;
  logic host_we_q;
  logic [31:0] change_latch_q;

  logic reg_space;
  logic admin_list;
  logic oper_list;
  logic [5:0] reg_index;
  logic [GCL_IDX_W-1:0] list_idx;
  logic [31:0] status_word;
  logic cancel;

  assign reg_space = (host_off_i[13:8] == '0) && (host_off_i[1:0] == '0);
  assign admin_list = (host_off_i[13:11] == 3'b010);
  assign oper_list = (host_off_i[13:11] == 3'b100);
  assign reg_index = host_off_i[7:2];
  assign list_idx = host_off_i[10:3];

  assign status_word = {
    current_q.idx, 8'h00, gate_o.open, 4'h0, gate_o.hold, written_q, realign_q, pending_q
  };

  function automatic logic [31:0] params_word(input gcl_params_t p, input logic [3:0] index);
    unique case (index)
      4'd0: return {16'h0000, p.gates, 7'h00, p.enable};
      4'd1: return 32'(p.len);
      4'd2: return p.cycle;
      4'd3: return p.ext;
      4'd4: return 32'(p.base_ns);
      4'd5: return p.base_sec[31:0];
      4'd6: return 32'(p.base_sec[SDR_SEC_W-1:32]);
      4'd7: return p.hold_adv;
      4'd8: return p.release_adv;
      default: return '0;
    endcase
  endfunction

  // admin register write checks
  logic admin_reg;
  logic admin_bad;

  assign admin_reg = reg_space && (reg_index <= 6'd8);

  always_comb begin
    admin_bad = 1'b0;
    unique case (reg_index)
      6'd1: admin_bad = (host_wdata_i[GCL_LEN_W-1:0] > GCL_LEN_W'(2 ** GCL_IDX_W));
      6'd4: admin_bad = (host_wdata_i[SDR_NS_W-1:0] >= SDR_NS_W'(1_000_000_000));
      6'd7, 6'd8: admin_bad = (host_wdata_i > 32'(GCL_MAX_ADVANCE));
      default: admin_bad = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_q <= HOST_IDLE;
      host_done_q <= 1'b0;
      host_rsp_q <= '0;
      host_we_q <= 1'b0;
      change_latch_q <= '0;
    end else begin
      host_done_q <= 1'b0;
      unique case (host_q)
        HOST_IDLE: begin
          if (host_valid_i) begin
            host_rsp_q <= '0;
            host_rsp_q.err <= SDR_UREG_OK;
            if (admin_list || oper_list) begin
              if (host_write_i && oper_list) begin
                host_rsp_q.bad_write <= 1'b1;
                host_done_q <= 1'b1;
              end else if (host_write_i && pending_q) begin
                host_rsp_q.err <= SDR_UREG_LATCHED;
                host_done_q <= 1'b1;
              end else if (host_write_i && host_off_i[2]) begin
                // word 1 goes to the holding register of sdr_gcl
                if (host_wdata_i < 32'(GCL_MIN_INTERVAL)) begin
                  host_rsp_q.err <= SDR_UREG_BAD_VALUE;
                end
                host_done_q <= 1'b1;
              end else if (host_write_i && ((host_wdata_i[9:8] == 2'd3) ||
                                            (host_interval_i < 32'(GCL_MIN_INTERVAL)))) begin
                host_rsp_q.err <= SDR_UREG_BAD_VALUE;
                host_done_q <= 1'b1;
              end else begin
                host_q <= HOST_RAM;
                host_we_q <= host_write_i;
                host_word_q <= host_off_i[2];
                host_addr_q <= {oper_list ? oper_bank_q : !oper_bank_q, list_idx};
                host_entry_q <= '{
                    op: host_wdata_i[9:8],
                    gates: host_wdata_i[7:0],
                    interval: host_interval_i
                };
              end
            end else if (admin_reg) begin
              if (!host_write_i) begin
                host_rsp_q.rdata <= params_word(admin_q, reg_index[3:0]);
              end else if (pending_q) begin
                host_rsp_q.err <= SDR_UREG_LATCHED;
              end else if (admin_bad) begin
                host_rsp_q.err <= SDR_UREG_BAD_VALUE;
              end
              host_done_q <= 1'b1;
            end else if (reg_space && reg_index >= 6'h10 && reg_index <= 6'h18) begin
              host_rsp_q.rdata <= params_word(oper_q, reg_index[3:0]);
              host_rsp_q.bad_write <= host_write_i;
              host_done_q <= 1'b1;
            end else if (reg_space && reg_index == 6'h20) begin
              host_rsp_q.rdata <= status_word;
              host_rsp_q.bad_write <= host_write_i;
              host_done_q <= 1'b1;
            end else if (reg_space && reg_index == 6'h21) begin
              host_rsp_q.bad_write <= host_write_i;
              if (!host_write_i) begin
                host_rsp_q.rdata <= tc_q[31:0];
                host_rsp_q.latch <= 1'b1;
                host_rsp_q.rlatch <= tc_q[63:32];
                change_latch_q <= tc_q[63:32];
              end
              host_done_q <= 1'b1;
            end else if (reg_space && reg_index == 6'h22) begin
              host_rsp_q.rdata <= change_latch_q;
              host_rsp_q.bad_write <= host_write_i;
              host_done_q <= 1'b1;
            end else if (reg_space && reg_index == 6'h23) begin
              host_done_q <= 1'b1;
            end else begin
              host_rsp_q.err <= SDR_UREG_UNMAPPED;
              host_done_q <= 1'b1;
            end
          end
        end

        HOST_RAM: begin
          if (host_gnt) begin
            if (host_we_q) begin
              host_q <= HOST_IDLE;
              host_done_q <= 1'b1;
            end else begin
              host_q <= HOST_DATA;
            end
          end
        end

        default: begin
          host_rsp_q.rdata <= host_word_q ? ram_rdata.interval :
              {22'h0, ram_rdata.op, ram_rdata.gates};
          host_q <= HOST_IDLE;
          host_done_q <= 1'b1;
        end
      endcase
    end
  end

  // list accesses wait for the clear after reset, which ends long before
  // the core reports ready
  assign host_rd_req = (host_q == HOST_RAM) && !host_we_q && (copy_q != COPY_CLEAR);
  assign host_wr_req = (host_q == HOST_RAM) && host_we_q && (copy_q != COPY_CLEAR);
  assign host_addr = host_addr_q;
  assign host_entry = host_entry_q;
  assign host_done_o = host_done_q;
  assign host_rsp_o = host_rsp_q;
  assign pending_o = pending_q;

  assign cancel = host_valid_i && (host_q == HOST_IDLE) && host_write_i && reg_space &&
      (reg_index == 6'h23) && host_wdata_i[0];

  // ===========================================================================
  // Admin bank, commit and config change
  // ===========================================================================

  logic admin_we;
  logic list_we;

  assign admin_we = host_valid_i && (host_q == HOST_IDLE) && host_write_i && admin_reg &&
      !pending_q && !admin_bad;
  assign list_we = host_wr_req && host_gnt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_q   <= GCL_PARAMS_RESET;
      written_q <= 1'b0;
    end else begin
      if (admin_we) begin
        unique case (reg_index)
          6'd0: begin
            admin_q.enable <= host_wdata_i[0];
            admin_q.gates  <= host_wdata_i[15:8];
          end
          6'd1: admin_q.len <= host_wdata_i[GCL_LEN_W-1:0];
          6'd2: admin_q.cycle <= host_wdata_i;
          6'd3: admin_q.ext <= host_wdata_i;
          6'd4: admin_q.base_ns <= host_wdata_i[SDR_NS_W-1:0];
          6'd5: admin_q.base_sec[31:0] <= host_wdata_i;
          6'd6: admin_q.base_sec[SDR_SEC_W-1:32] <= host_wdata_i[15:0];
          6'd7: admin_q.hold_adv <= host_wdata_i;
          6'd8: admin_q.release_adv <= host_wdata_i;
          default: begin
          end
        endcase
      end

      if (admin_we || list_we) begin
        written_q <= 1'b1;
      end else if (latch_i || (host_fence_i && !pending_q)) begin
        written_q <= 1'b0;
      end
    end
  end

  assign bad_bank_o = written_q && admin_q.enable &&
      ((admin_q.len == '0) || (admin_q.cycle < 32'(GCL_MIN_CYCLE)));

  // change sequence
  logic recompute;
  logic realign_walk;
  logic change_known;
  logic copy_done;
  logic realign_cc_done;

  assign change_known = cc_done && (cc_use_q == CC_CHANGE) && (chg_q == CHG_COMPUTE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chg_q <= CHG_NONE;
      pending_q <= 1'b0;
      tc_q <= '0;
      cap_valid_q <= 1'b0;
      cap_q <= '0;
      oper_q <= GCL_PARAMS_RESET;
      oper_bank_q <= 1'b0;
    end else begin
      if (takeover_fire && (chg_q == CHG_KNOWN)) begin
        oper_q <= admin_q;
        oper_bank_q <= !oper_bank_q;
        chg_q <= CHG_REFILL;
        cap_valid_q <= 1'b0;
      end else if (cancel && (chg_q != CHG_REFILL) && (chg_q != CHG_NONE)) begin
        chg_q <= CHG_NONE;
        pending_q <= 1'b0;
        cap_valid_q <= 1'b0;
      end else begin
        unique case (chg_q)
          CHG_NONE: begin
            if (latch_i && written_q) begin
              chg_q <= CHG_LATCHED;
              pending_q <= 1'b1;
            end
          end
          CHG_LATCHED: begin
            if (done_i) begin
              chg_q <= CHG_COMPUTE;
              cap_valid_q <= 1'b1;
              cap_q <= done_ref_i;
            end
          end
          CHG_COMPUTE: begin
            if (change_known) begin
              chg_q <= CHG_KNOWN;
              tc_q  <= cc_change;
              cap_q <= cc_change;
            end
          end
          CHG_REFILL: begin
            if (copy_done) begin
              chg_q <= CHG_NONE;
              pending_q <= 1'b0;
            end
          end
          default: begin
          end
        endcase

        // a time step recomputes a pending change time from the new time
        if (recompute) begin
          chg_q <= CHG_COMPUTE;
          cap_q <= step_ref_q;
        end
      end
    end
  end

  // ===========================================================================
  // Change time unit sequencing
  // ===========================================================================

  // One unit serves the change time and, after a time step, the cycle start
  // in force. A change and a realignment meet only after a step, and the
  // position comes first, then the recomputed change time.

  logic want_change;

  assign want_change = (chg_q == CHG_LATCHED) && done_i;
  assign recompute   = realign_walk && (chg_q == CHG_KNOWN || chg_q == CHG_COMPUTE);

  always_comb begin
    cc_start = 1'b0;
    cc_sec = admin_q.base_sec;
    cc_ns = admin_q.base_ns;
    cc_cycle = admin_q.cycle;
    cc_ref = done_ref_i;
    if (step_i && oper_q.enable) begin
      cc_start = 1'b1;
      cc_sec = oper_q.base_sec;
      cc_ns = oper_q.base_ns;
      cc_cycle = oper_q.cycle;
      cc_ref = sched_i;
    end else if (want_change) begin
      cc_start = 1'b1;
    end else if (recompute) begin
      cc_start = 1'b1;
      cc_ref   = step_ref_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_use_q <= CC_IDLE;
      pos_ref_q <= '0;
      step_delay_q <= '0;
      step_ref_q <= '0;
    end else begin
      // the schedule time after the step plus the lead, for a pending change
      step_delay_q <= {step_delay_q[0], step_i};
      if (step_delay_q[1]) begin
        step_ref_q <= sched_lead_i;
      end

      if (step_i && oper_q.enable) begin
        cc_use_q  <= CC_POSITION;
        pos_ref_q <= sched_i;
      end else if (want_change) begin
        cc_use_q <= CC_CHANGE;
      end else if (recompute) begin
        cc_use_q <= CC_CHANGE;
      end else if (cc_done && cc_use_q == CC_POSITION) begin
        cc_use_q <= CC_START_LOW;
      end else if (cc_use_q == CC_START_LOW) begin
        cc_use_q <= CC_START_HIGH;
      end else if (cc_use_q == CC_START_HIGH) begin
        cc_use_q <= CC_IDLE;
      end else if (cc_done) begin
        cc_use_q <= CC_IDLE;
      end
    end
  end

  // The cycle in force starts at the boundary found, or one cycle earlier
  // when that boundary is still ahead of the reference.
  logic [SDR_TIME_W-1:0] boundary_q;
  logic [31:0] back_low_q;
  logic back_borrow_q;
  logic [SDR_TIME_W-1:0] cycle_start;

  always_ff @(posedge clk) begin
    if (cc_done && cc_use_q == CC_POSITION) begin
      boundary_q <= cc_change;
      start_low_q <= cc_change[31:0] ^ pos_ref_q[31:0];
      {back_borrow_q, back_low_q} <= {1'b0, cc_change[31:0]} - {1'b0, oper_q.cycle};
    end
    if (cc_use_q == CC_START_LOW) begin
      start_same_q <= (start_low_q == '0) && (boundary_q[63:32] == pos_ref_q[63:32]);
    end
  end

  assign cycle_start = start_same_q ? boundary_q :
      {boundary_q[63:32] - 32'(back_borrow_q), back_low_q};
  assign realign_cc_done = (cc_use_q == CC_START_HIGH);

  // ===========================================================================
  // Realignment, takeover and walker control
  // ===========================================================================

  logic realign_start;
  logic realign_end;
  logic realign_disabled_q;
  logic boot_q;
  logic search_restart;
  logic search_reset;
  logic [NCLS-1:0] opened;
  gcl_pos_t realign_pos;

  // After a step the seek finds the entry in force of the cycle in force,
  // one entry per cycle, and the walkers restart there.
  logic seek_done;
  logic [GCL_IDX_W-1:0] seek_idx;
  logic [GCL_OFF_W-1:0] seek_off;
  logic seek_hold_seen;
  logic seek_hold_set;
  logic [SDR_TIME_W-1:0] realign_start_q;

  sdr_gcl_seek u_seek (
      .clk          (clk),
      .rst_n        (rst_n),
      .sched_i      (sched_i),
      .start_i      (realign_cc_done),
      .abort_i      (step_i),
      .cycle_start_i(cycle_start),
      .len_i        (oper_q.len),
      .cycle_i      (oper_q.cycle),
      .rd_req_o     (seek_rd_req),
      .rd_idx_o     (seek_rd_idx),
      .rd_gnt_i     (seek_rd_gnt),
      .rd_data_i    (ram_rdata),
      .done_o       (seek_done),
      .idx_o        (seek_idx),
      .off_o        (seek_off),
      .hold_seen_o  (seek_hold_seen),
      .hold_set_o   (seek_hold_set)
  );

  always_ff @(posedge clk) begin
    if (realign_cc_done) begin
      realign_start_q <= cycle_start;
    end
  end

  always_comb begin
    realign_pos = '0;
    realign_pos.bank = oper_bank_q;
    realign_pos.idx = realign_disabled_q ? '0 : seek_idx;
    realign_pos.start = realign_start_q;
    realign_pos.off = realign_disabled_q ? '0 : seek_off;
  end

  assign realign_start = step_i;
  assign realign_walk = (seek_done && !step_i) || realign_disabled_q;
  assign opened = gates_q & ~gates_prev_q;

  // a realignment ends once the next gate event and the next hold event are
  // known to lie ahead, or the walkers have nothing more to give
  logic realign_walking_q;
  logic gate_settled;
  logic hold_settled;

  assign gate_settled = (slot_valid_q[head_q] && slot_known[head_q] && !slot_due[head_q]) ||
      (!slot_valid_q[head_q] && !walk_ev_valid[W_GATE] && !walk_busy[W_GATE]);
  assign hold_settled = (hold_valid_q && hold_known && !hold_due) ||
      (!hold_valid_q && !hold_calc_q && pace_known && !pace_due) ||
      (!hold_valid_q && !hold_calc_q && !walk_ev_valid[W_HOLD] && !walk_busy[W_HOLD]);
  assign realign_end = realign_walking_q && gate_settled && hold_settled && !realign_walk;

  always_comb begin
    walk_restart = '0;
    walk_stop = '0;
    walk_pos = {NWALK{current}};
    walk_emit = '1;

    // truncation restarts the gate walker behind the events kept
    if (cut_q == CUT_APPLY && !step_i) begin
      walk_restart[W_GATE] = 1'b1;
      walk_pos[W_GATE] = resume_pos;
      walk_emit[W_GATE] = 1'b0;
      walk_restart[W_HOLD] = 1'b1;
    end

    if (realign_start) begin
      walk_stop = '1;
    end else if (realign_walk || boot_q) begin
      walk_restart = '1;
      walk_pos = {NWALK{realign_pos}};
    end

  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_q <= CUT_IDLE;
      cut_want_q <= 1'b0;
      cut_cancel_q <= 1'b0;
      cut_drop_q <= '0;
      walk_change_q <= 1'b0;
    end else begin
      unique case (cut_q)
        CUT_IDLE: begin
          if (cut_want_q && !realign_q) begin
            cut_q <= CUT_LOW;
            cut_want_q <= 1'b0;
          end
        end
        CUT_LOW:  cut_q <= CUT_HIGH;
        CUT_HIGH: cut_q <= CUT_APPLY;
        default:  cut_q <= CUT_IDLE;
      endcase

      // a step abandons a truncation, and the change time is recomputed
      if (step_i) begin
        cut_q <= CUT_IDLE;
      end

      // drop at or after Tc, or a cycle start B_j with Tc - B_j below both
      // the cycle time and the extension
      if (cut_q == CUT_HIGH) begin
        for (int s = 0; s < 2; s++) begin
          if (cut_cancel_q) begin
            cut_drop_q[s] <= (slot_q[s].pos.bank != oper_bank_q);
          end else begin
            cut_drop_q[s] <= gcl_le(cut_gap[s], '0) ||
                ((slot_q[s].pos.bank == oper_bank_q) && slot_q[s].pos.wrap &&
                 !gcl_le(GCL_OFF_W'(oper_q.cycle), cut_gap[s]) &&
                 !gcl_le(GCL_OFF_W'(oper_q.ext), cut_gap[s]));
          end
        end
      end

      // a known change or a cancel waits for a realignment to end
      if (change_known || (cancel && chg_q == CHG_KNOWN)) begin
        cut_want_q   <= 1'b1;
        cut_cancel_q <= !change_known;
      end else if (cancel && chg_q != CHG_REFILL) begin
        cut_want_q <= 1'b0;
      end
      if (realign_start) begin
        cut_want_q <= 1'b0;
      end

      if (cut_q == CUT_APPLY) begin
        walk_change_q <= !cut_cancel_q;
      end
      if (takeover_fire || realign_start || (cancel && chg_q != CHG_REFILL)) begin
        walk_change_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      {cut_borrow_q[s], cut_low_q[s]} <= {1'b0, tc_q[31:0]} - {1'b0, slot_q[s].at[31:0]};
    end
  end

  // ===========================================================================
  // Gate state and hold level
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      head_q <= 1'b0;
      gates_q <= '1;
      gates_prev_q <= '1;
      current_q <= '0;
      current_at_q <= '0;
      realign_q <= 1'b0;
      realign_walking_q <= 1'b0;
      hold_level_q <= 1'b0;
      hold_out_q <= 1'b0;
      hold_valid_q <= 1'b0;
      hold_calc_q <= 1'b0;
      hold_skip_q <= 1'b0;
      hold_first_q <= 1'b0;
      pace_valid_q <= 1'b0;
      realign_disabled_q <= 1'b0;
      boot_q <= 1'b1;
    end else begin
      gates_prev_q <= gates_q;
      boot_q <= 1'b0;
      realign_disabled_q <= step_delay_q[1] && !oper_q.enable;

      // gate slots
      if (fire_first) begin
        gates_q <= fired_gates;
        current_q <= fired_pos;
        current_at_q <= fired_at;
        slot_valid_q[head_q] <= 1'b0;
        if (fire_second) begin
          slot_valid_q[!head_q] <= 1'b0;
        end else begin
          head_q <= !head_q;
        end
      end
      for (int s = 0; s < 2; s++) begin
        if (slot_load[s]) begin
          slot_valid_q[s] <= 1'b1;
        end
      end
      if (cut_q == CUT_APPLY) begin
        for (int s = 0; s < 2; s++) begin
          if (!kept[s] && !(fire_first && (s == int'(head_q)))) begin
            slot_valid_q[s] <= 1'b0;
          end
        end
      end

      // hold events
      pace_valid_q <= walk_ev_valid[W_HOLD] && !walk_ev_ready[W_HOLD] && !walk_restart[W_HOLD] &&
          !walk_stop[W_HOLD];
      hold_calc_q <= walk_ev_valid[W_HOLD] && walk_ev_ready[W_HOLD] &&
          (walk_ev[W_HOLD].op != GCL_OP_SET);
      if (hold_calc_q) begin
        hold_valid_q <= 1'b1;
        hold_first_q <= 1'b1;
      end
      if (hold_valid_q && hold_known) begin
        hold_first_q <= 1'b0;
        if (hold_due) begin
          hold_valid_q <= 1'b0;
          if (!(hold_skip_q && hold_first_q)) begin
            hold_level_q <= hold_set_q;
          end
        end else if (hold_first_q) begin
          hold_skip_q <= 1'b0;
        end
      end
      if (cut_q == CUT_APPLY) begin
        hold_valid_q <= 1'b0;
        hold_calc_q  <= 1'b0;
        hold_skip_q  <= 1'b1;
      end
      // the output holds its value through a realignment
      if (!realign_q) begin
        hold_out_q <= hold_now;
      end

      // takeover to a disabled list drops the hold
      if (takeover_fire && !admin_q.enable) begin
        hold_level_q <= 1'b0;
      end

      // realignment with all gates closed
      if (realign_start) begin
        realign_q <= 1'b1;
        realign_walking_q <= 1'b0;
        slot_valid_q <= '0;
        hold_valid_q <= 1'b0;
        hold_calc_q <= 1'b0;
        if (!oper_q.enable) begin
          gates_q <= oper_q.gates;
        end else begin
          gates_q <= '0;
        end
      end else if (realign_walk) begin
        realign_walking_q <= 1'b1;
        hold_skip_q <= 1'b0;
        // the last hold or release of the entries passed by the seek
        if (seek_done && seek_hold_seen) begin
          hold_level_q <= seek_hold_set;
        end
      end else if (realign_end) begin
        realign_q <= 1'b0;
        realign_walking_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (slot_load[s]) begin
        slot_q[s] <= walk_ev[W_GATE];
      end
    end

    if (walk_ev_valid[W_HOLD] && walk_ev_ready[W_HOLD]) begin
      hold_high_q <= walk_ev[W_HOLD].at[63:32];
      hold_op_q <= (walk_ev[W_HOLD].op == GCL_OP_HOLD);
      {hold_borrow_q, hold_low_q} <= {1'b0, walk_ev[W_HOLD].at[31:0]} - {1'b0, hold_adv};
    end
    if (hold_calc_q) begin
      hold_at_q  <= {hold_high_q - 32'(hold_borrow_q), hold_low_q};
      hold_set_q <= hold_op_q;
    end
  end

  // ===========================================================================
  // Refill of the admin bank
  // ===========================================================================


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q <= COPY_CLEAR;
      copy_idx_q <= '0;
      copy_first_q <= 1'b0;
      clear_bank_q <= 1'b0;
    end else begin
      unique case (copy_q)
        COPY_IDLE: begin
          if (takeover_fire && (chg_q == CHG_KNOWN)) begin
            copy_q <= COPY_READ;
            copy_idx_q <= '0;
          end
        end
        COPY_READ: begin
          if (copy_gnt) begin
            copy_q <= COPY_WRITE;
            copy_first_q <= 1'b1;
          end
        end
        // both banks are cleared once after reset, so lists read empty
        COPY_CLEAR: begin
          if (copy_gnt) begin
            copy_idx_q <= copy_idx_q + 1'b1;
            if (copy_idx_q == '1) begin
              clear_bank_q <= 1'b1;
              if (clear_bank_q) begin
                copy_q <= COPY_IDLE;
              end
            end
          end
        end
        default: begin
          copy_first_q <= 1'b0;
          if (copy_gnt) begin
            copy_idx_q <= copy_idx_q + 1'b1;
            copy_q <= (copy_idx_q == '1) ? COPY_IDLE : COPY_READ;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (copy_first_q) begin
      copy_data_q <= ram_rdata;
    end
  end

  assign copy_rd_req = (copy_q == COPY_READ);
  assign copy_wr_req = (copy_q == COPY_WRITE) || (copy_q == COPY_CLEAR);
  assign copy_done   = (copy_q == COPY_WRITE) && copy_gnt && (copy_idx_q == '1);

  // ===========================================================================
  // Close search and outputs
  // ===========================================================================

  logic endless;
  logic [NCLS-1:0][SDR_TTC_W-1:0] ttc;
  logic [NCLS-1:0] hold_close;

  // The search stays in reset through a realignment and starts afresh with
  // the gate state it leaves. A takeover resets it a cycle late, once the
  // entry in force and the oper registers belong to the new list.
  logic takeover_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      takeover_q <= 1'b0;
    end else begin
      takeover_q <= takeover_fire && (chg_q == CHG_KNOWN);
    end
  end

  assign search_restart = |opened;
  assign search_reset = realign_q || takeover_q || (cut_q == CUT_APPLY && cut_cancel_q);
  // a disabled list keeps its gates until the change time, which the cap
  // gives
  assign endless = !oper_q.enable;

  sdr_gcl_close u_close (
      .clk         (clk),
      .rst_n       (rst_n),
      .sched_i     (sched_i),
      .gates_i     (gates_q),
      .opened_i    (opened),
      .restart_i   (search_restart),
      .reset_all_i (search_reset),
      .start_idx_i (current_q.idx),
      .start_off_i (current_q.off[31:0]),
      .start_at_i  (current_at_q),
      .len_i       (oper_q.enable ? oper_q.len : '0),
      .cycle_i     (oper_q.cycle),
      .rd_req_o    (search_rd_req),
      .rd_idx_o    (search_rd_idx),
      .rd_gnt_i    (search_rd_gnt),
      .rd_data_i   (ram_rdata),
      .endless_i   (endless),
      .cap_valid_i (cap_valid_q),
      .cap_i       (cap_q),
      .limit_i     (limit_i),
      .ttc_o       (ttc),
      .hold_close_o(hold_close)
  );

  assign gate_o.ttc = realign_q ? '0 : ttc;
  assign gate_o.hold_close = realign_q ? '0 : hold_close;

  // the gate state changes in the cycle of the event, ahead of its register
  assign gate_o.open = (realign_q || step_i) ? '0 : fire_first ? fired_gates : gates_q;
  assign gate_o.hold = realign_q ? hold_out_q : hold_now;

  assign realign_o = realign_q;
  assign gate_change_o = takeover_fire && (chg_q == CHG_KNOWN);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) host_valid_i |-> (host_q == HOST_IDLE))
  else $error("sdr_gcl_port: access while one is open");

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid_q[!head_q] |-> slot_valid_q[head_q])
  else $error("sdr_gcl_port: tail slot without head");

  a_takeover_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      takeover_fire && !realign_q |-> (chg_q == CHG_KNOWN))
  else $error("sdr_gcl_port: takeover without a known change");

  int refill_cycles;

  always_ff @(posedge clk) begin
    refill_cycles <= (chg_q == CHG_REFILL) ? refill_cycles + 1 : 0;
  end

  a_refill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) refill_cycles < 1024)
  else $error("sdr_gcl_port: refill over 1,024 cycles");
`endif

endmodule
