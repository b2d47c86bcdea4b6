// =============================================================================
// sdr_psfp_grefill.sv : stream gate admin list copy after a takeover
// =============================================================================

module sdr_psfp_grefill
  import sdr_pkg::*;
  import sdr_psfp_gate_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    localparam int unsigned GATES = CFG.num_stream_gates,
    localparam int unsigned ENTRIES = CFG.stream_gate_len,
    localparam int unsigned GATE_W = $clog2(CFG.num_stream_gates),
    localparam int unsigned LIST_W = 1 + GATE_W + SG_ENTRY_W
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // gates whose admin list still reads the oper bank, and the one the
    // host waits for
    input  logic    [  GATES-1:0] share_i,
    input  logic                  req_i,
    input  logic    [ GATE_W-1:0] gate_i,
    input  logic    [  GATES-1:0] oper_bank_i,
    output logic    [  GATES-1:0] done_o,
    // list RAM, granted when the host and the walker leave it free
    output logic                  lr_req_o,
    output logic                  lr_we_o,
    output logic    [ LIST_W-1:0] lr_addr_o,
    output gentry_t               lr_wdata_o,
    output logic    [ENTRIES-1:0] lr_mask_o,
    input  logic                  lr_gnt_i,
    input  gentry_t               lr_rdata_i,
    input  logic    [ENTRIES-1:0] lr_mask_i
);

  // Gates are copied in the background after their takeover, the one the
  // host waits for first. Only the entries written in the oper list are
  // copied, one read and one write each. The last write goes to entry 0 and also gives the admin bank
  // the entry mask of the oper bank, so unwritten entries read zero in both
  // and a list of a few entries is copied in a few cycles.
  typedef enum logic [2:0] {
    RF_IDLE,
    RF_HEAD,
    RF_HEAD_CAP,
    RF_PICK,
    RF_READ,
    RF_CAP,
    RF_WRITE,
    RF_LAST
  } refill_e;

  refill_e state_q;
  logic [GATE_W-1:0] gate_q;
  logic [SG_ENTRY_W-1:0] entry_q;
  logic [ENTRIES-1:0] left_q;
  logic [ENTRIES-1:0] mask_q;
  gentry_t head_q;
  gentry_t data_q;
  logic [SG_ENTRY_W-1:0] left_first;
  logic share_any;
  logic [GATE_W-1:0] share_pick;

  // ===========================================================================
  // Gate and entry choice
  // ===========================================================================

  always_comb begin
    share_any  = 1'b0;
    share_pick = '0;
    for (int g = GATES - 1; g >= 0; g--) begin
      if (share_i[g]) begin
        share_any  = 1'b1;
        share_pick = GATE_W'(g);
      end
    end
  end

  always_comb begin
    left_first = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (left_q[e]) begin
        left_first = SG_ENTRY_W'(e);
      end
    end
  end

  // ===========================================================================
  // Copy sequence
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RF_IDLE;
      gate_q  <= '0;
      entry_q <= '0;
      left_q  <= '0;
    end else begin
      unique case (state_q)
        RF_IDLE: begin
          if (req_i || share_any) begin
            gate_q  <= req_i ? gate_i : share_pick;
            entry_q <= '0;
            state_q <= RF_HEAD;
          end
        end
        RF_HEAD:  if (lr_gnt_i) state_q <= RF_HEAD_CAP;
        RF_HEAD_CAP: begin
          left_q  <= lr_mask_i & ~ENTRIES'(1);
          state_q <= RF_PICK;
        end
        RF_PICK: begin
          if (left_q == '0) begin
            entry_q <= '0;
            state_q <= RF_LAST;
          end else begin
            entry_q <= left_first;
            left_q[left_first] <= 1'b0;
            state_q <= RF_READ;
          end
        end
        RF_READ:  if (lr_gnt_i) state_q <= RF_CAP;
        RF_CAP:   state_q <= RF_WRITE;
        RF_WRITE: if (lr_gnt_i) state_q <= RF_PICK;
        RF_LAST:  if (lr_gnt_i) state_q <= RF_IDLE;
        default:  state_q <= RF_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == RF_HEAD_CAP) begin
      head_q <= lr_rdata_i;
      mask_q <= lr_mask_i;
    end
    if (state_q == RF_CAP) begin
      data_q <= lr_rdata_i;
    end
  end

  // ===========================================================================
  // List RAM requests
  // ===========================================================================

  always_comb begin
    lr_req_o   = (state_q == RF_HEAD) || (state_q == RF_READ) || (state_q == RF_WRITE) ||
        (state_q == RF_LAST);
    lr_we_o = (state_q == RF_WRITE) || (state_q == RF_LAST);
    lr_addr_o = {lr_we_o ? !oper_bank_i[gate_q] : oper_bank_i[gate_q], gate_q, entry_q};
    lr_wdata_o = (state_q == RF_LAST) ? head_q : data_q;
    lr_mask_o = mask_q;
    done_o = '0;
    if (state_q == RF_LAST && lr_gnt_i) begin
      done_o[gate_q] = 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_copy_shared :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q != RF_IDLE) |-> share_i[gate_q])
  else $error("sdr_psfp_grefill: copy of a gate whose admin list is its own");

  a_host_shared :
  assert property (@(posedge clk) disable iff (!rst_n) req_i |-> share_i[gate_i])
  else $error("sdr_psfp_grefill: host waits for a copy of a gate that needs none");

  a_copy_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == RF_READ) |-> mask_q[entry_q] && (entry_q != '0))
  else $error("sdr_psfp_grefill: copy of an entry that was never written");
`endif

endmodule
