// =============================================================================
// sdr_gcl.sv : port gate engines and their register region
// =============================================================================

module sdr_gcl
  import sdr_pkg::*;
  import sdr_gcl_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter type UREG_REQ_T = sdr_ureg_req_t,
    parameter type UREG_RSP_T = sdr_ureg_rsp_t,
    localparam int unsigned NMAC = CFG.num_mac_ports
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  sdr_rcfg_t                  rcfg_i,
    input  sdr_now_t                   now_i,
    input  sdr_commit_evt_t            commit_i,
    input  logic                       host_fence_i,
    input  logic                       ureg_valid_i,
    output logic                       ureg_ready_o,
    input  UREG_REQ_T                  ureg_i,
    output logic                       ureg_rsp_valid_o,
    output UREG_RSP_T                  ureg_rsp_o,
    output sdr_bank_stat_t             stat_o,
    output sdr_gate_t       [NMAC-1:0] gate_o
);

  localparam int unsigned PORT_W = $clog2(NMAC);

  // The engines run one cycle ahead, on the schedule time of the next cycle,
  // and register their outputs, so every gate change still lands in the
  // cycle of its time.
  /* verilator lint_off UNUSEDSIGNAL */
  sdr_now_t now_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign now_unused = now_i;
  localparam logic [5:0] REGION = 6'h20;
  localparam logic [31:0] LEAD = 32'(CFG.config_change_lead_ns);

  // ===========================================================================
  // Register access
  // ===========================================================================

  // One access at a time: a port engine answers within a few cycles, or
  // after one list RAM access for a list word.

  logic busy_q;
  logic rsp_valid_q;
  UREG_RSP_T rsp_q;
  logic [PORT_W-1:0] port_q;
  logic [NMAC-1:0] host_valid;
  logic [NMAC-1:0] host_done;
  logic [NMAC-1:0] pending;
  sdr_ureg_rsp_t [NMAC-1:0] host_rsp;
  logic [31:0] interval_q;

  logic [5:0] region;
  logic [PORT_W-1:0] port;
  logic mapped;
  logic interval_we;

  assign region = ureg_i.addr[19:14] - REGION;
  assign port = PORT_W'(region);
  assign mapped = (ureg_i.addr[19:14] >= REGION) && (32'(region) < NMAC);
  assign ureg_ready_o = !busy_q;

  // word 1 of an admin list entry, held for the next word 0 unless the
  // bank is latched
  assign interval_we = ureg_valid_i && !busy_q && mapped && ureg_i.write &&
      (ureg_i.addr[13:11] == 3'b010) && ureg_i.addr[2] &&
      (ureg_i.wdata >= 32'(GCL_MIN_INTERVAL)) && !pending[port];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
      port_q <= '0;
      interval_q <= '0;
    end else begin
      rsp_valid_q <= 1'b0;
      if (interval_we) begin
        interval_q <= ureg_i.wdata;
      end else if (host_fence_i) begin
        interval_q <= '0;
      end

      if (!busy_q && ureg_valid_i) begin
        busy_q <= 1'b1;
        port_q <= port;
        if (!mapped) begin
          rsp_q <= '0;
          rsp_q.err <= SDR_UREG_UNMAPPED;
          rsp_valid_q <= 1'b1;
          busy_q <= 1'b0;
        end
      end else if (busy_q && host_done[port_q]) begin
        rsp_q <= host_rsp[port_q];
        rsp_valid_q <= 1'b1;
        busy_q <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NMAC; p++) begin
      host_valid[p] = ureg_valid_i && !busy_q && mapped && (port == PORT_W'(p));
    end
  end

  assign ureg_rsp_valid_o = rsp_valid_q;
  assign ureg_rsp_o = rsp_q;

  // ===========================================================================
  // Reference times
  // ===========================================================================

  // R = done_time + lead, in two halves, so the engines see done two cycles
  // late. The step path uses the next schedule time plus the lead, two
  // cycles old.

  logic [1:0] done_q;
  logic [31:0] ref_low_q;
  logic ref_carry_q;
  logic [31:0] ref_high_q;
  logic [SDR_TIME_W-1:0] done_ref_q;
  logic [31:0] lead_low_q;
  logic lead_carry_q;
  logic [31:0] lead_high_q;
  logic [SDR_TIME_W-1:0] sched_lead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else begin
      done_q <= {done_q[0], commit_i.done};
    end
  end

  always_ff @(posedge clk) begin
    if (commit_i.done) begin
      {ref_carry_q, ref_low_q} <= {1'b0, commit_i.done_time[31:0]} + {1'b0, LEAD};
      ref_high_q <= commit_i.done_time[63:32];
    end
    if (done_q[0]) begin
      done_ref_q <= {ref_high_q + 32'(ref_carry_q), ref_low_q};
    end

    {lead_carry_q, lead_low_q} <= {1'b0, now_i.sched_next[31:0]} + {1'b0, LEAD};
    lead_high_q <= now_i.sched_next[63:32];
    sched_lead_q <= {lead_high_q + 32'(lead_carry_q), lead_low_q};
  end

  // ===========================================================================
  // Engines
  // ===========================================================================

  logic [NMAC-1:0] bad_bank;
  logic [NMAC-1:0] realign;
  logic [NMAC-1:0] gate_change;

  for (genvar p = 0; p < NMAC; p++) begin : g_port

    // Search span: the longest frame (2,072 wire bytes, taken as 2.125 x
    // PS_PER_BYTE ns), the dispatch latency and 64 ns for the age of the
    // time to close, and as much again for the room that the rest check of
    // a preemptable frame adds, with 288 bytes (taken as 0.3125 x
    // PS_PER_BYTE ns) for its T(0) and the bytes the MAC merge holds ahead
    // of its wire. A class that stays open that far never holds back a
    // class switch.
    logic [31:0] limit_q;

    always_ff @(posedge clk) begin
      limit_q <= (32'(rcfg_i.port[p].ps_per_byte) << 1) +
          (32'(rcfg_i.port[p].ps_per_byte) >> 2) + (32'(rcfg_i.port[p].ps_per_byte) >> 3) +
          (32'(rcfg_i.port[p].ps_per_byte) >> 4) + (32'(rcfg_i.port[p].tx_latency_ns) << 1) +
          32'd384;
    end

    sdr_gcl_port u_port (
        .clk            (clk),
        .rst_n          (rst_n),
        .sched_i        (now_i.sched_next),
        .step_i         (now_i.step_next),
        .sched_lead_i   (sched_lead_q),
        .limit_i        (limit_q),
        .latch_i        (commit_i.latch),
        .done_i         (done_q[1]),
        .done_ref_i     (done_ref_q),
        .host_fence_i   (host_fence_i),
        .host_valid_i   (host_valid[p]),
        .host_write_i   (ureg_i.write),
        .host_off_i     (ureg_i.addr[13:0]),
        .host_wdata_i   (ureg_i.wdata),
        .host_interval_i(interval_q),
        .host_done_o    (host_done[p]),
        .host_rsp_o     (host_rsp[p]),
        .pending_o      (pending[p]),
        .bad_bank_o     (bad_bank[p]),
        .realign_o      (realign[p]),
        .gate_change_o  (gate_change[p]),
        .gate_o         (gate_o[p])
    );
  end

  assign stat_o.bad_bank = |bad_bank;
  assign stat_o.realign = |realign;
  assign stat_o.gate_change = |gate_change;
  assign stat_o.ref_wait = 1'b0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) ureg_rsp_valid_o |=> !ureg_rsp_valid_o)
  else $error("sdr_gcl: two responses in a row");

  int open_cycles;

  always_ff @(posedge clk) begin
    open_cycles <= busy_q ? open_cycles + 1 : 0;
  end

  a_response_bound :
  assert property (@(posedge clk) disable iff (!rst_n) open_cycles < 60)
  else $error("sdr_gcl: access open for 60 cycles");

  a_known_request :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ureg_valid_i))
  else $error("sdr_gcl: unknown request valid");
`endif

endmodule
