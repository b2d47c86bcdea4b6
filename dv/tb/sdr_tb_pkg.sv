// =============================================================================
// sdr_tb_pkg.sv : testbench classes, register map and build constants
// =============================================================================

package sdr_tb_pkg;

  import sdr_pkg::*;

  // ===========================================================================
  // Build
  // ===========================================================================

`ifdef SDR_TB_BACKBONE
  localparam sdr_cfg_t TB_CFG = SDR_CFG_BACKBONE;
  localparam string TB_BUILD = "backbone";
`else
  localparam sdr_cfg_t TB_CFG = SDR_CFG_ZONE;
  localparam string TB_BUILD = "zone";
`endif

  localparam int TB_NMAC = TB_CFG.num_mac_ports;
  localparam int TB_NPORTS = TB_CFG.num_ports;
  localparam int TB_CPU = TB_CFG.cpu_port;
  localparam bit [SDR_MAX_PORTS-1:0] TB_ALL_PORTS = SDR_MAX_PORTS'((1 << TB_NPORTS) - 1);
  localparam longint TB_PERIOD_PS = 1739;
  // the core's own period, which the time base and the MAC models follow
  localparam real TB_MONO_PS = 1739.1304347826087;
  localparam bit [1:0] TB_RESP_ABORTED = 2'b11;
  localparam real TB_INCR_NS = 1.0 + real'(32'hBD37_A6F5) / 4294967296.0;
  localparam longint TB_TS_SLACK_NS = 12;
  localparam int TB_RESET_ENTRY_EDGES = 5;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam bit [19:0] TB_REG_ID = 20'h0_0000;
  localparam bit [19:0] TB_REG_BUILD = 20'h0_0004;
  localparam bit [19:0] TB_REG_STATUS = 20'h0_0008;
  localparam bit [19:0] TB_REG_COMMIT_CTRL = 20'h0_0010;
  localparam bit [19:0] TB_REG_COMMIT_STATUS = 20'h0_0014;
  localparam bit [19:0] TB_REG_CONFIG_VERSION = 20'h0_0018;
  localparam bit [19:0] TB_REG_CONFIG_LEAD = 20'h0_001C;
  localparam bit [19:0] TB_REG_IRQ_STATUS = 20'h0_0020;
  localparam bit [19:0] TB_REG_IRQ_MASK = 20'h0_0024;
  localparam bit [19:0] TB_REG_ERR_STATUS = 20'h0_0028;
  localparam bit [19:0] TB_REG_MAX_FRAME_LEN = 20'h0_0030;
  localparam bit [19:0] TB_REG_RTAG_ETYPE = 20'h0_0034;
  localparam bit [19:0] TB_REG_AGING_PERIOD = 20'h0_0038;
  localparam bit [19:0] TB_REG_POOL_LIMIT = 20'h0_003C;
  localparam bit [19:0] TB_REG_PCP_CLASS = 20'h0_0040;
  localparam bit [19:0] TB_REG_FREE_CELLS = 20'h0_0044;
  localparam bit [19:0] TB_REG_TIME_NS = 20'h0_0058;
  localparam bit [19:0] TB_REG_PORTS = 20'h0_1000;
  localparam bit [19:0] TB_REG_COUNTERS = 20'h1_0000;
  localparam bit [19:0] TB_REG_FDB = 20'h2_0000;

  localparam int TB_PORT_CTRL = 'h00;
  localparam int TB_PORT_LATENCY = 'h04;
  localparam int TB_PORT_INGRESS_LIMIT = 'h08;
  localparam int TB_PORT_EGRESS_LIMIT = 'h0C;
  localparam int TB_PORT_CLASS_LIMIT = 'h10;
  localparam int TB_PORT_PREEMPT_MAP = 'h30;
  localparam int TB_PORT_PREEMPT_OPER = 'h34;
  localparam int TB_PORT_PS_PER_BYTE = 'h38;

  localparam int TB_CNT_RX_FRAMES = 0;
  localparam int TB_CNT_RX_BYTES = 1;
  localparam int TB_CNT_TX_FRAMES = 2;
  localparam int TB_CNT_TX_BYTES = 3;
  localparam int TB_CNT_LEARN_FAIL = 4;
  localparam int TB_CNT_DROP = 8;

  function automatic string counter_name(int id);
    sdr_drop_e drop;
    case (id)
      TB_CNT_RX_FRAMES:  return "RX_FRAMES";
      TB_CNT_RX_BYTES:   return "RX_BYTES";
      TB_CNT_TX_FRAMES:  return "TX_FRAMES";
      TB_CNT_TX_BYTES:   return "TX_BYTES";
      TB_CNT_LEARN_FAIL: return "LEARN_FAIL";
      default: begin
        drop = sdr_drop_e'(id - TB_CNT_DROP);
        return drop.name();
      end
    endcase
  endfunction

  typedef virtual sdr_tb_if sdr_tb_vif;

  // ===========================================================================
  // Classes
  // ===========================================================================

  `include "sdr_tb_report.svh"
  `include "sdr_tb_axil_op.svh"
  `include "sdr_tb_outcome.svh"
  `include "sdr_tb_frame.svh"
  `include "sdr_tb_stream_clock.svh"
  `include "sdr_tb_stream_model.svh"
  `include "sdr_tb_stream_meters.svh"
  `include "sdr_tb_model.svh"
  `include "sdr_tb_reconf_hook.svh"
  `include "sdr_tb_scoreboard.svh"
  `include "sdr_tb_gate_probe_log.svh"
  `include "sdr_tb_release_log.svh"
  `include "sdr_tb_gate_list.svh"
  `include "sdr_tb_gate_model.svh"
  `include "sdr_tb_stream_balance.svh"
  `include "sdr_tb_host.svh"
  `include "sdr_tb_cover.svh"
  `include "sdr_tb_rx_port.svh"
  `include "sdr_tb_tx_port.svh"
  `include "sdr_tb_env.svh"
  `include "sdr_tb_stream_servo.svh"
  `include "sdr_tb_stream_host.svh"
  `include "sdr_tb_test.svh"
  `include "sdr_tb_stream_test.svh"
  `include "sdr_tb_test_smoke.svh"
  `include "sdr_tb_test_learn.svh"
  `include "sdr_tb_test_static.svh"
  `include "sdr_tb_test_burst.svh"
  `include "sdr_tb_test_lengths.svh"
  `include "sdr_tb_test_limits.svh"
  `include "sdr_tb_test_backpressure.svh"
  `include "sdr_tb_test_preempt.svh"
  `include "sdr_tb_test_cpu.svh"
  `include "sdr_tb_test_reset_core.svh"
  `include "sdr_tb_test_reset_host.svh"
  `include "sdr_tb_test_commit_reset.svh"
  `include "sdr_tb_test_throughput.svh"
  `include "sdr_tb_test_latency.svh"
  `include "sdr_tb_test_commit_drain.svh"
  `include "sdr_tb_test_reset_cut.svh"
  `include "sdr_tb_test_reset_fence.svh"
  `include "sdr_tb_test_sched.svh"
  `include "sdr_tb_test_gate_random.svh"
  `include "sdr_tb_test_gate_dense_list.svh"
  `include "sdr_tb_test_gate_shared_close.svh"
  `include "sdr_tb_test_gate_express_window.svh"
  `include "sdr_tb_test_gate_preempt_push.svh"
  `include "sdr_tb_test_gate_express_close.svh"
  `include "sdr_tb_test_gate_hold_rest.svh"
  `include "sdr_tb_test_gate_change_lead.svh"
  `include "sdr_tb_test_gate_past_base.svh"
  `include "sdr_tb_test_gate_step.svh"
  `include "sdr_tb_test_gate_cycle_ext.svh"
  `include "sdr_tb_test_gate_pending.svh"
  `include "sdr_tb_test_gate_hold_order.svh"
  `include "sdr_tb_test_gate_short_takeover.svh"
  `include "sdr_tb_test_gate_hold_change.svh"
  `include "sdr_tb_test_gate_hold_run.svh"
  `include "sdr_tb_test_egress_ts.svh"
  `include "sdr_tb_test_cbs_slope.svh"
  `include "sdr_tb_test_preempt_threshold.svh"
  `include "sdr_tb_test_speeds.svh"
  `include "sdr_tb_reconf_streams.svh"
  `include "sdr_tb_test_reconfig.svh"
  `include "sdr_tb_test_mcast_threshold.svh"
  `include "sdr_tb_test_stream_id.svh"
  `include "sdr_tb_test_stream_frer.svh"
  `include "sdr_tb_test_stream_psfp.svh"
  `include "sdr_tb_test_runt_flood.svh"
  `include "sdr_tb_test_stream_id_spill.svh"
  `include "sdr_tb_test_stream_drops.svh"
  `include "sdr_tb_test_stream_meter.svh"
  `include "sdr_tb_test_stream_commit_edges.svh"
  `include "sdr_tb_test_stream_gate_step.svh"
  `include "sdr_tb_test_stream_recovery.svh"
  `include "sdr_tb_test_stream_latent.svh"
  `include "sdr_tb_test_commit_recovery.svh"
  `include "sdr_tb_test_commit_remap.svh"
  `include "sdr_tb_test_stream_gate_ext.svh"
  `include "sdr_tb_test_stream_close_copies.svh"
  `include "sdr_tb_test_stream_held_frame.svh"
  `include "sdr_tb_test_stream_gate_cancel.svh"
  `include "sdr_tb_test_preempt_rx_limit.svh"
  `include "sdr_tb_test_speeds_full.svh"
  `include "sdr_tb_test_stream_gate_past_base.svh"
  `include "sdr_tb_test_stream_gate_mass.svh"
  `include "sdr_tb_test_stream_gate_min_interval.svh"
  `include "sdr_tb_test_stream_gate_spread_change.svh"
  `include "sdr_tb_test_stream_gate_near_change.svh"
  `include "sdr_tb_test_stream_gate_verdicts.svh"
  `include "sdr_tb_test_stream_gate_common_base.svh"
  `include "sdr_tb_test_stream_gate_old_base.svh"
  `include "sdr_tb_test_stream_gate_base_after_r.svh"
  `include "sdr_tb_test_stream_gate_common_base_4ns.svh"
  `include "sdr_tb_test_stream_gate_same_change.svh"
  `include "sdr_tb_test_reset_commit_access.svh"
  `include "sdr_tb_test_mcast_pool.svh"
  `include "sdr_tb_test_commit_hold.svh"
  `include "sdr_tb_test_commit_hold_worst.svh"
  `include "sdr_tb_test_stream_gate_step_back.svh"
  `include "sdr_tb_test_reset_host_commit.svh"
  `include "sdr_tb_test_line_rate_ready.svh"
  `include "sdr_tb_test_gate_long_frame.svh"
  `include "sdr_tb_test_gate_rest.svh"
  `include "sdr_tb_test_gate_rest_two_classes.svh"
  `include "sdr_tb_test_gate_rest_sent_class.svh"
  `include "sdr_tb_test_gate_rest_second_hold.svh"
  `include "sdr_tb_test_gate_rest_overlap.svh"
  `include "sdr_tb_test_gate_open_priority.svh"
  `include "sdr_tb_commit_rate.svh"
  `include "sdr_tb_test_commit_fdb_rate.svh"
  `include "sdr_tb_test_commit_gate_burst.svh"
  `include "sdr_tb_test_commit_full_rate.svh"
  `include "sdr_tb_test_gate_hold_step.svh"
  `include "sdr_tb_test_gate_base_far.svh"

endpackage
