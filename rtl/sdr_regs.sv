// =============================================================================
// sdr_regs.sv : register file, commit engine and counters
// =============================================================================

module sdr_regs
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter int unsigned NLANES = 4 + CFG.num_ports,
    parameter type axil_req_t = sdr_axil_req_t,
    parameter type axil_rsp_t = sdr_axil_rsp_t
) (
    input  logic                                 clk,
    input  logic                                 core_rst_n,
    input  logic                                 host_rst_n,
    input  logic                                 core_fence_i,
    input  logic                                 host_fence_i,
    // host
    input  axil_req_t                            axil_req_i,
    output axil_rsp_t                            axil_rsp_o,
    output logic                                 irq_o,
    // initialization
    output logic                                 init_done_o,
    input  logic                                 core_ready_i,
    // configuration and time
    output sdr_rcfg_t                            rcfg_o,
    output sdr_tctl_t                            tctl_o,
    input  sdr_now_t                             now_i,
    // commit token
    output logic                                 commit_req_o,
    input  logic                                 commit_ack_i,
    input  logic                                 commit_done_i,
    // FDB staging and host reads
    output logic                                 fdb_stage_valid_o,
    input  logic                                 fdb_stage_ready_i,
    output sdr_stage_t                           fdb_stage_o,
    output logic                                 fdb_hrd_valid_o,
    input  logic                                 fdb_hrd_ready_i,
    output sdr_tbl_rd_req_t                      fdb_hrd_o,
    input  logic                                 fdb_hrd_rsp_valid_i,
    input  sdr_tbl_rd_rsp_t                      fdb_hrd_rsp_i,
    // status and count events
    input  logic            [SDR_CELL_CNT_W-1:0] free_cells_i,
    input  sdr_cnt_evt_t    [        NLANES-1:0] cnt_i
);

  localparam int unsigned AW = SDR_AXIL_ADDR_W;
  localparam int unsigned DW = SDR_AXIL_DATA_W;
  localparam int unsigned HOLD_W = SDR_TBL_DATA_W - DW;
  localparam int unsigned NPORTS = CFG.num_ports;
  localparam logic [31:0] NS_PER_SEC = 32'd1_000_000_000;

  // ===========================================================================
  // Host side
  // ===========================================================================

  logic creq_valid;
  logic creq_ready;
  logic creq_we;
  logic [AW-1:0] creq_addr;
  logic [DW-1:0] creq_wdata;
  logic [HOLD_W-1:0] creq_hold;
  logic crsp_valid;
  logic [DW-1:0] crsp_rdata;
  logic crsp_stage_full;
  logic crsp_commit_busy;
  logic crsp_bad_value;
  logic [SDR_SEC_W-1:0] crsp_latch;
  logic commit_busy;
  logic commit_done;
  logic learn_fail;

  sdr_regs_axil #(
      .CFG       (CFG),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_axil (
      .clk               (clk),
      .rst_n             (host_rst_n),
      .host_fence_i      (host_fence_i),
      .core_fence_i      (core_fence_i),
      .axil_req_i        (axil_req_i),
      .axil_rsp_o        (axil_rsp_o),
      .irq_o             (irq_o),
      .core_ready_i      (core_ready_i),
      .core_busy_i       (commit_busy),
      .core_done_i       (commit_done),
      .core_learn_fail_i (learn_fail),
      .creq_valid_o      (creq_valid),
      .creq_ready_i      (creq_ready),
      .creq_we_o         (creq_we),
      .creq_addr_o       (creq_addr),
      .creq_wdata_o      (creq_wdata),
      .creq_hold_o       (creq_hold),
      .crsp_valid_i      (crsp_valid),
      .crsp_rdata_i      (crsp_rdata),
      .crsp_latch_i      (crsp_latch),
      .crsp_stage_full_i (crsp_stage_full),
      .crsp_commit_busy_i(crsp_commit_busy),
      .crsp_bad_value_i  (crsp_bad_value)
  );

  // ===========================================================================
  // Core-side access engine
  // ===========================================================================

  typedef enum logic [2:0] {
    ENG_IDLE,
    ENG_EXEC,
    ENG_COUNTER,
    ENG_TABLE_REQ,
    ENG_TABLE_RSP,
    ENG_MARKER,
    ENG_TIME
  } eng_state_e;

  eng_state_e eng_q;
  logic orphan_q;
  logic acc_we_q;
  logic [AW-1:0] acc_addr_q;
  logic [DW-1:0] acc_wdata_q;
  logic [HOLD_W-1:0] acc_hold_q;
  logic accept;
  logic respond;
  logic [DW-1:0] rsp_data;
  logic rsp_stage_full;
  logic rsp_commit_busy;
  logic rsp_bad_value;
  logic [SDR_SEC_W-1:0] rsp_latch;
  logic [SDR_SEC_W-1:0] rsp_latch_q;
  logic rsp_valid_q;
  logic [DW-1:0] rsp_data_q;
  logic [2:0] rsp_err_q;

  // address classes
  logic is_global;
  logic is_port;
  logic is_counter;
  logic is_table;
  logic [SDR_PORT_W-1:0] acc_port;
  logic [3:0] port_reg;
  logic [4:0] cnt_id;
  logic cnt_high;

  assign is_global = (acc_addr_q[AW-1:12] == '0);
  assign is_port = (acc_addr_q[AW-1:12] == 'h01);
  assign is_counter = (acc_addr_q[AW-1:16] == 4'h1);
  assign is_table = (acc_addr_q[AW-1:17] == 3'b001);
  assign acc_port = is_port ? SDR_PORT_W'(acc_addr_q[11:6]) : SDR_PORT_W'(acc_addr_q[15:8]);
  assign port_reg = acc_addr_q[5:2];
  assign cnt_id = acc_addr_q[7:3];
  assign cnt_high = acc_addr_q[2];

  // host strobes are ignored while the host side is fenced
  assign creq_ready = (eng_q == ENG_IDLE) && !core_fence_i;
  assign accept = creq_valid && creq_ready && !host_fence_i;

  // counter reads, with the high word latched by a low-word read
  logic cnt_rd_req;
  logic cnt_rsp_valid;
  logic [2*SDR_CNT_W-1:0] cnt_rsp;
  logic [SDR_CNT_W-1:0] cnt_value;

  assign cnt_value = cnt_id[0] ? cnt_rsp[SDR_CNT_W+:SDR_CNT_W] : cnt_rsp[SDR_CNT_W-1:0];

  // time commands
  logic time_busy_q;
  logic step_ok_q;
  logic set_ok_q;
  logic time_cmd_ok;

  // commit engine hooks
  logic commit_start;
  logic marker_pending;
  logic stage_full;
  logic [31:0] version;
  logic stage_push;
  logic map_we;
  logic [NPORTS-1:0][SDR_NUM_CLASSES-1:0] map_staged;
  logic [NPORTS-1:0][SDR_NUM_CLASSES-1:0] map_oper;

  assign time_cmd_ok = !(acc_wdata_q[0] && acc_wdata_q[1])
      && (!acc_wdata_q[0] || step_ok_q) && (!acc_wdata_q[1] || set_ok_q);

  logic time_issue;

  assign time_issue = (eng_q == ENG_TIME) && !time_busy_q;

  always_comb begin
    respond         = 1'b0;
    rsp_stage_full  = 1'b0;
    rsp_commit_busy = 1'b0;
    rsp_bad_value   = 1'b0;
    cnt_rd_req      = 1'b0;
    commit_start    = 1'b0;
    stage_push      = 1'b0;
    unique case (eng_q)
      ENG_EXEC: begin
        if (is_counter) begin
          cnt_rd_req = 1'b1;
        end else if (is_table) begin
          if (acc_we_q) begin
            respond        = 1'b1;
            rsp_stage_full = stage_full;
            stage_push     = !stage_full;
          end
        end else if (acc_we_q && acc_addr_q == AW'('h10) && acc_wdata_q[0]) begin
          if (commit_busy) begin
            respond         = 1'b1;
            rsp_commit_busy = 1'b1;
          end else begin
            commit_start = 1'b1;
          end
        end else if (acc_we_q && acc_addr_q == AW'('h7C) && acc_wdata_q[1:0] != 2'b00) begin
          respond       = !time_cmd_ok;
          rsp_bad_value = !time_cmd_ok;
        end else begin
          respond = 1'b1;
        end
      end
      ENG_COUNTER: respond = cnt_rsp_valid;
      ENG_TABLE_RSP: respond = fdb_hrd_rsp_valid_i;
      ENG_MARKER: respond = !marker_pending;
      ENG_TIME: respond = time_issue;
      default: ;
    endcase
  end

  // a time command waits here while the previous one is still landing
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      eng_q       <= ENG_IDLE;
      orphan_q    <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_err_q   <= '0;
    end else begin
      rsp_valid_q <= 1'b0;
      if (host_fence_i && eng_q != ENG_IDLE) begin
        orphan_q <= 1'b1;
      end
      unique case (eng_q)
        ENG_IDLE: begin
          if (accept) begin
            eng_q    <= ENG_EXEC;
            orphan_q <= 1'b0;
          end
        end
        ENG_EXEC: begin
          if (cnt_rd_req) begin
            eng_q <= ENG_COUNTER;
          end else if (commit_start) begin
            eng_q <= ENG_MARKER;
          end else if (is_table && !acc_we_q) begin
            eng_q <= ENG_TABLE_REQ;
          end else if (!respond) begin
            eng_q <= ENG_TIME;
          end
        end
        ENG_TABLE_REQ: begin
          if (fdb_hrd_ready_i) begin
            eng_q <= ENG_TABLE_RSP;
          end
        end
        default: ;
      endcase
      if (respond) begin
        eng_q       <= ENG_IDLE;
        rsp_valid_q <= !orphan_q && !host_fence_i;
        rsp_err_q   <= {rsp_bad_value, rsp_commit_busy, rsp_stage_full};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      acc_we_q    <= creq_we;
      acc_addr_q  <= creq_addr;
      acc_wdata_q <= creq_wdata;
      acc_hold_q  <= creq_hold;
    end
    if (respond) begin
      rsp_data_q  <= rsp_data;
      rsp_latch_q <= rsp_latch;
    end
  end

  assign crsp_valid = rsp_valid_q && !host_fence_i;
  assign crsp_rdata = rsp_data_q;
  assign crsp_latch = rsp_latch_q;
  assign {crsp_bad_value, crsp_commit_busy, crsp_stage_full} = rsp_err_q;

  // table requests
  assign fdb_hrd_valid_o = (eng_q == ENG_TABLE_REQ);
  assign fdb_hrd_o = '{tbl: '0, index: SDR_TBL_INDEX_W'(acc_addr_q[16:4])};

  // ===========================================================================
  // Register file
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
  sdr_tctl_t tctl_q;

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

  logic reg_write;
  logic port_write;
  logic [DW-1:0] wdata;

  assign reg_write = (eng_q == ENG_EXEC) && acc_we_q && is_global;
  assign port_write = (eng_q == ENG_EXEC) && acc_we_q && is_port;
  assign wdata = acc_wdata_q;
  // the CPU port has no preemptable side
  assign map_we = port_write && (port_reg == 4'hC) && (acc_port != SDR_PORT_W'(CFG.cpu_port));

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

  // global registers
  logic signed [31:0] adj_value;

  assign adj_value = signed'(wdata);

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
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
        unique case (acc_addr_q[11:0])
          12'h030: max_frame_len_q <= (wdata[11:0] > 12'd2048) ? 12'd2048 : wdata[11:0];
          12'h034: rtag_etype_q <= wdata[15:0];
          12'h038: aging_period_q <= wdata;
          12'h03C: pool_limit_q <= wdata[SDR_CELL_CNT_W-1:0];
          12'h040: pcp_class_q <= wdata[23:0];
          12'h050: incr_frac_q <= wdata;
          12'h054: begin
            incr_ns_q      <= wdata[7:0];
            tctl_q.incr_we <= 1'b1;
            tctl_q.incr    <= {wdata[7:0], incr_frac_q};
          end
          12'h070: begin
            adj_ns_q  <= wdata;
            step_ok_q <= (adj_value < 32'sd1_000_000_000) && (adj_value > -32'sd1_000_000_000);
            set_ok_q  <= (wdata < NS_PER_SEC);
          end
          12'h074: adj_sec_lo_q <= wdata;
          12'h078: adj_sec_hi_q <= wdata[15:0];
          default: ;
        endcase
      end

      // time command, issued once the previous one has landed
      if (time_issue) begin
        time_busy_q     <= 1'b1;
        tctl_q.step     <= wdata[0];
        tctl_q.set      <= wdata[1];
        tctl_q.step_ns  <= adj_ns_q[SDR_NS_W:0];
        tctl_q.step_sec <= {adj_sec_hi_q, adj_sec_lo_q};
        tctl_q.set_ns   <= adj_ns_q[SDR_NS_W-1:0];
        tctl_q.set_sec  <= {adj_sec_hi_q, adj_sec_lo_q};
      end else if (now_i.step) begin
        time_busy_q <= 1'b0;
      end

      if (commit_done) begin
        commit_time_q <= now_i.sched;
      end
    end
  end

  // port registers
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int p = 0; p < NPORTS; p++) begin
        port_q[p] <= port_reset(SDR_PORT_W'(p));
      end
    end else if (port_write) begin
      for (int p = 0; p < NPORTS; p++) begin
        if (acc_port == SDR_PORT_W'(p)) begin
          unique case (port_reg)
            4'h0: begin
              port_q[p].pvid       <= wdata[11:0];
              port_q[p].def_pcp    <= wdata[14:12];
              port_q[p].learn_en   <= wdata[16];
              port_q[p].vlan_strip <= wdata[17];
            end
            4'h1: begin
              port_q[p].rx_latency_ns <= wdata[15:0];
              port_q[p].tx_latency_ns <= wdata[31:16];
            end
            4'h2: port_q[p].ingress_limit <= wdata[SDR_CELL_CNT_W-1:0];
            4'h3: port_q[p].egress_limit <= wdata[SDR_CELL_CNT_W-1:0];
            4'hE: port_q[p].ps_per_byte <= wdata[15:0];
            default: begin
              if (port_reg >= 4'h4 && port_reg <= 4'hB) begin
                port_q[p].class_limit[port_reg-4'h4] <= wdata[SDR_CELL_CNT_W-1:0];
              end
            end
          endcase
        end
      end
    end
  end

  // read data
  always_comb begin
    rsp_data = '0;
    unique case (eng_q)
      ENG_COUNTER: rsp_data = cnt_high ? cnt_value[63:32] : cnt_value[31:0];
      ENG_TIME: rsp_data = '0;
      ENG_TABLE_RSP: rsp_data = fdb_hrd_rsp_i.data[32*acc_addr_q[3:2]+:32];
      ENG_EXEC: begin
        if (is_port) begin
          unique case (port_reg)
            4'h0: begin
              rsp_data = {
                14'd0,
                port_q[acc_port].vlan_strip,
                port_q[acc_port].learn_en,
                1'b0,
                port_q[acc_port].def_pcp,
                port_q[acc_port].pvid
              };
            end
            4'h1: rsp_data = {port_q[acc_port].tx_latency_ns, port_q[acc_port].rx_latency_ns};
            4'h2: rsp_data = DW'(port_q[acc_port].ingress_limit);
            4'h3: rsp_data = DW'(port_q[acc_port].egress_limit);
            4'hC:
            rsp_data = (acc_port == SDR_PORT_W'(CFG.cpu_port)) ? '0 : DW'(map_staged[acc_port]);
            4'hD: rsp_data = (acc_port == SDR_PORT_W'(CFG.cpu_port)) ? '0 : DW'(map_oper[acc_port]);
            4'hE: rsp_data = DW'(port_q[acc_port].ps_per_byte);
            default: rsp_data = DW'(port_q[acc_port].class_limit[3'(port_reg-4'h4)]);
          endcase
        end else begin
          unique case (acc_addr_q[11:0])
            12'h018: rsp_data = version;
            12'h030: rsp_data = DW'(max_frame_len_q);
            12'h034: rsp_data = DW'(rtag_etype_q);
            12'h038: rsp_data = aging_period_q;
            12'h03C: rsp_data = DW'(pool_limit_q);
            12'h040: rsp_data = DW'(pcp_class_q);
            12'h044: rsp_data = DW'(free_cells_i);
            12'h050: rsp_data = incr_frac_q;
            12'h054: rsp_data = DW'(incr_ns_q);
            12'h058: rsp_data = DW'(now_i.ns);
            12'h064: rsp_data = now_i.sched[31:0];
            12'h070: rsp_data = adj_ns_q;
            12'h074: rsp_data = adj_sec_lo_q;
            12'h078: rsp_data = DW'(adj_sec_hi_q);
            12'h080: rsp_data = now_i.mono[31:0];
            12'h088: rsp_data = commit_time_q[31:0];
            default: rsp_data = '0;
          endcase
        end
      end
      default: ;
    endcase
  end

  // the high word or seconds of the same sample, latched on the host side
  always_comb begin
    rsp_latch = '0;
    if (eng_q == ENG_COUNTER) begin
      rsp_latch = SDR_SEC_W'(cnt_value[63:32]);
    end else begin
      unique case (acc_addr_q[11:0])
        12'h058: rsp_latch = now_i.sec;
        12'h064: rsp_latch = SDR_SEC_W'(now_i.sched[63:32]);
        12'h080: rsp_latch = SDR_SEC_W'(now_i.mono[63:32]);
        12'h088: rsp_latch = SDR_SEC_W'(commit_time_q[63:32]);
        default: ;
      endcase
    end
  end

  assign tctl_o = tctl_q;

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
      rcfg_o.port[p].preempt_map   = map_oper[p];
      rcfg_o.port[p].ps_per_byte   = port_q[p].ps_per_byte;
    end
  end

  // ===========================================================================
  // Commit engine and counters
  // ===========================================================================

  sdr_regs_commit #(
      .CFG(CFG)
  ) u_commit (
      .clk(clk),
      .rst_n(core_rst_n),
      .host_fence_i(host_fence_i),
      .start_i(commit_start),
      .busy_o(commit_busy),
      .marker_pending_o(marker_pending),
      .stage_full_o(stage_full),
      .done_o(commit_done),
      .version_o(version),
      .data_valid_i(stage_push),
      .data_i(
      '{marker: 1'b0, tbl: '0, index: SDR_TBL_INDEX_W'(acc_addr_q[16:4]), data: {acc_hold_q, acc_wdata_q}}
      ),
      .fdb_stage_valid_o(fdb_stage_valid_o),
      .fdb_stage_ready_i(fdb_stage_ready_i),
      .fdb_stage_o(fdb_stage_o),
      .commit_req_o(commit_req_o),
      .commit_ack_i(commit_ack_i),
      .commit_done_i(commit_done_i),
      .map_we_i(map_we),
      .map_port_i(acc_port),
      .map_i(wdata[SDR_NUM_CLASSES-1:0]),
      .map_staged_o(map_staged),
      .map_oper_o(map_oper)
  );

  sdr_regs_cnt #(
      .CFG   (CFG),
      .NLANES(NLANES)
  ) u_cnt (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .init_done_o   (init_done_o),
      .cnt_i         (cnt_i),
      .learn_fail_o  (learn_fail),
      .rd_req_i      (cnt_rd_req),
      .rd_port_i     (acc_port),
      .rd_word_i     (cnt_id[4:1]),
      .rd_rsp_valid_o(cnt_rsp_valid),
      .rd_data_o     (cnt_rsp)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_hrd_held :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      fdb_hrd_valid_o && !fdb_hrd_ready_i |=> fdb_hrd_valid_o && $stable(
      fdb_hrd_o
  ))
  else $error("sdr_regs: table read request withdrawn");
  a_hrd_rsp_expected :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      fdb_hrd_rsp_valid_i |-> (eng_q == ENG_TABLE_RSP))
  else $error("sdr_regs: table read response without a request");
  a_counter_rsp_expected :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      cnt_rsp_valid |-> (eng_q == ENG_COUNTER))
  else $error("sdr_regs: counter response without a request");
  a_time_cmd_single :
  assert property (@(posedge clk) disable iff (!core_rst_n) !(tctl_o.step && tctl_o.set))
  else $error("sdr_regs: step and set issued together");
  a_no_access_fenced :
  assert property (@(posedge clk) disable iff (!core_rst_n) host_fence_i |-> !accept)
  else $error("sdr_regs: host access taken while the host side is fenced");
  a_known :
  assert property (@(posedge clk) disable iff (!core_rst_n) !$isunknown(
      {commit_ack_i, commit_done_i, fdb_stage_ready_i, fdb_hrd_ready_i, fdb_hrd_rsp_valid_i}
  ))
  else $error("sdr_regs: unknown handshake");
`endif

endmodule
