// =============================================================================
// sdr_sched.sv : per-port dispatch and the dequeue arbiter
// =============================================================================

module sdr_sched
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    localparam int unsigned NMAC = CFG.num_mac_ports,
    localparam int unsigned NPORT = CFG.num_ports,
    localparam int unsigned NCTX = CFG.num_ctx,
    localparam int unsigned NQ = CFG.num_queues
) (
    input  logic                 clk,
    input  logic                 rst_n,
    // only port fields and the maximum frame length of rcfg_i, and the low
    // monotonic time bits of now_i, are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdr_rcfg_t            rcfg_i,
    input  sdr_now_t             now_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [  NQ-1:0] hoq_valid_i,
    input  sdr_hoq_t  [  NQ-1:0] hoq_i,
    input  sdr_gate_t [NMAC-1:0] gate_i,
    input  logic      [NMAC-1:0] pmac_active_i,
    output logic                 deq_valid_o,
    input  logic                 deq_ready_i,
    output sdr_deq_t             deq_o,
    input  logic      [NCTX-1:0] ctx_idle_i,
    input  logic      [NCTX-1:0] tx_done_i,
    output logic      [NMAC-1:0] hold_req_o,
    // a head copy of the port was discarded
    output logic      [NPORT-1:0] discarded_o
);

  localparam int unsigned PORT_IDX_W = (NPORT > 1) ? $clog2(NPORT) : 1;

  // ===========================================================================
  // Elapsed time per cycle
  // ===========================================================================

  logic [15:0] mono_prev_q;
  logic [15:0] mono_step;
  logic [ 7:0] elapsed_q;

  assign mono_step = now_i.mono[15:0] - mono_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mono_prev_q <= '0;
      elapsed_q   <= '0;
    end else begin
      mono_prev_q <= now_i.mono[15:0];
      elapsed_q   <= (mono_step[15:8] != '0) ? 8'hFF : mono_step[7:0];
    end
  end

  // ===========================================================================
  // Port dispatchers
  // ===========================================================================

  logic [NPORT-1:0] req_valid;
  logic [NPORT-1:0] req_pre;
  logic [NPORT-1:0][SDR_CLASS_W-1:0] req_class;
  logic [NPORT-1:0] req_discard;
  logic [NPORT-1:0] grant;
  logic [NPORT-1:0] accept;
  // the CPU port has no MAC merge, so its hold output is left unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NPORT-1:0] port_hold;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar p = 0; p < NPORT; p++) begin : g_port
    localparam bit IS_MAC = (p < NMAC);
    localparam int unsigned EXP_CTX = 2 * p;
    localparam int unsigned PRE_CTX = IS_MAC ? 2 * p + 1 : 2 * p;

    sdr_gate_t port_gate;
    logic port_pmac;

    if (IS_MAC) begin : g_mac
      assign port_gate = gate_i[p];
      assign port_pmac = pmac_active_i[p];
    end else begin : g_cpu
      assign port_gate = '{
              open: '1,
              ttc: '1,
              ttc_final: '1,
              hold_close: '0,
              hold: 1'b0,
              takeover: 1'b0,
              cycle_start: 1'b0,
              window: '1,
              hold_window: '1
          };
      assign port_pmac = 1'b0;
    end

    sdr_sched_port #(
        .HAS_PRE(IS_MAC)
    ) u_port (
        .clk            (clk),
        .rst_n          (rst_n),
        .port_cfg_i     (rcfg_i.port[p]),
        .max_frame_len_i(rcfg_i.max_frame_len),
        .gate_i         (port_gate),
        .pmac_active_i  (port_pmac),
        .elapsed_ns_i   (elapsed_q),
        .hoq_valid_i    (hoq_valid_i[p*SDR_NUM_CLASSES+:SDR_NUM_CLASSES]),
        .hoq_i          (hoq_i[p*SDR_NUM_CLASSES+:SDR_NUM_CLASSES]),
        .exp_idle_i     (ctx_idle_i[EXP_CTX]),
        .pre_idle_i     (IS_MAC ? ctx_idle_i[PRE_CTX] : 1'b0),
        .exp_done_i     (tx_done_i[EXP_CTX]),
        .pre_done_i     (IS_MAC ? tx_done_i[PRE_CTX] : 1'b0),
        .req_valid_o    (req_valid[p]),
        .req_pre_o      (req_pre[p]),
        .req_class_o    (req_class[p]),
        .req_discard_o  (req_discard[p]),
        .grant_i        (grant[p]),
        .accept_i       (accept[p]),
        .accept_pre_i   (deq_o.ctx[0]),
        .hold_o         (port_hold[p]),
        .discarded_o    (discarded_o[p])
    );
  end

  assign hold_req_o = port_hold[NMAC-1:0];

  // ===========================================================================
  // Dequeue arbiter
  // ===========================================================================

  logic [NPORT-1:0] arb_gnt;
  logic [PORT_IDX_W-1:0] arb_idx;
  logic arb_valid;
  logic deq_load;
  logic [PORT_IDX_W-1:0] deq_port_q;

  assign deq_load = arb_valid && (!deq_valid_o || deq_ready_i);
  assign grant = deq_load ? arb_gnt : '0;

  sdr_rr_arb #(
      .N(NPORT)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (req_valid),
      .take_i     (deq_load),
      .gnt_o      (arb_gnt),
      .gnt_idx_o  (arb_idx),
      .gnt_valid_o(arb_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_valid_o <= 1'b0;
      deq_o       <= '0;
      deq_port_q  <= '0;
    end else if (deq_load) begin
      deq_valid_o <= 1'b1;
      deq_o.queue <= sdr_queue_of(SDR_PORT_W'(arb_idx), req_class[arb_idx]);
      deq_o.ctx   <= sdr_ctx_of(SDR_PORT_W'(arb_idx), req_pre[arb_idx]);
      deq_o.discard <= req_discard[arb_idx];
      deq_port_q  <= arb_idx;
    end else if (deq_ready_i) begin
      deq_valid_o <= 1'b0;
    end
  end

  always_comb begin
    accept = '0;
    accept[deq_port_q] = deq_valid_o && deq_ready_i;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [(1<<SDR_QUEUE_W)-1:0] hoq_valid_ext;
  logic [  (1<<SDR_CTX_W)-1:0] ctx_idle_ext;

  assign hoq_valid_ext = (1 << SDR_QUEUE_W)'(hoq_valid_i);
  assign ctx_idle_ext  = (1 << SDR_CTX_W)'(ctx_idle_i);

  a_deq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid_o && !deq_ready_i |=> deq_valid_o && $stable(
      deq_o
  ))
  else $error("sdr_sched: dequeue request changed while waiting");
  a_deq_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid_o |-> hoq_valid_ext[deq_o.queue])
  else $error("sdr_sched: dequeue of an empty queue");
  a_deq_ctx_idle :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid_o |-> ctx_idle_ext[deq_o.ctx])
  else $error("sdr_sched: dequeue to a busy context");
  a_deq_same_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid_o |-> deq_o.queue[SDR_QUEUE_W-1:SDR_CLASS_W] == deq_o.ctx[SDR_CTX_W-1:1])
  else $error("sdr_sched: queue and context on different ports");
  a_deq_ctx_range :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid_o |-> 32'(deq_o.ctx) < NCTX)
  else $error("sdr_sched: context out of range");
  a_deq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(deq_valid_o))
  else $error("sdr_sched: unknown dequeue valid");
`endif

endmodule
