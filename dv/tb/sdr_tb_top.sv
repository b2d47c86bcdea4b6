// =============================================================================
// sdr_tb_top.sv : top-level testbench of the switch core
// =============================================================================

`ifdef SDR_TB_BACKBONE
`define SDR_TB_DUT sdr_switch_backbone
`else
`define SDR_TB_DUT sdr_switch_zone
`endif

module sdr_tb_top;

  import sdr_pkg::*;
  import sdr_tb_pkg::*;

  localparam int unsigned NMAC = TB_CFG.num_mac_ports;

  // ===========================================================================
  // Clock
  // ===========================================================================

  logic clk;

  initial begin
    clk = 1'b0;
    forever begin
      #870 clk = 1'b1;
      #869 clk = 1'b0;
    end
  end

  sdr_tb_if tb_if (.clk(clk));

  // Flops whose reset net starts low see no edge at power-on and clear only at
  // the first clock edge, so assertions wait for the second one.
  initial begin
    $assertoff;
    repeat (2) @(posedge clk);
    $asserton;
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================

  `SDR_TB_DUT u_dut (
      .clk            (clk),
      .rst_core_n     (tb_if.rst_core_n),
      .rst_host_n     (tb_if.rst_host_n),
      .rx_exp_i       (tb_if.rx_exp[NMAC-1:0]),
      .rx_exp_tready_o(tb_if.rx_exp_tready[NMAC-1:0]),
      .rx_pre_i       (tb_if.rx_pre[NMAC-1:0]),
      .rx_pre_tready_o(tb_if.rx_pre_tready[NMAC-1:0]),
      .tx_exp_o       (tb_if.tx_exp[NMAC-1:0]),
      .tx_exp_tready_i(tb_if.tx_exp_tready[NMAC-1:0]),
      .tx_pre_o       (tb_if.tx_pre[NMAC-1:0]),
      .tx_pre_tready_i(tb_if.tx_pre_tready[NMAC-1:0]),
      .hold_req_o     (tb_if.hold_req[NMAC-1:0]),
      .pmac_active_i  (tb_if.pmac_active[NMAC-1:0]),
      .cpu_rx_i       (tb_if.cpu_rx),
      .cpu_rx_tready_o(tb_if.cpu_rx_tready),
      .cpu_tx_o       (tb_if.cpu_tx),
      .cpu_tx_tready_i(tb_if.cpu_tx_tready),
      .axil_req_i     (tb_if.axil_req),
      .axil_rsp_o     (tb_if.axil_rsp),
      .irq_o          (tb_if.irq)
  );

  // unused MAC slots of the smaller build stay quiet
  if (NMAC < SDR_MAX_MAC_PORTS) begin : g_spare
    assign tb_if.rx_exp_tready[SDR_MAX_MAC_PORTS-1:NMAC] = '0;
    assign tb_if.rx_pre_tready[SDR_MAX_MAC_PORTS-1:NMAC] = '0;
    assign tb_if.tx_exp[SDR_MAX_MAC_PORTS-1:NMAC]        = '0;
    assign tb_if.tx_pre[SDR_MAX_MAC_PORTS-1:NMAC]        = '0;
    assign tb_if.hold_req[SDR_MAX_MAC_PORTS-1:NMAC]      = '0;
  end

  // ===========================================================================
  // Test selection
  // ===========================================================================

  initial begin
    string        name;
    int unsigned  seed;
    sdr_tb_report report;
    sdr_tb_env    env;
    sdr_tb_test   test;

    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    report = new(name, seed);
    env    = new(tb_if, report);

    case (name)
      "smoke": begin
        sdr_tb_test_smoke t;
        t    = new(env);
        test = t;
      end
      "learn": begin
        sdr_tb_test_learn t;
        t    = new(env);
        test = t;
      end
      "static": begin
        sdr_tb_test_static t;
        t    = new(env);
        test = t;
      end
      "burst": begin
        sdr_tb_test_burst t;
        t    = new(env);
        test = t;
      end
      "lengths": begin
        sdr_tb_test_lengths t;
        t    = new(env);
        test = t;
      end
      "limits": begin
        sdr_tb_test_limits t;
        t    = new(env);
        test = t;
      end
      "backpressure": begin
        sdr_tb_test_backpressure t;
        t    = new(env);
        test = t;
      end
      "preempt": begin
        sdr_tb_test_preempt t;
        t    = new(env);
        test = t;
      end
      "cpu": begin
        sdr_tb_test_cpu t;
        t    = new(env);
        test = t;
      end
      "reset_core": begin
        sdr_tb_test_reset_core t;
        t    = new(env);
        test = t;
      end
      "reset_host": begin
        sdr_tb_test_reset_host t;
        t    = new(env);
        test = t;
      end
      "commit_reset": begin
        sdr_tb_test_commit_reset t;
        t    = new(env);
        test = t;
      end
      "throughput": begin
        sdr_tb_test_throughput t;
        t    = new(env);
        test = t;
      end
      "latency": begin
        sdr_tb_test_latency t;
        t    = new(env);
        test = t;
      end
      "commit_drain": begin
        sdr_tb_test_commit_drain t;
        t    = new(env);
        test = t;
      end
      "reset_cut": begin
        sdr_tb_test_reset_cut t;
        t    = new(env);
        test = t;
      end
      "reset_fence": begin
        sdr_tb_test_reset_fence t;
        t    = new(env);
        test = t;
      end
      "gate_random": begin
        sdr_tb_test_gate_random t;
        t    = new(env);
        test = t;
      end
      "gate_dense_list": begin
        sdr_tb_test_gate_dense_list t;
        t    = new(env);
        test = t;
      end
      "gate_shared_close": begin
        sdr_tb_test_gate_shared_close t;
        t    = new(env);
        test = t;
      end
      "gate_express_window": begin
        sdr_tb_test_gate_express_window t;
        t    = new(env);
        test = t;
      end
      "gate_preempt_push": begin
        sdr_tb_test_gate_preempt_push t;
        t    = new(env);
        test = t;
      end
      "gate_express_close": begin
        sdr_tb_test_gate_express_close t;
        t    = new(env);
        test = t;
      end
      "gate_hold_rest": begin
        sdr_tb_test_gate_hold_rest t;
        t    = new(env);
        test = t;
      end
      "gate_change_lead": begin
        sdr_tb_test_gate_change_lead t;
        t    = new(env);
        test = t;
      end
      "gate_past_base": begin
        sdr_tb_test_gate_past_base t;
        t    = new(env);
        test = t;
      end
      "gate_step": begin
        sdr_tb_test_gate_step t;
        t    = new(env);
        test = t;
      end
      "gate_cycle_ext": begin
        sdr_tb_test_gate_cycle_ext t;
        t    = new(env);
        test = t;
      end
      "gate_pending": begin
        sdr_tb_test_gate_pending t;
        t    = new(env);
        test = t;
      end
      "gate_hold_order": begin
        sdr_tb_test_gate_hold_order t;
        t    = new(env);
        test = t;
      end
      "gate_short_takeover": begin
        sdr_tb_test_gate_short_takeover t;
        t    = new(env);
        test = t;
      end
      "gate_hold_change": begin
        sdr_tb_test_gate_hold_change t;
        t    = new(env);
        test = t;
      end
      "gate_hold_run": begin
        sdr_tb_test_gate_hold_run t;
        t    = new(env);
        test = t;
      end
      "egress_ts": begin
        sdr_tb_test_egress_ts t;
        t    = new(env);
        test = t;
      end
      "cbs_slope": begin
        sdr_tb_test_cbs_slope t;
        t    = new(env);
        test = t;
      end
      "preempt_threshold": begin
        sdr_tb_test_preempt_threshold t;
        t    = new(env);
        test = t;
      end
      "speeds": begin
        sdr_tb_test_speeds t;
        t    = new(env);
        test = t;
      end
      "reconfig": begin
        sdr_tb_test_reconfig t;
        t    = new(env);
        test = t;
      end
      "reconfig_streams": begin
        sdr_tb_test_reconfig_streams t;
        t    = new(env);
        test = t;
      end
      "mcast_threshold": begin
        sdr_tb_test_mcast_threshold t;
        t    = new(env);
        test = t;
      end
      "stream_id": begin
        sdr_tb_test_stream_id t;
        t    = new(env);
        test = t;
      end
      "stream_frer": begin
        sdr_tb_test_stream_frer t;
        t    = new(env);
        test = t;
      end
      "stream_psfp": begin
        sdr_tb_test_stream_psfp t;
        t    = new(env);
        test = t;
      end
      "runt_flood": begin
        sdr_tb_test_runt_flood t;
        t    = new(env);
        test = t;
      end
      "stream_id_spill": begin
        sdr_tb_test_stream_id_spill t;
        t    = new(env);
        test = t;
      end
      "stream_drops": begin
        sdr_tb_test_stream_drops t;
        t    = new(env);
        test = t;
      end
      "stream_meter": begin
        sdr_tb_test_stream_meter t;
        t    = new(env);
        test = t;
      end
      "stream_commit_edges": begin
        sdr_tb_test_stream_commit_edges t;
        t    = new(env);
        test = t;
      end
      "stream_gate_step": begin
        sdr_tb_test_stream_gate_step t;
        t    = new(env);
        test = t;
      end
      "stream_recovery": begin
        sdr_tb_test_stream_recovery t;
        t    = new(env);
        test = t;
      end
      "stream_latent": begin
        sdr_tb_test_stream_latent t;
        t    = new(env);
        test = t;
      end
      "commit_recovery": begin
        sdr_tb_test_commit_recovery t;
        t    = new(env);
        test = t;
      end
      "commit_remap": begin
        sdr_tb_test_commit_remap t;
        t    = new(env);
        test = t;
      end
      "stream_gate_ext": begin
        sdr_tb_test_stream_gate_ext t;
        t    = new(env);
        test = t;
      end
      "stream_close_copies": begin
        sdr_tb_test_stream_close_copies t;
        t    = new(env);
        test = t;
      end
      "stream_held_frame": begin
        sdr_tb_test_stream_held_frame t;
        t    = new(env);
        test = t;
      end
      "stream_gate_cancel": begin
        sdr_tb_test_stream_gate_cancel t;
        t    = new(env);
        test = t;
      end
      "preempt_rx_limit": begin
        sdr_tb_test_preempt_rx_limit t;
        t    = new(env);
        test = t;
      end
      "speeds_full": begin
        sdr_tb_test_speeds_full t;
        t    = new(env);
        test = t;
      end
      "stream_gate_past_base": begin
        sdr_tb_test_stream_gate_past_base t;
        t    = new(env);
        test = t;
      end
      "stream_gate_mass": begin
        sdr_tb_test_stream_gate_mass t;
        t    = new(env);
        test = t;
      end
      "stream_gate_min_interval": begin
        sdr_tb_test_stream_gate_min_interval t;
        t    = new(env);
        test = t;
      end
      "stream_gate_spread_change": begin
        sdr_tb_test_stream_gate_spread_change t;
        t    = new(env);
        test = t;
      end
      "stream_gate_near_change": begin
        sdr_tb_test_stream_gate_near_change t;
        t    = new(env);
        test = t;
      end
      "stream_gate_common_base": begin
        sdr_tb_test_stream_gate_common_base t;
        t    = new(env);
        test = t;
      end
      "stream_gate_old_base": begin
        sdr_tb_test_stream_gate_old_base t;
        t    = new(env);
        test = t;
      end
      "stream_gate_base_after_r": begin
        sdr_tb_test_stream_gate_base_after_r t;
        t    = new(env);
        test = t;
      end
      "stream_gate_common_base_4ns": begin
        sdr_tb_test_stream_gate_common_base_4ns t;
        t    = new(env);
        test = t;
      end
      "stream_gate_same_change": begin
        sdr_tb_test_stream_gate_same_change t;
        t    = new(env);
        test = t;
      end
      "reset_commit_access": begin
        sdr_tb_test_reset_commit_access t;
        t    = new(env);
        test = t;
      end
      "mcast_pool": begin
        sdr_tb_test_mcast_pool t;
        t    = new(env);
        test = t;
      end
      "commit_hold": begin
        sdr_tb_test_commit_hold t;
        t    = new(env);
        test = t;
      end
      "commit_hold_worst": begin
        sdr_tb_test_commit_hold_worst t;
        t    = new(env);
        test = t;
      end
      "stream_gate_step_back": begin
        sdr_tb_test_stream_gate_step_back t;
        t    = new(env);
        test = t;
      end
      "reset_host_commit": begin
        sdr_tb_test_reset_host_commit t;
        t    = new(env);
        test = t;
      end
      "line_rate_ready": begin
        sdr_tb_test_line_rate_ready t;
        t    = new(env);
        test = t;
      end
      "gate_long_frame": begin
        sdr_tb_test_gate_long_frame t;
        t    = new(env);
        test = t;
      end
      "gate_rest_two_classes": begin
        sdr_tb_test_gate_rest_two_classes t;
        t    = new(env);
        test = t;
      end
      "gate_rest_sent_class": begin
        sdr_tb_test_gate_rest_sent_class t;
        t    = new(env);
        test = t;
      end
      "gate_rest_second_hold": begin
        sdr_tb_test_gate_rest_second_hold t;
        t    = new(env);
        test = t;
      end
      "gate_rest_overlap": begin
        sdr_tb_test_gate_rest_overlap t;
        t    = new(env);
        test = t;
      end
      "gate_open_priority": begin
        sdr_tb_test_gate_open_priority t;
        t    = new(env);
        test = t;
      end
      "commit_fdb_rate": begin
        sdr_tb_test_commit_fdb_rate t;
        t    = new(env);
        test = t;
      end
      "commit_gate_burst": begin
        sdr_tb_test_commit_gate_burst t;
        t    = new(env);
        test = t;
      end
      "commit_full_rate": begin
        sdr_tb_test_commit_full_rate t;
        t    = new(env);
        test = t;
      end
      "gate_hold_step": begin
        sdr_tb_test_gate_hold_step t;
        t    = new(env);
        test = t;
      end
      "gate_base_far": begin
        sdr_tb_test_gate_base_far t;
        t    = new(env);
        test = t;
      end
      default: begin
        report.fail($sformatf("unknown test %s", name));
      end
    endcase
    if (test != null) test.run();
  end

endmodule
