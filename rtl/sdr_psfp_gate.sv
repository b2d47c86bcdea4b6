// =============================================================================
// sdr_psfp_gate.sv : stream gate banks, host registers and lookup
// =============================================================================

module sdr_psfp_gate
  import sdr_pkg::*;
  import sdr_psfp_gate_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter type ureg_req_t = sdr_ureg_req_t,
    parameter type ureg_rsp_t = sdr_ureg_rsp_t,
    localparam int unsigned GATE_W = $clog2(CFG.num_stream_gates)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    output logic                              init_done_o,
    input  sdr_now_t                          now_i,
    // frame lookup, in a slot that the walker and host keep free
    input  logic                              lk_slot_i,
    input  logic                              lk_i,
    input  logic            [     GATE_W-1:0] lk_index_i,
    input  logic            [ SDR_TIME_W-1:0] lk_sched_i,
    output logic                              lk_valid_o,
    output logic                              lk_closed_o,
    output logic                              lk_realign_o,
    output logic                              lk_ipv_valid_o,
    output logic            [SDR_CLASS_W-1:0] lk_ipv_o,
    // commits and host
    input  sdr_commit_evt_t                   commit_i,
    input  logic                              host_fence_i,
    input  logic                              ureg_valid_i,
    output logic                              ureg_ready_o,
    input  ureg_req_t                         ureg_i,
    output logic                              ureg_rsp_valid_o,
    output ureg_rsp_t                         ureg_rsp_o,
    output sdr_bank_stat_t                    stat_o
);

  localparam int unsigned GATES = CFG.num_stream_gates;
  localparam int unsigned ENTRIES = CFG.stream_gate_len;
  localparam int unsigned LIST_W = 1 + GATE_W + SG_ENTRY_W;
  localparam int unsigned HALF_W = SDR_TIME_W / 2;

  // register regions
  localparam logic [19:0] PARAM_BASE = 20'h60000;
  localparam logic [19:0] ADMIN_LIST_BASE = 20'hC0000;
  localparam logic [19:0] OPER_LIST_BASE = 20'hE0000;

  // parameter words, by byte offset / 4
  localparam logic [4:0] W_ADMIN_BASE_SEC_HI = 5'd6;
  localparam logic [4:0] W_OPER_CTRL = 5'd8;
  localparam logic [4:0] W_OPER_BASE_SEC_HI = 5'd14;
  localparam logic [4:0] W_GATE_STATUS = 5'd16;
  localparam logic [4:0] W_CHANGE_LO = 5'd17;
  localparam logic [4:0] W_CHANGE_HI = 5'd18;
  localparam logic [4:0] W_GATE_CMD = 5'd19;

  typedef enum logic [3:0] {
    K_UNMAPPED,
    K_ADMIN,
    K_OPER,
    K_STATUS,
    K_CHANGE_LO,
    K_CHANGE_HI,
    K_CMD,
    K_ADMIN_LIST,
    K_OPER_LIST
  } kind_e;

  typedef enum logic [2:0] {
    H_IDLE,
    H_ISSUE,
    H_DATA,
    H_WRITE,
    H_STATUS,
    H_RSP
  } host_e;

  // ===========================================================================
  // Parameter field access
  // ===========================================================================

  function automatic logic [31:0] param_word(input gparam_t p, input logic [2:0] word);
    logic [31:0] value;
    value = '0;
    unique case (word)
      3'd0: value = {24'd0, p.ipv, p.ipv_valid, 2'b00, p.open, p.enable};
      3'd1: value = 32'(p.len);
      3'd2: value = p.cycle;
      3'd3: value = p.ext;
      3'd4: value = 32'(p.base_ns);
      3'd5: value = p.base_sec[31:0];
      3'd6: value = 32'(p.base_sec[SDR_SEC_W-1:32]);
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic gparam_t param_merge(input gparam_t p, input logic [2:0] word,
                                          input logic [31:0] value);
    gparam_t merged;
    merged = p;
    unique case (word)
      3'd0: begin
        merged.enable    = value[0];
        merged.open      = value[1];
        merged.ipv_valid = value[4];
        merged.ipv       = value[7:5];
      end
      3'd1: merged.len = value[SG_LEN_W-1:0];
      3'd2: merged.cycle = value;
      3'd3: merged.ext = value;
      3'd4: merged.base_ns = value[SDR_NS_W-1:0];
      3'd5: merged.base_sec[31:0] = value;
      3'd6: merged.base_sec[SDR_SEC_W-1:32] = value[SDR_SEC_W-33:0];
      default: begin
      end
    endcase
    return merged;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic param_bad(input gparam_t p);
    return p.enable && (p.len == '0 || p.cycle < 32'(SG_MIN_INTERVAL));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Bank flags
  // ===========================================================================

  logic [GATES-1:0] written_q;
  logic [GATES-1:0] pending_q;
  logic [GATES-1:0] latched_q;
  logic [GATES-1:0] bad_q;
  logic [GATES-1:0] oper_bank_q;
  logic [GATES-1:0] stale_q;
  logic [GATES-1:0] change_q;
  logic [GATES-1:0] cancel_set;
  logic [GATES-1:0] written_set;
  logic [GATES-1:0] bad_set;
  logic [GATES-1:0] bad_clr;
  logic [GATES-1:0] takeover;
  logic [GATES-1:0] refill;
  logic [GATES-1:0] rebuild;
  logic [GATES-1:0] refilled;
  logic [GATES-1:0] realigned;
  logic [GATES-1:0] change_taken;

  // A latched bank stays pending through takeover and refill. The change
  // request waits for the walker, which clears it when it takes the change
  // time or when a cancel withdraws it. Only the banks of the commit in
  // flight request a change at its done, because a bank of an earlier commit
  // that is still pending already has its change time, and a new request
  // would move it to the later reference or take the bank over twice.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q   <= '0;
      pending_q   <= '0;
      latched_q   <= '0;
      bad_q       <= '0;
      oper_bank_q <= '0;
      stale_q     <= '0;
      change_q    <= '0;
    end else begin
      written_q <= (written_q | written_set) & ~(commit_i.latch ? written_q : '0) &
          ~(host_fence_i ? ~pending_q : '0);
      pending_q <= (pending_q | (commit_i.latch ? written_q : '0)) & ~cancel_set & ~refilled;
      latched_q <= commit_i.done ? '0 :
          (latched_q | (commit_i.latch ? written_q : '0)) & ~cancel_set;
      bad_q <= (bad_q | bad_set) & ~bad_clr;
      oper_bank_q <= oper_bank_q ^ takeover;
      stale_q <= now_i.step ? '1 : (stale_q & ~realigned) | rebuild;
      change_q <= (change_q | (commit_i.done ? latched_q & pending_q : '0)) & ~cancel_set &
          ~change_taken;
    end
  end

  // registered, because the takeover comes from the walker's state decode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_o <= '0;
    end else begin
      stat_o <= '{bad_bank: |(bad_q & written_q), realign: |stale_q, gate_change: |takeover};
    end
  end

  // ===========================================================================
  // RAMs: admin and oper parameters, lists, change times
  // ===========================================================================

  logic ap_req;
  logic ap_we;
  logic [GATE_W-1:0] ap_addr;
  gparam_t ap_wdata;
  gparam_t ap_rdata;
  logic op_req;
  logic op_we;
  logic [GATE_W-1:0] op_addr;
  gparam_t op_wdata;
  gparam_t op_rdata;
  logic lr_req;
  logic lr_we;
  logic [LIST_W-1:0] lr_addr;
  gentry_t lr_wdata;
  gentry_t lr_rdata;
  gentry_t lr_raw;
  logic tc_req;
  logic tc_we;
  logic [GATE_W-1:0] tc_addr;
  logic [SDR_TIME_W-1:0] tc_wdata;
  logic [SDR_TIME_W-1:0] tc_rdata;

  // walker side
  logic wk_ap_req;
  logic [GATE_W-1:0] wk_ap_addr;
  logic wk_op_req;
  logic wk_op_we;
  logic [GATE_W-1:0] wk_op_addr;
  gparam_t wk_op_wdata;
  logic wk_lr_req;
  logic wk_lr_we;
  logic [LIST_W-1:0] wk_lr_addr;
  gentry_t wk_lr_wdata;
  logic [ENTRIES-1:0] wk_lr_mask;
  logic wk_tc_req;
  logic wk_tc_we;
  logic [GATE_W-1:0] wk_tc_addr;
  logic [SDR_TIME_W-1:0] wk_tc_wdata;
  logic wk_rec_req;
  logic wk_rec_we;
  logic [GATE_W-1:0] wk_rec_addr;
  grec_t wk_rec_wdata;
  grec_t rec_rdata;

  logic wk_ap_gnt;
  logic wk_op_gnt;
  logic wk_lr_gnt;
  logic wk_tc_gnt;
  logic wk_rec_gnt;

  // host side
  logic [SG_ENTRY_W-1:0] h_entry_q;
  logic h_ap_req;
  logic h_ap_we;
  logic h_op_req;
  logic h_lr_req;
  logic h_lr_we;
  logic h_tc_req;
  logic h_rec_req;
  logic [GATE_W-1:0] h_gate_q;
  logic [LIST_W-1:0] h_lr_addr;
  gparam_t h_ap_wdata;
  gentry_t h_lr_wdata;

  // the host comes first, the walker waits for its grant
  logic init_q;
  logic [GATE_W:0] init_bank_q;
  logic rec_init_done;

  always_comb begin
    ap_req   = h_ap_req || wk_ap_req;
    ap_we    = h_ap_req && h_ap_we;
    ap_addr  = h_ap_req ? h_gate_q : wk_ap_addr;
    ap_wdata = h_ap_wdata;
    op_req   = h_op_req || wk_op_req;
    op_we    = !h_op_req && wk_op_we;
    op_addr  = h_op_req ? h_gate_q : wk_op_addr;
    op_wdata = wk_op_wdata;
    lr_req   = h_lr_req || wk_lr_req;
    lr_we    = h_lr_req ? h_lr_we : wk_lr_we;
    lr_addr  = h_lr_req ? h_lr_addr : wk_lr_addr;
    lr_wdata = h_lr_req ? h_lr_wdata : wk_lr_wdata;
    tc_req   = h_tc_req || wk_tc_req;
    tc_we    = !h_tc_req && wk_tc_we;
    tc_addr  = h_tc_req ? h_gate_q : wk_tc_addr;
    tc_wdata = wk_tc_wdata;
    if (init_q) begin
      ap_req   = 1'b1;
      ap_we    = 1'b1;
      ap_addr  = init_bank_q[GATE_W-1:0];
      ap_wdata = GPARAM_RESET;
      op_req   = 1'b1;
      op_we    = 1'b1;
      op_addr  = init_bank_q[GATE_W-1:0];
      op_wdata = GPARAM_RESET;
      tc_req   = 1'b1;
      tc_we    = 1'b1;
      tc_addr  = init_bank_q[GATE_W-1:0];
      tc_wdata = '0;
    end
  end

  // The sweep clears the entry masks of both banks, and the parameter RAMs
  // twice within it. The lists themselves are never swept: an entry reads
  // zero until its mask bit is set, so a reset takes 512 cycles, not 32,768.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q      <= 1'b1;
      init_bank_q <= '0;
    end else if (init_q) begin
      init_bank_q <= init_bank_q + (GATE_W + 1)'(1);
      if (init_bank_q == '1) begin
        init_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_q && rec_init_done;

  sdr_ram_sp #(
      .WIDTH       ($bits(gparam_t)),
      .DEPTH       (GATES),
      .READ_LATENCY(1)
  ) u_admin_ram (
      .clk    (clk),
      .req_i  (ap_req),
      .we_i   (ap_we),
      .addr_i (ap_addr),
      .wdata_i(ap_wdata),
      .rdata_o(ap_rdata)
  );

  sdr_ram_sp #(
      .WIDTH       ($bits(gparam_t)),
      .DEPTH       (GATES),
      .READ_LATENCY(1)
  ) u_oper_ram (
      .clk    (clk),
      .req_i  (op_req),
      .we_i   (op_we),
      .addr_i (op_addr),
      .wdata_i(op_wdata),
      .rdata_o(op_rdata)
  );

  sdr_ram_sp #(
      .WIDTH       ($bits(gentry_t)),
      .DEPTH       (2 * GATES * ENTRIES),
      .READ_LATENCY(1)
  ) u_list_ram (
      .clk    (clk),
      .req_i  (lr_req && !init_q),
      .we_i   (lr_we),
      .addr_i (lr_addr),
      .wdata_i(lr_wdata),
      .rdata_o(lr_raw)
  );

  // written entries per bank, read with every list access
  logic mask_we;
  logic [ENTRIES-1:0] mask_wdata;
  logic [ENTRIES-1:0] mask_rdata;
  logic [SG_ENTRY_W-1:0] lr_entry_q;
  logic [ENTRIES-1:0] h_mask_q;

  always_comb begin
    mask_we    = 1'b0;
    mask_wdata = '1;
    if (init_q) begin
      mask_we    = 1'b1;
      mask_wdata = '0;
    end else if (h_lr_req && h_lr_we) begin
      mask_we    = 1'b1;
      mask_wdata = h_mask_q | (ENTRIES'(1) << h_entry_q);
    end else if (lr_req && lr_we && (refilled != '0)) begin
      mask_we    = 1'b1;
      mask_wdata = wk_lr_mask;
    end
  end

  sdr_ram_sp #(
      .WIDTH       (ENTRIES),
      .DEPTH       (2 * GATES),
      .READ_LATENCY(1)
  ) u_mask_ram (
      .clk    (clk),
      .req_i  (lr_req || init_q),
      .we_i   (mask_we),
      .addr_i (init_q ? init_bank_q : lr_addr[LIST_W-1:SG_ENTRY_W]),
      .wdata_i(mask_wdata),
      .rdata_o(mask_rdata)
  );

  always_ff @(posedge clk) begin
    lr_entry_q <= lr_addr[SG_ENTRY_W-1:0];
  end

  assign lr_rdata = mask_rdata[lr_entry_q] ? lr_raw : '0;

  sdr_ram_sp #(
      .WIDTH       (SDR_TIME_W),
      .DEPTH       (GATES),
      .READ_LATENCY(1)
  ) u_change_ram (
      .clk    (clk),
      .req_i  (tc_req),
      .we_i   (tc_we),
      .addr_i (tc_addr),
      .wdata_i(tc_wdata),
      .rdata_o(tc_rdata)
  );

  // ===========================================================================
  // Records and lookup
  // ===========================================================================

  logic rec_req;

  assign rec_req = h_rec_req || (wk_rec_req && wk_rec_gnt);

  sdr_psfp_grec #(
      .CFG(CFG)
  ) u_rec (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done_o   (rec_init_done),
      .lk_i          (lk_i),
      .lk_index_i    (lk_index_i),
      .lk_sched_i    (lk_sched_i),
      .lk_valid_o    (lk_valid_o),
      .lk_closed_o   (lk_closed_o),
      .lk_realign_o  (lk_realign_o),
      .lk_ipv_valid_o(lk_ipv_valid_o),
      .lk_ipv_o      (lk_ipv_o),
      .stale_i       (stale_q),
      .wk_req_i      (rec_req),
      .wk_we_i       (!h_rec_req && wk_rec_we),
      .wk_index_i    (h_rec_req ? h_gate_q : wk_rec_addr),
      .wk_wdata_i    (wk_rec_wdata),
      .wk_rdata_o    (rec_rdata)
  );

  // ===========================================================================
  // Walker
  // ===========================================================================


  assign wk_ap_gnt  = !h_ap_req && !init_q;
  assign wk_op_gnt  = !h_op_req && !init_q;
  assign wk_lr_gnt  = !h_lr_req && !init_q;
  assign wk_tc_gnt  = !h_tc_req && !init_q;
  assign wk_rec_gnt = !h_rec_req && !lk_slot_i && rec_init_done;

  sdr_psfp_gwalk #(
      .CFG(CFG)
  ) u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .run_i         (init_done_o),
      .now_i         (now_i),
      .commit_i      (commit_i),
      .change_i      (change_q),
      .stale_i       (stale_q),
      .oper_bank_i   (oper_bank_q),
      .cancel_i      (cancel_set),
      .refill_o      (refill),
      .rebuild_o     (rebuild),
      .takeover_o    (takeover),
      .refilled_o    (refilled),
      .realigned_o   (realigned),
      .change_taken_o(change_taken),
      .ap_req_o      (wk_ap_req),
      .ap_addr_o     (wk_ap_addr),
      .ap_gnt_i      (wk_ap_gnt),
      .ap_rdata_i    (ap_rdata),
      .op_req_o      (wk_op_req),
      .op_we_o       (wk_op_we),
      .op_addr_o     (wk_op_addr),
      .op_wdata_o    (wk_op_wdata),
      .op_gnt_i      (wk_op_gnt),
      .op_rdata_i    (op_rdata),
      .lr_req_o      (wk_lr_req),
      .lr_we_o       (wk_lr_we),
      .lr_addr_o     (wk_lr_addr),
      .lr_wdata_o    (wk_lr_wdata),
      .lr_gnt_i      (wk_lr_gnt),
      .lr_rdata_i    (lr_rdata),
      .lr_mask_o     (wk_lr_mask),
      .lr_mask_i     (mask_rdata),
      .tc_req_o      (wk_tc_req),
      .tc_we_o       (wk_tc_we),
      .tc_addr_o     (wk_tc_addr),
      .tc_wdata_o    (wk_tc_wdata),
      .tc_gnt_i      (wk_tc_gnt),
      .tc_rdata_i    (tc_rdata),
      .rec_req_o     (wk_rec_req),
      .rec_we_o      (wk_rec_we),
      .rec_addr_o    (wk_rec_addr),
      .rec_wdata_o   (wk_rec_wdata),
      .rec_gnt_i     (wk_rec_gnt),
      .rec_rdata_i   (rec_rdata)
  );

  // ===========================================================================
  // Host register access
  // ===========================================================================

  host_e h_state_q;
  kind_e h_kind_q;
  logic h_write_q;
  logic [31:0] h_wdata_q;
  logic [2:0] h_word_q;
  logic h_high_q;
  logic [31:0] hold_q;
  sdr_ureg_err_e h_err_q;
  logic h_bad_write_q;
  logic [31:0] h_rdata_q;
  logic h_latch_q;
  logic [31:0] h_rlatch_q;
  // GATE_STATUS reads the states of the record, its times go to the compare
  /* verilator lint_off UNUSEDSIGNAL */
  grec_t h_rec_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic h_high_ge_q;
  logic h_high_eq_q;
  logic h_low_ge_q;
  kind_e dec_kind;
  logic [GATE_W-1:0] dec_gate;
  logic [4:0] dec_word;
  logic h_issue_gnt;

  // decode
  always_comb begin
    dec_kind = K_UNMAPPED;
    dec_gate = ureg_i.addr[7+:GATE_W];
    dec_word = ureg_i.addr[6:2];
    if (ureg_i.addr >= OPER_LIST_BASE) begin
      dec_kind = K_OPER_LIST;
      dec_gate = ureg_i.addr[9+:GATE_W];
    end else if (ureg_i.addr >= ADMIN_LIST_BASE) begin
      dec_kind = K_ADMIN_LIST;
      dec_gate = ureg_i.addr[9+:GATE_W];
    end else if (ureg_i.addr[19:15] == PARAM_BASE[19:15]) begin
      if (dec_word <= W_ADMIN_BASE_SEC_HI) begin
        dec_kind = K_ADMIN;
      end else if (dec_word >= W_OPER_CTRL && dec_word <= W_OPER_BASE_SEC_HI) begin
        dec_kind = K_OPER;
      end else if (dec_word == W_GATE_STATUS) begin
        dec_kind = K_STATUS;
      end else if (dec_word == W_CHANGE_LO) begin
        dec_kind = K_CHANGE_LO;
      end else if (dec_word == W_CHANGE_HI) begin
        dec_kind = K_CHANGE_HI;
      end else if (dec_word == W_GATE_CMD) begin
        dec_kind = K_CMD;
      end
    end
  end

  assign ureg_ready_o = (h_state_q == H_IDLE) && init_done_o;

  // RAM requests of the host, one cycle each
  always_comb begin
    h_ap_req = 1'b0;
    h_ap_we = 1'b0;
    h_op_req = 1'b0;
    h_lr_req = 1'b0;
    h_lr_we = 1'b0;
    h_tc_req = 1'b0;
    h_rec_req = 1'b0;
    h_issue_gnt = 1'b1;
    if (h_state_q == H_ISSUE) begin
      unique case (h_kind_q)
        K_ADMIN: h_ap_req = 1'b1;
        K_OPER: h_op_req = 1'b1;
        K_CHANGE_LO, K_CHANGE_HI: h_tc_req = 1'b1;
        K_ADMIN_LIST, K_OPER_LIST: h_lr_req = 1'b1;
        K_STATUS: begin
          h_rec_req   = !lk_slot_i;
          h_issue_gnt = !lk_slot_i;
        end
        default: begin
        end
      endcase
    end else if (h_state_q == H_WRITE) begin
      if (h_kind_q == K_ADMIN) begin
        h_ap_req = 1'b1;
        h_ap_we  = 1'b1;
      end else begin
        h_lr_req = 1'b1;
        h_lr_we  = 1'b1;
      end
    end
  end

  assign h_lr_addr = {
    (h_kind_q == K_OPER_LIST) ? oper_bank_q[h_gate_q] : !oper_bank_q[h_gate_q], h_gate_q, h_entry_q
  };
  assign h_lr_wdata = '{
          open: h_wdata_q[0],
          ipv_valid: h_wdata_q[4],
          ipv: h_wdata_q[7:5],
          interval: hold_q
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_state_q     <= H_IDLE;
      h_kind_q      <= K_UNMAPPED;
      h_write_q     <= 1'b0;
      h_err_q       <= SDR_UREG_OK;
      h_bad_write_q <= 1'b0;
      h_latch_q     <= 1'b0;
      hold_q        <= '0;
    end else begin
      unique case (h_state_q)
        H_IDLE: begin
          if (ureg_valid_i && ureg_ready_o) begin
            h_kind_q      <= dec_kind;
            h_write_q     <= ureg_i.write;
            h_err_q       <= SDR_UREG_OK;
            h_bad_write_q <= 1'b0;
            h_latch_q     <= 1'b0;
            h_state_q     <= H_RSP;
            unique case (dec_kind)
              K_UNMAPPED: h_err_q <= SDR_UREG_UNMAPPED;
              K_ADMIN: begin
                if (!ureg_i.write) begin
                  h_state_q <= H_ISSUE;
                end else if (pending_q[dec_gate]) begin
                  h_err_q <= SDR_UREG_LATCHED;
                end else if ((dec_word == 5'd1 && ureg_i.wdata > 32'(ENTRIES)) ||
                             (dec_word == 5'd4 && ureg_i.wdata >= 32'(SG_NS_PER_SEC))) begin
                  h_err_q <= SDR_UREG_BAD_VALUE;
                end else begin
                  h_state_q <= H_ISSUE;
                end
              end
              K_CMD: begin
              end
              K_ADMIN_LIST: begin
                if (!ureg_i.write) begin
                  h_state_q <= H_ISSUE;
                end else if (pending_q[dec_gate]) begin
                  h_err_q <= SDR_UREG_LATCHED;
                end else if (ureg_i.addr[2]) begin
                  hold_q <= ureg_i.wdata;
                end else if (hold_q < 32'(SG_MIN_INTERVAL)) begin
                  h_err_q <= SDR_UREG_BAD_VALUE;
                end else begin
                  h_state_q <= H_ISSUE;
                end
              end
              default: begin
                if (ureg_i.write) begin
                  h_bad_write_q <= 1'b1;
                end else begin
                  h_state_q <= H_ISSUE;
                end
              end
            endcase
          end
        end
        H_ISSUE: begin
          if (h_issue_gnt) begin
            h_state_q <= H_DATA;
          end
        end
        H_DATA: begin
          if ((h_kind_q == K_ADMIN || h_kind_q == K_ADMIN_LIST) && h_write_q) begin
            h_state_q <= H_WRITE;
          end else if (h_kind_q == K_STATUS) begin
            h_state_q <= H_STATUS;
          end else begin
            h_state_q <= H_RSP;
          end
          if (h_kind_q == K_CHANGE_LO) begin
            h_latch_q <= 1'b1;
          end
        end
        H_WRITE: h_state_q <= H_RSP;
        H_STATUS: h_state_q <= H_RSP;
        H_RSP: h_state_q <= H_IDLE;
        default: h_state_q <= H_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (ureg_valid_i && ureg_ready_o) begin
      h_gate_q  <= dec_gate;
      h_word_q  <= dec_word[2:0];
      h_entry_q <= ureg_i.addr[3+:SG_ENTRY_W];
      h_high_q  <= ureg_i.addr[2];
      h_wdata_q <= ureg_i.wdata;
      h_rdata_q <= '0;
    end
    if (h_state_q == H_DATA) begin
      h_mask_q <= mask_rdata;
      unique case (h_kind_q)
        K_ADMIN: begin
          h_rdata_q  <= param_word(ap_rdata, h_word_q);
          h_ap_wdata <= param_merge(ap_rdata, h_word_q, h_wdata_q);
        end
        K_OPER: h_rdata_q <= param_word(op_rdata, h_word_q);
        K_CHANGE_LO: begin
          h_rdata_q  <= tc_rdata[HALF_W-1:0];
          h_rlatch_q <= tc_rdata[SDR_TIME_W-1:HALF_W];
        end
        K_CHANGE_HI: h_rdata_q <= tc_rdata[SDR_TIME_W-1:HALF_W];
        K_ADMIN_LIST, K_OPER_LIST: begin
          h_rdata_q <= h_high_q ? lr_rdata.interval :
              {24'd0, lr_rdata.ipv, lr_rdata.ipv_valid, 3'd0, lr_rdata.open};
        end
        default: begin
        end
      endcase
      h_rec_q     <= rec_rdata;
      h_high_ge_q <= now_i.sched[SDR_TIME_W-1:HALF_W] > rec_rdata.t_next[SDR_TIME_W-1:HALF_W];
      h_high_eq_q <= now_i.sched[SDR_TIME_W-1:HALF_W] == rec_rdata.t_next[SDR_TIME_W-1:HALF_W];
      h_low_ge_q  <= now_i.sched[HALF_W-1:0] >= rec_rdata.t_next[HALF_W-1:0];
    end
    if (h_state_q == H_STATUS) begin
      h_rdata_q <= status_word();
    end
  end

  function automatic logic [31:0] status_word();
    gstate_t state;
    logic [31:0] value;
    state = (h_high_ge_q || (h_high_eq_q && h_low_ge_q)) ? h_rec_q.s_next : h_rec_q.s_cur;
    value = '0;
    value[0] = pending_q[h_gate_q];
    value[1] = stale_q[h_gate_q] || h_rec_q.stale;
    value[2] = written_q[h_gate_q];
    value[8] = state.open;
    value[12] = state.ipv_valid;
    value[15:13] = state.ipv;
    value[24+:SG_ENTRY_W] = state.entry;
    return value;
  endfunction

  // flag updates of a finished write
  always_comb begin
    written_set = '0;
    bad_set = '0;
    bad_clr = '0;
    cancel_set = '0;
    if (h_state_q == H_WRITE) begin
      written_set[h_gate_q] = 1'b1;
      if (h_kind_q == K_ADMIN) begin
        bad_set[h_gate_q] = param_bad(h_ap_wdata);
        bad_clr[h_gate_q] = !param_bad(h_ap_wdata);
      end
    end
    // a takeover that came first wins over the cancel
    if (h_state_q == H_RSP && h_kind_q == K_CMD && h_write_q && h_wdata_q[0]) begin
      cancel_set[h_gate_q] = pending_q[h_gate_q] && !refill[h_gate_q] && !takeover[h_gate_q];
    end
  end

  always_comb begin
    ureg_rsp_o           = '0;
    ureg_rsp_o.err       = h_err_q;
    ureg_rsp_o.rdata     = h_rdata_q;
    ureg_rsp_o.latch     = h_latch_q;
    ureg_rsp_o.rlatch    = h_rlatch_q;
    ureg_rsp_o.bad_write = h_bad_write_q;
  end

  assign ureg_rsp_valid_o = (h_state_q == H_RSP);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_lookup_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) lk_i |-> lk_slot_i)
  else $error("sdr_psfp_gate: lookup outside its slot");

  a_one_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) ureg_rsp_valid_o |=> !ureg_rsp_valid_o)
  else $error("sdr_psfp_gate: two responses to one access");

  a_latched_untouched :
  assert property (@(posedge clk) disable iff (!rst_n)
      (h_state_q == H_WRITE) |-> !pending_q[h_gate_q])
  else $error("sdr_psfp_gate: write to a latched bank");

  a_refill_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (refilled & ~pending_q) == '0)
  else $error("sdr_psfp_gate: refill of a bank that is not pending");

  a_takeover_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (takeover & ~pending_q) == '0)
  else $error("sdr_psfp_gate: takeover of a bank that is not pending");
`endif

endmodule
