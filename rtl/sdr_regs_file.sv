// =============================================================================
// sdr_regs_file.sv : core-domain registers and runtime configuration
// =============================================================================

module sdr_regs_file
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    localparam int unsigned AW = SDR_AXIL_ADDR_W,
    localparam int unsigned DW = SDR_AXIL_DATA_W,
    localparam int unsigned NPORTS = CFG.num_ports,
    localparam int unsigned NMAC = CFG.num_mac_ports,
    localparam int unsigned LEVEL_W = 5,
    localparam int unsigned MAC_A = (NMAC > 1) ? $clog2(NMAC) : 1
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    // access from the engine, write strobe valid for one cycle
    input  logic                                                we_i,
    input  logic      [            AW-1:0]                      addr_i,
    input  logic      [            DW-1:0]                      wdata_i,
    output logic      [            DW-1:0]                      rdata_o,
    output logic      [     SDR_NS_W+31:0]                      rlatch_o,
    // time commands
    output logic                                                time_cmd_ok_o,
    output logic                                                time_busy_o,
    input  logic                                                time_issue_i,
    output sdr_tctl_t                                           tctl_o,
    input  sdr_now_t                                            now_i,
    // state shown in registers
    input  logic                                                commit_done_i,
    input  logic      [              31:0]                      version_i,
    input  logic      [SDR_CELL_CNT_W-1:0]                      free_cells_i,
    input  logic      [        NPORTS-1:0][SDR_NUM_CLASSES-1:0] map_staged_i,
    input  logic      [        NPORTS-1:0][SDR_NUM_CLASSES-1:0] map_oper_i,
    input  logic      [          NMAC-1:0][        LEVEL_W-1:0] ts_level_i,
    input  logic      [          NMAC-1:0]                      ts_overflow_i,
    // latent error of one recovery function
    input  logic                                                latent_set_i,
    input  logic      [  SDR_HANDLE_W-2:0]                      latent_index_i,
    output sdr_rcfg_t                                           rcfg_o
);

  localparam logic [31:0] NS_PER_SEC = 32'd1_000_000_000;
  localparam int unsigned LATENT_WORDS = CFG.num_recovery / 32;

  // ===========================================================================
  // Address classes
  // ===========================================================================

  logic is_global;
  logic is_port;
  logic is_cbs;
  logic is_ts;
  logic [SDR_PORT_W-1:0] port;
  logic [SDR_PORT_W-1:0] cbs_port;
  logic [SDR_CLASS_W-1:0] cbs_class;
  logic [MAC_A-1:0] ts_port;
  logic [3:0] port_reg;
  logic [2:0] latent_word;
  logic is_latent;

  assign is_global = (addr_i[AW-1:12] == '0);
  assign is_port = (addr_i[AW-1:12] == 'h01) && !addr_i[11];
  assign is_cbs = (addr_i[AW-1:12] == 'h01) && (addr_i[11:10] == 2'b10);
  assign is_ts = (addr_i[AW-1:12] == 'h01) && (addr_i[11:10] == 2'b11);
  assign port = SDR_PORT_W'(addr_i[10:6]);
  assign cbs_port = addr_i[9:6];
  assign cbs_class = addr_i[5:3];
  assign ts_port = MAC_A'(addr_i[7:4]);
  assign port_reg = addr_i[5:2];
  assign is_latent = is_global && (addr_i[11:5] == 7'b0001_000);
  assign latent_word = addr_i[4:2];

  // ===========================================================================
  // Global registers
  // ===========================================================================

  logic [SDR_LEN_W-1:0] max_frame_len_q;
  logic [SDR_ETYPE_W-1:0] rtag_etype_q;
  logic [31:0] aging_period_q;
  logic [SDR_CELL_CNT_W-1:0] pool_limit_q;
  logic [SDR_NUM_CLASSES-1:0][SDR_CLASS_W-1:0] pcp_class_q;
  logic [SDR_FRAC_W-1:0] incr_frac_q;
  logic [7:0] incr_ns_q;
  logic [31:0] adj_ns_q;
  logic [31:0] adj_sec_lo_q;
  logic [15:0] adj_sec_hi_q;
  logic [SDR_TIME_W-1:0] commit_time_q;
  logic step_ok_q;
  logic set_ok_q;
  logic time_busy_q;
  sdr_tctl_t tctl_q;
  logic reg_write;
  logic signed [31:0] adj_value;

  assign reg_write = we_i && is_global;
  assign adj_value = signed'(wdata_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_frame_len_q <= SDR_LEN_W'(1522);
      rtag_etype_q    <= SDR_RTAG_ETYPE_DEFAULT;
      aging_period_q  <= 32'd28_076_172;
      pool_limit_q    <= SDR_CELL_CNT_W'(SDR_NUM_CELLS);
      pcp_class_q     <= 24'hFA_C688;
      incr_frac_q     <= SDR_INCR_DEFAULT[SDR_FRAC_W-1:0];
      incr_ns_q       <= SDR_INCR_DEFAULT[SDR_FRAC_W+:8];
      adj_ns_q        <= '0;
      adj_sec_lo_q    <= '0;
      adj_sec_hi_q    <= '0;
      step_ok_q       <= 1'b1;
      set_ok_q        <= 1'b1;
      time_busy_q     <= 1'b0;
      commit_time_q   <= '0;
      tctl_q          <= '0;
    end else begin
      tctl_q.incr_we <= 1'b0;
      tctl_q.step    <= 1'b0;
      tctl_q.set     <= 1'b0;
      if (reg_write) begin
        unique case (addr_i[11:0])
          12'h030: max_frame_len_q <= (wdata_i[11:0] > 12'd2048) ? 12'd2048 : wdata_i[11:0];
          12'h034: rtag_etype_q <= wdata_i[15:0];
          12'h038: aging_period_q <= wdata_i;
          12'h03C: pool_limit_q <= wdata_i[SDR_CELL_CNT_W-1:0];
          12'h040: pcp_class_q <= wdata_i[23:0];
          12'h050: incr_frac_q <= wdata_i;
          12'h054: begin
            incr_ns_q      <= wdata_i[7:0];
            tctl_q.incr_we <= 1'b1;
            tctl_q.incr    <= {wdata_i[7:0], incr_frac_q};
          end
          12'h070: begin
            adj_ns_q  <= wdata_i;
            step_ok_q <= (adj_value < 32'sd1_000_000_000) && (adj_value > -32'sd1_000_000_000);
            set_ok_q  <= (wdata_i < NS_PER_SEC);
          end
          12'h074: adj_sec_lo_q <= wdata_i;
          12'h078: adj_sec_hi_q <= wdata_i[15:0];
          default: ;
        endcase
      end

      // time command, issued once the previous one has landed
      if (time_issue_i) begin
        time_busy_q     <= 1'b1;
        tctl_q.step     <= wdata_i[0];
        tctl_q.set      <= wdata_i[1];
        tctl_q.step_ns  <= adj_ns_q[SDR_NS_W:0];
        tctl_q.step_sec <= {adj_sec_hi_q, adj_sec_lo_q};
        tctl_q.set_ns   <= adj_ns_q[SDR_NS_W-1:0];
        tctl_q.set_sec  <= {adj_sec_hi_q, adj_sec_lo_q};
      end else if (now_i.step) begin
        time_busy_q <= 1'b0;
      end

      if (commit_done_i) begin
        commit_time_q <= now_i.sched;
      end
    end
  end

  assign time_cmd_ok_o = !(wdata_i[0] && wdata_i[1])
      && (!wdata_i[0] || step_ok_q) && (!wdata_i[1] || set_ok_q);
  assign time_busy_o = time_busy_q;
  assign tctl_o = tctl_q;

  // ===========================================================================
  // Latent error status
  // ===========================================================================

  logic [LATENT_WORDS-1:0][31:0] latent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latent_q <= '0;
    end else begin
      for (int k = 0; k < LATENT_WORDS; k++) begin
        for (int i = 0; i < 32; i++) begin
          if (latent_set_i && (latent_index_i == (SDR_HANDLE_W - 1)'(32 * k + i))) begin
            latent_q[k][i] <= 1'b1;
          end else if (reg_write && is_latent && (latent_word == 3'(k)) && wdata_i[i]) begin
            latent_q[k][i] <= 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Port registers
  // ===========================================================================

  typedef struct packed {
    logic [SDR_VID_W-1:0] pvid;
    logic [SDR_PCP_W-1:0] def_pcp;
    logic learn_en;
    logic vlan_strip;
    logic [15:0] rx_latency_ns;
    logic [15:0] tx_latency_ns;
    logic [SDR_CELL_CNT_W-1:0] ingress_limit;
    logic [SDR_CELL_CNT_W-1:0] egress_limit;
    logic [SDR_NUM_CLASSES-1:0][SDR_CELL_CNT_W-1:0] class_limit;
    logic [15:0] ps_per_byte;
  } port_regs_t;

  port_regs_t [NPORTS-1:0] port_q;
  logic port_write;

  assign port_write = we_i && is_port;

  function automatic port_regs_t port_reset(input logic [SDR_PORT_W-1:0] p);
    port_regs_t r;
    r.pvid          = SDR_VID_W'(1);
    r.def_pcp       = '0;
    r.learn_en      = 1'b1;
    r.vlan_strip    = 1'b0;
    r.rx_latency_ns = '0;
    r.tx_latency_ns = '0;
    r.ingress_limit = SDR_CELL_CNT_W'(SDR_NUM_CELLS);
    r.egress_limit  = SDR_CELL_CNT_W'(SDR_NUM_CELLS);
    r.class_limit   = {SDR_NUM_CLASSES{SDR_CELL_CNT_W'(SDR_NUM_CELLS)}};
    r.ps_per_byte   = CFG.port_10g[p] ? 16'd800 : 16'd8000;
    return r;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NPORTS; p++) begin
        port_q[p] <= port_reset(SDR_PORT_W'(p));
      end
    end else if (port_write) begin
      for (int p = 0; p < NPORTS; p++) begin
        if (port == SDR_PORT_W'(p)) begin
          unique case (port_reg)
            4'h0: begin
              port_q[p].pvid       <= wdata_i[11:0];
              port_q[p].def_pcp    <= wdata_i[14:12];
              port_q[p].learn_en   <= wdata_i[16];
              port_q[p].vlan_strip <= wdata_i[17];
            end
            4'h1: begin
              port_q[p].rx_latency_ns <= wdata_i[15:0];
              port_q[p].tx_latency_ns <= wdata_i[31:16];
            end
            4'h2: port_q[p].ingress_limit <= wdata_i[SDR_CELL_CNT_W-1:0];
            4'h3: port_q[p].egress_limit <= wdata_i[SDR_CELL_CNT_W-1:0];
            4'hE: port_q[p].ps_per_byte <= wdata_i[15:0];
            default: begin
              if (port_reg >= 4'h4 && port_reg <= 4'hB) begin
                port_q[p].class_limit[port_reg-4'h4] <= wdata_i[SDR_CELL_CNT_W-1:0];
              end
            end
          endcase
        end
      end
    end
  end

  // ===========================================================================
  // Credit-based shapers
  // ===========================================================================

  logic [NPORTS-1:0][SDR_NUM_CLASSES-1:0] cbs_en_q;
  logic [NPORTS-1:0][SDR_NUM_CLASSES-1:0][SDR_SLOPE_W-1:0] idle_slope_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbs_en_q     <= '0;
      idle_slope_q <= '0;
    end else if (we_i && is_cbs) begin
      for (int p = 0; p < NPORTS; p++) begin
        if (cbs_port == SDR_PORT_W'(p)) begin
          if (addr_i[2]) begin
            idle_slope_q[p][cbs_class] <= wdata_i[SDR_SLOPE_W-1:0];
          end else begin
            cbs_en_q[p][cbs_class] <= wdata_i[0];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Read data and latched high words
  // ===========================================================================

  logic is_cpu_port;
  port_regs_t sel_port;
  logic [SDR_NUM_CLASSES-1:0] sel_staged;
  logic [SDR_NUM_CLASSES-1:0] sel_oper;
  logic [SDR_NUM_CLASSES-1:0][SDR_SLOPE_W-1:0] sel_slope;
  logic [SDR_NUM_CLASSES-1:0] sel_cbs_en;

  assign is_cpu_port = (port == SDR_PORT_W'(CFG.cpu_port));

  // The port is selected once, ahead of the field, because indexing the port
  // array in every field would build one port multiplexer per field.
  always_comb begin
    sel_port   = '0;
    sel_staged = '0;
    sel_oper   = '0;
    sel_slope  = '0;
    sel_cbs_en = '0;
    for (int p = 0; p < NPORTS; p++) begin
      if (port == SDR_PORT_W'(p)) begin
        sel_port   = port_q[p];
        sel_staged = map_staged_i[p];
        sel_oper   = map_oper_i[p];
      end
      if (cbs_port == SDR_PORT_W'(p)) begin
        sel_slope  = idle_slope_q[p];
        sel_cbs_en = cbs_en_q[p];
      end
    end
  end

  always_comb begin
    rdata_o = '0;
    if (is_port) begin
      unique case (port_reg)
        4'h0: begin
          rdata_o = {
            14'd0, sel_port.vlan_strip, sel_port.learn_en, 1'b0, sel_port.def_pcp, sel_port.pvid
          };
        end
        4'h1: rdata_o = {sel_port.tx_latency_ns, sel_port.rx_latency_ns};
        4'h2: rdata_o = DW'(sel_port.ingress_limit);
        4'h3: rdata_o = DW'(sel_port.egress_limit);
        4'hC: rdata_o = is_cpu_port ? '0 : DW'(sel_staged);
        4'hD: rdata_o = is_cpu_port ? '0 : DW'(sel_oper);
        4'hE: rdata_o = DW'(sel_port.ps_per_byte);
        4'hF: rdata_o = '0;
        default: rdata_o = DW'(sel_port.class_limit[3'(port_reg-4'h4)]);
      endcase
    end else if (is_cbs) begin
      rdata_o = addr_i[2] ? DW'(sel_slope[cbs_class]) : DW'(sel_cbs_en[cbs_class]);
    end else if (is_ts) begin
      rdata_o = {23'd0, ts_overflow_i[ts_port], 3'd0, ts_level_i[ts_port]};
    end else if (is_latent) begin
      rdata_o = latent_q[latent_word];
    end else begin
      unique case (addr_i[11:0])
        12'h018: rdata_o = version_i;
        12'h030: rdata_o = DW'(max_frame_len_q);
        12'h034: rdata_o = DW'(rtag_etype_q);
        12'h038: rdata_o = aging_period_q;
        12'h03C: rdata_o = DW'(pool_limit_q);
        12'h040: rdata_o = DW'(pcp_class_q);
        12'h044: rdata_o = DW'(free_cells_i);
        12'h050: rdata_o = incr_frac_q;
        12'h054: rdata_o = DW'(incr_ns_q);
        12'h058: rdata_o = DW'(now_i.ns);
        12'h064: rdata_o = now_i.sched[31:0];
        12'h070: rdata_o = adj_ns_q;
        12'h074: rdata_o = adj_sec_lo_q;
        12'h078: rdata_o = DW'(adj_sec_hi_q);
        12'h080: rdata_o = now_i.mono[31:0];
        12'h088: rdata_o = commit_time_q[31:0];
        default: rdata_o = '0;
      endcase
    end
  end

  // the seconds or high word of the same sample, latched on the host side
  always_comb begin
    unique case (addr_i[11:0])
      12'h058: rlatch_o = (SDR_NS_W + 32)'(now_i.sec);
      12'h064: rlatch_o = (SDR_NS_W + 32)'(now_i.sched[63:32]);
      12'h080: rlatch_o = (SDR_NS_W + 32)'(now_i.mono[63:32]);
      12'h088: rlatch_o = (SDR_NS_W + 32)'(commit_time_q[63:32]);
      default: rlatch_o = '0;
    endcase
  end

  // ===========================================================================
  // Runtime configuration
  // ===========================================================================

  always_comb begin
    rcfg_o               = '0;
    rcfg_o.max_frame_len = max_frame_len_q;
    rcfg_o.rtag_etype    = rtag_etype_q;
    rcfg_o.aging_period  = aging_period_q;
    rcfg_o.pool_limit    = pool_limit_q;
    rcfg_o.pcp_class     = pcp_class_q;
    for (int p = 0; p < NPORTS; p++) begin
      rcfg_o.port[p].pvid          = port_q[p].pvid;
      rcfg_o.port[p].def_pcp       = port_q[p].def_pcp;
      rcfg_o.port[p].learn_en      = port_q[p].learn_en;
      rcfg_o.port[p].vlan_strip    = port_q[p].vlan_strip;
      rcfg_o.port[p].rx_latency_ns = port_q[p].rx_latency_ns;
      rcfg_o.port[p].tx_latency_ns = port_q[p].tx_latency_ns;
      rcfg_o.port[p].ingress_limit = port_q[p].ingress_limit;
      rcfg_o.port[p].egress_limit  = port_q[p].egress_limit;
      rcfg_o.port[p].class_limit   = port_q[p].class_limit;
      rcfg_o.port[p].preempt_map   = map_oper_i[p];
      rcfg_o.port[p].ps_per_byte   = port_q[p].ps_per_byte;
      rcfg_o.port[p].cbs_en        = cbs_en_q[p];
      rcfg_o.port[p].idle_slope    = idle_slope_q[p];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_time_cmd_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(tctl_o.step && tctl_o.set))
  else $error("sdr_regs_file: step and set issued together");
  a_port_write_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      we_i && (is_port || is_cbs) |-> (32'(is_port ? port : cbs_port) < NPORTS))
  else $error("sdr_regs_file: write to a port outside the build");
  a_ts_read_range :
  assert property (@(posedge clk) disable iff (!rst_n) we_i && is_ts |-> (32'(ts_port) < NMAC))
  else $error("sdr_regs_file: timestamp register of a port outside the build");
`endif

endmodule
