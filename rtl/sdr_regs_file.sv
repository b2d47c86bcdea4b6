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
    // shadow rows written with their reset values
    output logic                                                init_done_o,
    // access from the engine, strobes valid for one cycle
    input  logic                                                we_i,
    input  logic                                                re_i,
    input  logic      [            AW-1:0]                      addr_i,
    input  logic      [            DW-1:0]                      wdata_i,
    // read data in the cycle after re_i, address held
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
  localparam int unsigned ROW_W = 8;
  localparam int unsigned ROWS = 1 << ROW_W;

  // global register reset values
  localparam logic [SDR_LEN_W-1:0] MAX_FRAME_LEN_RESET = SDR_LEN_W'(1522);
  localparam logic [31:0] AGING_PERIOD_RESET = 32'd28_076_172;
  localparam logic [SDR_CELL_CNT_W-1:0] POOL_LIMIT_RESET = SDR_CELL_CNT_W'(SDR_NUM_CELLS);
  localparam logic [23:0] PCP_CLASS_RESET = 24'hFA_C688;
  localparam logic [SDR_FRAC_W-1:0] INCR_FRAC_RESET = SDR_INCR_DEFAULT[SDR_FRAC_W-1:0];
  localparam logic [7:0] INCR_NS_RESET = SDR_INCR_DEFAULT[SDR_FRAC_W+:8];

  // The port page row holds 16 registers per port. Port 15 exists in no
  // build, so its rows hold the global registers.
  localparam logic [3:0] GLOBAL_ROWS = 4'hF;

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
  logic [SDR_NS_W:0] adj_ns_q;
  logic [31:0] adj_sec_lo_q;
  logic [15:0] adj_sec_hi_q;
  logic [SDR_TIME_W-1:0] commit_time_q;
  logic step_ok_q;
  logic set_ok_q;
  logic time_busy_q;
  sdr_tctl_t tctl_q;
  logic reg_write;
  logic signed [31:0] adj_value;
  logic [SDR_LEN_W-1:0] max_frame_len;

  assign reg_write = we_i && is_global;
  assign adj_value = signed'(wdata_i);
  assign max_frame_len = (wdata_i[11:0] > 12'd2048) ? 12'd2048 : wdata_i[11:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_frame_len_q <= MAX_FRAME_LEN_RESET;
      rtag_etype_q    <= SDR_RTAG_ETYPE_DEFAULT;
      aging_period_q  <= AGING_PERIOD_RESET;
      pool_limit_q    <= POOL_LIMIT_RESET;
      pcp_class_q     <= PCP_CLASS_RESET;
      incr_frac_q     <= INCR_FRAC_RESET;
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
          12'h030: max_frame_len_q <= max_frame_len;
          12'h034: rtag_etype_q <= wdata_i[15:0];
          12'h038: aging_period_q <= wdata_i;
          12'h03C: pool_limit_q <= wdata_i[SDR_CELL_CNT_W-1:0];
          12'h040: pcp_class_q <= wdata_i[23:0];
          12'h050: incr_frac_q <= wdata_i;
          12'h054: begin
            tctl_q.incr_we <= 1'b1;
            tctl_q.incr    <= {wdata_i[7:0], incr_frac_q};
          end
          12'h070: begin
            adj_ns_q  <= wdata_i[SDR_NS_W:0];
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
        tctl_q.step_ns  <= adj_ns_q;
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

  // The configuration flops hold the inverted value. The library's flops
  // with asynchronous reset have an inverted output only, so the inverter
  // that each of them would need to drive its loads goes away.
  port_regs_t [NPORTS-1:0] port_n_q;
  port_regs_t [NPORTS-1:0] port_cfg;
  logic port_write;

  assign port_cfg = ~port_n_q;

  assign port_write = we_i && is_port;

  function automatic port_regs_t port_reset(input logic [3:0] p);
    port_regs_t r;
    logic [15:0] fast;
    fast            = 16'(CFG.port_10g);
    r.pvid          = SDR_VID_W'(1);
    r.def_pcp       = '0;
    r.learn_en      = 1'b1;
    r.vlan_strip    = 1'b0;
    r.rx_latency_ns = '0;
    r.tx_latency_ns = '0;
    r.ingress_limit = SDR_CELL_CNT_W'(SDR_NUM_CELLS);
    r.egress_limit  = SDR_CELL_CNT_W'(SDR_NUM_CELLS);
    r.class_limit   = {SDR_NUM_CLASSES{SDR_CELL_CNT_W'(SDR_NUM_CELLS)}};
    r.ps_per_byte   = fast[p] ? 16'd800 : 16'd8000;
    return r;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NPORTS; p++) begin
        port_n_q[p] <= ~port_reset(4'(p));
      end
    end else if (port_write) begin
      for (int p = 0; p < NPORTS; p++) begin
        if (port == SDR_PORT_W'(p)) begin
          unique case (port_reg)
            4'h0: begin
              port_n_q[p].pvid       <= ~wdata_i[11:0];
              port_n_q[p].def_pcp    <= ~wdata_i[14:12];
              port_n_q[p].learn_en   <= ~wdata_i[16];
              port_n_q[p].vlan_strip <= ~wdata_i[17];
            end
            4'h1: begin
              port_n_q[p].rx_latency_ns <= ~wdata_i[15:0];
              port_n_q[p].tx_latency_ns <= ~wdata_i[31:16];
            end
            4'h2: port_n_q[p].ingress_limit <= ~wdata_i[SDR_CELL_CNT_W-1:0];
            4'h3: port_n_q[p].egress_limit <= ~wdata_i[SDR_CELL_CNT_W-1:0];
            4'hE: port_n_q[p].ps_per_byte <= ~wdata_i[15:0];
            default: begin
              if (port_reg >= 4'h4 && port_reg <= 4'hB) begin
                port_n_q[p].class_limit[port_reg-4'h4] <= ~wdata_i[SDR_CELL_CNT_W-1:0];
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

  // inverted like the port registers
  logic [NPORTS-1:0][SDR_NUM_CLASSES-1:0] cbs_en_n_q;
  logic [NPORTS-1:0][SDR_NUM_CLASSES-1:0][SDR_SLOPE_W-1:0] idle_slope_n_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbs_en_n_q     <= '1;
      idle_slope_n_q <= '1;
    end else if (we_i && is_cbs) begin
      for (int p = 0; p < NPORTS; p++) begin
        if (cbs_port == SDR_PORT_W'(p)) begin
          if (addr_i[2]) begin
            idle_slope_n_q[p][cbs_class] <= ~wdata_i[SDR_SLOPE_W-1:0];
          end else begin
            cbs_en_n_q[p][cbs_class] <= ~wdata_i[0];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Read shadow
  // ===========================================================================

  // Reads of the writable registers come from a RAM copy written beside the
  // flops, so no read multiplexer is built over the runtime configuration.
  // The port RAM holds the port page and the global registers, the shaper
  // RAM the shaper page, both in rows {port, addr[5:2]}.
  logic shadow_hit;
  logic shadow_cbs;
  logic [ROW_W-1:0] shadow_row;
  logic [DW-1:0] shadow_mask;
  logic [DW-1:0] shadow_word;

  always_comb begin
    shadow_hit  = 1'b0;
    shadow_cbs  = is_cbs;
    shadow_row  = {addr_i[9:6], addr_i[5:2]};
    shadow_mask = '0;
    if (is_port) begin
      shadow_hit = (port_reg <= 4'hB) || (port_reg == 4'hE);
      unique case (port_reg)
        4'h0: shadow_mask = 32'h0003_7FFF;
        4'h1: shadow_mask = '1;
        4'hE: shadow_mask = 32'h0000_FFFF;
        default: shadow_mask = DW'({SDR_CELL_CNT_W{1'b1}});
      endcase
    end else if (is_cbs) begin
      shadow_hit  = 1'b1;
      shadow_mask = addr_i[2] ? DW'({SDR_SLOPE_W{1'b1}}) : 32'h1;
    end else if (is_global) begin
      shadow_hit = 1'b1;
      unique case (addr_i[11:0])
        12'h030: shadow_row = {GLOBAL_ROWS, 4'h0};
        12'h034: shadow_row = {GLOBAL_ROWS, 4'h1};
        12'h038: shadow_row = {GLOBAL_ROWS, 4'h2};
        12'h03C: shadow_row = {GLOBAL_ROWS, 4'h3};
        12'h040: shadow_row = {GLOBAL_ROWS, 4'h4};
        12'h050: shadow_row = {GLOBAL_ROWS, 4'h5};
        12'h054: shadow_row = {GLOBAL_ROWS, 4'h6};
        12'h070: shadow_row = {GLOBAL_ROWS, 4'h7};
        12'h074: shadow_row = {GLOBAL_ROWS, 4'h8};
        12'h078: shadow_row = {GLOBAL_ROWS, 4'h9};
        default: shadow_hit = 1'b0;
      endcase
      unique case (addr_i[11:0])
        12'h034: shadow_mask = 32'h0000_FFFF;
        12'h03C: shadow_mask = DW'({SDR_CELL_CNT_W{1'b1}});
        12'h040: shadow_mask = 32'h00FF_FFFF;
        12'h054: shadow_mask = 32'h0000_00FF;
        12'h078: shadow_mask = 32'h0000_FFFF;
        default: shadow_mask = '1;
      endcase
    end
  end

  // MAX_FRAME_LEN keeps the value it stores, not the one written
  assign shadow_word = (is_global && addr_i[11:0] == 12'h030) ? DW'(max_frame_len)
      : (wdata_i & shadow_mask);

  // reset sweep
  logic sweep_q;
  logic [ROW_W-1:0] sweep_row_q;
  logic [DW-1:0] sweep_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q     <= 1'b1;
      sweep_row_q <= '0;
    end else if (sweep_q) begin
      sweep_row_q <= sweep_row_q + 1'b1;
      sweep_q     <= (sweep_row_q != ROW_W'(ROWS - 1));
    end
  end

  assign init_done_o = !sweep_q;

  always_comb begin
    port_regs_t r;
    r = port_reset(sweep_row_q[7:4]);
    sweep_word = '0;
    if (sweep_row_q[7:4] == GLOBAL_ROWS) begin
      unique case (sweep_row_q[3:0])
        4'h0: sweep_word = DW'(MAX_FRAME_LEN_RESET);
        4'h1: sweep_word = DW'(SDR_RTAG_ETYPE_DEFAULT);
        4'h2: sweep_word = AGING_PERIOD_RESET;
        4'h3: sweep_word = DW'(POOL_LIMIT_RESET);
        4'h4: sweep_word = DW'(PCP_CLASS_RESET);
        4'h5: sweep_word = DW'(INCR_FRAC_RESET);
        4'h6: sweep_word = DW'(INCR_NS_RESET);
        default: sweep_word = '0;
      endcase
    end else if (32'(sweep_row_q[7:4]) < NPORTS) begin
      unique case (sweep_row_q[3:0])
        4'h0: sweep_word = {14'd0, r.vlan_strip, r.learn_en, 1'b0, r.def_pcp, r.pvid};
        4'h1: sweep_word = {r.tx_latency_ns, r.rx_latency_ns};
        4'h2: sweep_word = DW'(r.ingress_limit);
        4'h3: sweep_word = DW'(r.egress_limit);
        4'hC, 4'hD, 4'hF: sweep_word = '0;
        4'hE: sweep_word = DW'(r.ps_per_byte);
        default: sweep_word = DW'(r.class_limit[3'(sweep_row_q[3:0]-4'h4)]);
      endcase
    end
  end

  // shadow RAMs
  logic port_ram_req;
  logic cbs_ram_req;
  logic [ROW_W-1:0] ram_row;
  logic [DW-1:0] port_ram_wdata;
  logic [DW-1:0] port_ram_rdata;
  logic [DW-1:0] cbs_ram_rdata;

  assign port_ram_req = sweep_q || ((we_i || re_i) && shadow_hit && !shadow_cbs);
  assign cbs_ram_req = sweep_q || ((we_i || re_i) && shadow_hit && shadow_cbs);
  assign ram_row = sweep_q ? sweep_row_q : shadow_row;
  assign port_ram_wdata = sweep_q ? sweep_word : shadow_word;

  sdr_ram_sp #(
      .WIDTH(DW),
      .DEPTH(ROWS)
  ) u_port_ram (
      .clk    (clk),
      .req_i  (port_ram_req),
      .we_i   (sweep_q || we_i),
      .addr_i (ram_row),
      .wdata_i(port_ram_wdata),
      .rdata_o(port_ram_rdata)
  );

  sdr_ram_sp #(
      .WIDTH(DW),
      .DEPTH(ROWS)
  ) u_cbs_ram (
      .clk    (clk),
      .req_i  (cbs_ram_req),
      .we_i   (sweep_q || we_i),
      .addr_i (ram_row),
      .wdata_i(sweep_q ? '0 : shadow_word),
      .rdata_o(cbs_ram_rdata)
  );

  // ===========================================================================
  // Read data and latched high words
  // ===========================================================================

  logic is_cpu_port;
  logic [SDR_NUM_CLASSES-1:0] sel_staged;
  logic [SDR_NUM_CLASSES-1:0] sel_oper;
  logic [DW-1:0] live_rdata;

  assign is_cpu_port = (port == SDR_PORT_W'(CFG.cpu_port));

  always_comb begin
    sel_staged = '0;
    sel_oper   = '0;
    for (int p = 0; p < NPORTS; p++) begin
      if (port == SDR_PORT_W'(p)) begin
        sel_staged = map_staged_i[p];
        sel_oper   = map_oper_i[p];
      end
    end
  end

  // registers that the core changes, read in the response cycle
  always_comb begin
    live_rdata = '0;
    if (is_port) begin
      if (port_reg == 4'hC && !is_cpu_port) begin
        live_rdata = DW'(sel_staged);
      end else if (port_reg == 4'hD && !is_cpu_port) begin
        live_rdata = DW'(sel_oper);
      end
    end else if (is_ts) begin
      live_rdata = {23'd0, ts_overflow_i[ts_port], 3'd0, ts_level_i[ts_port]};
    end else if (is_latent) begin
      live_rdata = latent_q[latent_word];
    end else if (is_global) begin
      unique case (addr_i[11:0])
        12'h018: live_rdata = version_i;
        12'h044: live_rdata = DW'(free_cells_i);
        12'h058: live_rdata = DW'(now_i.ns);
        12'h064: live_rdata = now_i.sched[31:0];
        12'h080: live_rdata = now_i.mono[31:0];
        12'h088: live_rdata = commit_time_q[31:0];
        default: live_rdata = '0;
      endcase
    end
  end

  assign rdata_o = !shadow_hit ? live_rdata : shadow_cbs ? cbs_ram_rdata : port_ram_rdata;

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
      rcfg_o.port[p].pvid          = port_cfg[p].pvid;
      rcfg_o.port[p].def_pcp       = port_cfg[p].def_pcp;
      rcfg_o.port[p].learn_en      = port_cfg[p].learn_en;
      rcfg_o.port[p].vlan_strip    = port_cfg[p].vlan_strip;
      rcfg_o.port[p].rx_latency_ns = port_cfg[p].rx_latency_ns;
      rcfg_o.port[p].tx_latency_ns = port_cfg[p].tx_latency_ns;
      rcfg_o.port[p].ingress_limit = port_cfg[p].ingress_limit;
      rcfg_o.port[p].egress_limit  = port_cfg[p].egress_limit;
      rcfg_o.port[p].class_limit   = port_cfg[p].class_limit;
      rcfg_o.port[p].preempt_map   = map_oper_i[p];
      rcfg_o.port[p].ps_per_byte   = port_cfg[p].ps_per_byte;
      rcfg_o.port[p].cbs_en        = ~cbs_en_n_q[p];
      rcfg_o.port[p].idle_slope    = ~idle_slope_n_q[p];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if (NPORTS > 15) begin : g_global_rows
    $error("sdr_regs_file: port 15 rows hold the global registers");
  end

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
  a_no_access_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_q |-> !we_i && !re_i)
  else $error("sdr_regs_file: access during the reset sweep");
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(we_i && re_i))
  else $error("sdr_regs_file: read and write in one cycle");
  a_read_addr_held :
  assert property (@(posedge clk) disable iff (!rst_n) re_i |=> $stable(addr_i))
  else $error("sdr_regs_file: address changed before the read data");
`endif

endmodule
