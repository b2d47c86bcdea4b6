// =============================================================================
// sdr_psfp_ghost.sv : stream gate host register access
// =============================================================================

module sdr_psfp_ghost
  import sdr_pkg::*;
  import sdr_psfp_gate_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter type ureg_req_t = sdr_ureg_req_t,
    parameter type ureg_rsp_t = sdr_ureg_rsp_t,
    localparam int unsigned GATES = CFG.num_stream_gates,
    localparam int unsigned ENTRIES = CFG.stream_gate_len,
    localparam int unsigned GATE_W = $clog2(CFG.num_stream_gates),
    localparam int unsigned LIST_W = 1 + GATE_W + SG_ENTRY_W
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       init_done_i,
    input  logic                       lk_slot_i,
    input  logic      [SDR_TIME_W-1:0] sched_i,
    // unit register port
    input  logic                       ureg_valid_i,
    output logic                       ureg_ready_o,
    input  ureg_req_t                  ureg_i,
    output logic                       ureg_rsp_valid_o,
    output ureg_rsp_t                  ureg_rsp_o,
    // bank flags
    input  logic      [     GATES-1:0] pending_i,
    input  logic      [     GATES-1:0] written_i,
    input  logic      [     GATES-1:0] stale_i,
    input  logic      [     GATES-1:0] oper_bank_i,
    input  logic      [     GATES-1:0] list_share_i,
    input  logic      [     GATES-1:0] param_share_i,
    input  logic      [     GATES-1:0] takeover_i,
    output logic      [     GATES-1:0] written_set_o,
    output logic      [     GATES-1:0] bad_set_o,
    output logic      [     GATES-1:0] bad_clr_o,
    output logic      [     GATES-1:0] cancel_set_o,
    output logic      [     GATES-1:0] param_share_clr_o,
    // a list write waits for the copy of its admin list after a takeover
    output logic                       copy_req_o,
    // RAM requests, one cycle each and ahead of the walker
    output logic      [    GATE_W-1:0] gate_o,
    output logic                       ap_req_o,
    output logic                       ap_we_o,
    output gparam_t                    ap_wdata_o,
    output logic                       op_req_o,
    output logic                       op_we_o,
    output gparam_t                    op_wdata_o,
    output logic                       lr_req_o,
    output logic                       lr_we_o,
    output logic      [    LIST_W-1:0] lr_addr_o,
    output gentry_t                    lr_wdata_o,
    output logic      [   ENTRIES-1:0] mask_wdata_o,
    output logic                       tc_req_o,
    output logic                       rec_req_o,
    input  gparam_t                    ap_rdata_i,
    input  gparam_t                    op_rdata_i,
    input  gentry_t                    lr_rdata_i,
    input  logic      [   ENTRIES-1:0] mask_rdata_i,
    input  logic      [SDR_TIME_W-1:0] tc_rdata_i,
    input  grec_t                      rec_rdata_i
);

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
    H_COPY,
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
  // Decode and access sequence
  // ===========================================================================

  logic [SG_ENTRY_W-1:0] h_entry_q;
  logic [ENTRIES-1:0] h_mask_q;
  logic h_ap_req;
  logic h_ap_we;
  logic h_op_req;
  logic h_op_we;
  logic h_param_ap_q;
  logic h_list_admin;
  logic h_lr_req;
  logic h_lr_we;
  logic h_tc_req;
  logic h_rec_req;
  logic [GATE_W-1:0] h_gate_q;
  logic [LIST_W-1:0] h_lr_addr;
  gparam_t h_ap_wdata;
  gentry_t h_lr_wdata;
  logic [GATES-1:0] written_set;
  logic [GATES-1:0] bad_set;
  logic [GATES-1:0] bad_clr;
  logic [GATES-1:0] cancel_set;
  logic [GATES-1:0] param_share_clr;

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
  logic h_cur_high_gt_q;
  logic h_cur_high_eq_q;
  logic h_cur_low_ge_q;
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

  assign ureg_ready_o = (h_state_q == H_IDLE) && init_done_i;

  // RAM requests of the host, one cycle each
  always_comb begin
    h_ap_req = 1'b0;
    h_ap_we = 1'b0;
    h_op_req = 1'b0;
    h_op_we = 1'b0;
    h_lr_req = 1'b0;
    h_lr_we = 1'b0;
    h_tc_req = 1'b0;
    h_rec_req = 1'b0;
    h_issue_gnt = 1'b1;
    if (h_state_q == H_ISSUE) begin
      unique case (h_kind_q)
        K_ADMIN: h_ap_req = 1'b1;
        K_OPER: begin
          h_ap_req = param_share_i[h_gate_q];
          h_op_req = !param_share_i[h_gate_q];
        end
        K_CHANGE_LO, K_CHANGE_HI: h_tc_req = 1'b1;
        K_ADMIN_LIST, K_OPER_LIST: h_lr_req = 1'b1;
        K_STATUS: begin
          h_rec_req   = !lk_slot_i;
          h_issue_gnt = !lk_slot_i;
        end
        default: begin
        end
      endcase
    end else if (h_state_q == H_DATA) begin
      // The first parameter write after a takeover leaves the oper values
      // in the oper RAM, which read the admin RAM until then.
      if (h_kind_q == K_ADMIN && h_write_q && param_share_i[h_gate_q]) begin
        h_op_req = 1'b1;
        h_op_we  = 1'b1;
      end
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

  // an admin list left unwritten since the last takeover reads the oper bank
  assign h_list_admin = (h_kind_q == K_ADMIN_LIST) && !list_share_i[h_gate_q];
  assign h_lr_addr = {
    h_list_admin ? !oper_bank_i[h_gate_q] : oper_bank_i[h_gate_q], h_gate_q, h_entry_q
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
                end else if (pending_i[dec_gate]) begin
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
                end else if (pending_i[dec_gate]) begin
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
          if (h_kind_q == K_ADMIN_LIST && h_write_q && list_share_i[h_gate_q]) begin
            h_state_q <= H_COPY;
          end else if ((h_kind_q == K_ADMIN || h_kind_q == K_ADMIN_LIST) && h_write_q) begin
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
        H_COPY: begin
          if (!list_share_i[h_gate_q]) begin
            h_state_q <= H_WRITE;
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
    if (h_state_q == H_ISSUE) begin
      h_param_ap_q <= param_share_i[h_gate_q];
    end
    if (h_state_q == H_DATA) begin
      h_mask_q <= mask_rdata_i;
      unique case (h_kind_q)
        K_ADMIN: begin
          h_rdata_q  <= param_word(ap_rdata_i, h_word_q);
          h_ap_wdata <= param_merge(ap_rdata_i, h_word_q, h_wdata_q);
        end
        K_OPER: h_rdata_q <= param_word(h_param_ap_q ? ap_rdata_i : op_rdata_i, h_word_q);
        K_CHANGE_LO: begin
          h_rdata_q  <= tc_rdata_i[HALF_W-1:0];
          h_rlatch_q <= tc_rdata_i[SDR_TIME_W-1:HALF_W];
        end
        K_CHANGE_HI: h_rdata_q <= tc_rdata_i[SDR_TIME_W-1:HALF_W];
        K_ADMIN_LIST, K_OPER_LIST: begin
          h_rdata_q <= h_high_q ? lr_rdata_i.interval :
              {24'd0, lr_rdata_i.ipv, lr_rdata_i.ipv_valid, 3'd0, lr_rdata_i.open};
        end
        default: begin
        end
      endcase
      h_rec_q         <= rec_rdata_i;
      h_high_ge_q     <= sched_i[SDR_TIME_W-1:HALF_W] > rec_rdata_i.t_next[SDR_TIME_W-1:HALF_W];
      h_high_eq_q     <= sched_i[SDR_TIME_W-1:HALF_W] == rec_rdata_i.t_next[SDR_TIME_W-1:HALF_W];
      h_low_ge_q      <= sched_i[HALF_W-1:0] >= rec_rdata_i.t_next[HALF_W-1:0];
      h_cur_high_gt_q <= sched_i[SDR_TIME_W-1:HALF_W] > rec_rdata_i.t_cur[SDR_TIME_W-1:HALF_W];
      h_cur_high_eq_q <= sched_i[SDR_TIME_W-1:HALF_W] == rec_rdata_i.t_cur[SDR_TIME_W-1:HALF_W];
      h_cur_low_ge_q  <= sched_i[HALF_W-1:0] >= rec_rdata_i.t_cur[HALF_W-1:0];
    end
    if (h_state_q == H_STATUS) begin
      h_rdata_q <= status_word();
    end
  end

  function automatic logic [31:0] status_word();
    gstate_t state;
    logic [31:0] value;
    // the walker advances a record ahead of its current interval
    if (h_high_ge_q || (h_high_eq_q && h_low_ge_q)) begin
      state = h_rec_q.s_next;
    end else if (h_cur_high_gt_q || (h_cur_high_eq_q && h_cur_low_ge_q)) begin
      state = h_rec_q.s_cur;
    end else begin
      state = h_rec_q.s_prev;
    end
    value = '0;
    value[0] = pending_i[h_gate_q];
    value[1] = stale_i[h_gate_q] || h_rec_q.stale;
    value[2] = written_i[h_gate_q];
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
    param_share_clr = '0;
    if (h_op_we) begin
      param_share_clr[h_gate_q] = 1'b1;
    end
    if (h_state_q == H_WRITE) begin
      written_set[h_gate_q] = 1'b1;
      if (h_kind_q == K_ADMIN) begin
        bad_set[h_gate_q] = param_bad(h_ap_wdata);
        bad_clr[h_gate_q] = !param_bad(h_ap_wdata);
      end
    end
    // a takeover_i that came first wins over the cancel
    if (h_state_q == H_RSP && h_kind_q == K_CMD && h_write_q && h_wdata_q[0]) begin
      cancel_set[h_gate_q] = pending_i[h_gate_q] && !takeover_i[h_gate_q];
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
  assign gate_o           = h_gate_q;
  assign ap_req_o         = h_ap_req;
  assign ap_we_o          = h_ap_we;
  assign ap_wdata_o       = h_ap_wdata;
  assign op_req_o         = h_op_req;
  assign op_we_o          = h_op_we;
  assign op_wdata_o       = ap_rdata_i;
  assign copy_req_o       = (h_state_q == H_COPY) && list_share_i[h_gate_q];
  assign param_share_clr_o = param_share_clr;
  assign lr_req_o         = h_lr_req;
  assign lr_we_o          = h_lr_we;
  assign lr_addr_o        = h_lr_addr;
  assign lr_wdata_o       = h_lr_wdata;
  assign mask_wdata_o     = h_mask_q | (ENTRIES'(1) << h_entry_q);
  assign tc_req_o         = h_tc_req;
  assign rec_req_o        = h_rec_req;
  assign written_set_o    = written_set;
  assign bad_set_o        = bad_set;
  assign bad_clr_o        = bad_clr;
  assign cancel_set_o     = cancel_set;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) ureg_rsp_valid_o |=> !ureg_rsp_valid_o)
  else $error("sdr_psfp_ghost: two responses to one access");

  a_latched_untouched :
  assert property (@(posedge clk) disable iff (!rst_n)
      (h_state_q == H_WRITE) |-> !pending_i[h_gate_q])
  else $error("sdr_psfp_ghost: write to a latched bank");

  a_one_ram :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {h_ap_req, h_op_req, h_lr_req, h_tc_req, h_rec_req}
  ))
  else $error("sdr_psfp_ghost: two RAM requests in one cycle");
`endif

endmodule
