// =============================================================================
// sdr_regs.sv : register file, commit engine and counters
// =============================================================================

module sdr_regs
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter int unsigned NLANES = 6 + CFG.num_ports,
    parameter type axil_req_t = sdr_axil_req_t,
    parameter type axil_rsp_t = sdr_axil_rsp_t,
    parameter type stage_t = sdr_stage_t,
    parameter type hrd_req_t = sdr_tbl_rd_req_t,
    parameter type hrd_rsp_t = sdr_tbl_rd_rsp_t,
    parameter type ureg_req_t = sdr_ureg_req_t,
    parameter type ureg_rsp_t = sdr_ureg_rsp_t,
    localparam int unsigned NMAC = CFG.num_mac_ports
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
    // commit token and commit steps
    output logic                                 commit_req_o,
    input  logic                                 commit_ack_i,
    input  logic                                 commit_done_i,
    output sdr_commit_evt_t                      commit_evt_o,
    // FDB staging and host reads
    output logic                                 fdb_stage_valid_o,
    input  logic                                 fdb_stage_ready_i,
    output stage_t                               fdb_stage_o,
    output logic                                 fdb_hrd_valid_o,
    input  logic                                 fdb_hrd_ready_i,
    output hrd_req_t                             fdb_hrd_o,
    input  logic                                 fdb_hrd_rsp_valid_i,
    input  hrd_rsp_t                             fdb_hrd_rsp_i,
    // stream identification staging and host reads
    output logic                                 sid_stage_valid_o,
    input  logic                                 sid_stage_ready_i,
    output stage_t                               sid_stage_o,
    output logic                                 sid_hrd_valid_o,
    input  logic                                 sid_hrd_ready_i,
    output hrd_req_t                             sid_hrd_o,
    input  logic                                 sid_hrd_rsp_valid_i,
    input  hrd_rsp_t                             sid_hrd_rsp_i,
    // stream filter and meter staging and host reads
    output logic                                 psfp_stage_valid_o,
    input  logic                                 psfp_stage_ready_i,
    output stage_t                               psfp_stage_o,
    output logic                                 psfp_hrd_valid_o,
    input  logic                                 psfp_hrd_ready_i,
    output hrd_req_t                             psfp_hrd_o,
    input  logic                                 psfp_hrd_rsp_valid_i,
    input  hrd_rsp_t                             psfp_hrd_rsp_i,
    // FRER staging and host reads
    output logic                                 frer_stage_valid_o,
    input  logic                                 frer_stage_ready_i,
    output stage_t                               frer_stage_o,
    output logic                                 frer_hrd_valid_o,
    input  logic                                 frer_hrd_ready_i,
    output hrd_req_t                             frer_hrd_o,
    input  logic                                 frer_hrd_rsp_valid_i,
    input  hrd_rsp_t                             frer_hrd_rsp_i,
    // port gate registers
    output logic                                 gcl_ureg_valid_o,
    input  logic                                 gcl_ureg_ready_i,
    output ureg_req_t                            gcl_ureg_o,
    input  logic                                 gcl_ureg_rsp_valid_i,
    input  ureg_rsp_t                            gcl_ureg_rsp_i,
    // port gates take their change times without reference slots
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdr_bank_stat_t                       gcl_stat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // stream gate registers
    output logic                                 sg_ureg_valid_o,
    input  logic                                 sg_ureg_ready_i,
    output ureg_req_t                            sg_ureg_o,
    input  logic                                 sg_ureg_rsp_valid_i,
    input  ureg_rsp_t                            sg_ureg_rsp_i,
    input  sdr_bank_stat_t                       sg_stat_i,
    input  logic                                 stream_blocked_i,
    // status, count events and timestamps
    input  logic            [SDR_CELL_CNT_W-1:0] free_cells_i,
    input  sdr_cnt_evt_t    [        NLANES-1:0] cnt_i,
    output logic                                 cnt_ing_ready_o,
    input  sdr_stat_evt_t                        sf_stat_i,
    input  sdr_stat_evt_t                        rf_stat_i,
    input  sdr_ts_evt_t     [          NMAC-1:0] ts_i
);

  localparam int unsigned AW = SDR_AXIL_ADDR_W;
  localparam int unsigned DW = SDR_AXIL_DATA_W;
  localparam int unsigned HOLD_W = SDR_TBL_DATA_W - DW;
  localparam int unsigned LATCH_W = 32 + SDR_NS_W;
  localparam int unsigned NPORTS = CFG.num_ports;
  localparam int unsigned NLANE = 4;
  localparam int unsigned LANE_W = 2;
  localparam int unsigned ERR_W = 7;
  localparam int unsigned IRQ_W = 9;

  // staging lanes
  localparam logic [LANE_W-1:0] LANE_FDB = 2'd0;
  localparam logic [LANE_W-1:0] LANE_SID = 2'd1;
  localparam logic [LANE_W-1:0] LANE_PSFP = 2'd2;
  localparam logic [LANE_W-1:0] LANE_FRER = 2'd3;

  // ERR_STATUS causes found on the core side
  localparam int unsigned ERR_UNMAPPED = 0;
  localparam int unsigned ERR_STAGE_FULL = 1;
  localparam int unsigned ERR_BANK_LATCHED = 2;
  localparam int unsigned ERR_BAD_WRITE = 4;
  localparam int unsigned ERR_BAD_VALUE = 5;
  localparam int unsigned ERR_COMMIT_BUSY = 6;

  // IRQ_STATUS bits raised by core events
  localparam int unsigned IRQ_LEARN = 3;
  localparam int unsigned IRQ_LATENT = 4;
  localparam int unsigned IRQ_TS_READY = 5;
  localparam int unsigned IRQ_TS_OVERFLOW = 6;
  localparam int unsigned IRQ_GATE_CHANGE = 7;
  localparam int unsigned IRQ_BLOCKED = 8;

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
  logic [ERR_W-1:0] crsp_err;
  logic crsp_latch_valid;
  logic [LATCH_W-1:0] crsp_latch;
  logic commit_busy;
  logic commit_done;
  logic [IRQ_W-1:0] core_irq_q;
  logic [1:0] realign_q;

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
      .core_realign_i    (realign_q),
      .core_irq_i        (core_irq_q),
      .creq_valid_o      (creq_valid),
      .creq_ready_i      (creq_ready),
      .creq_we_o         (creq_we),
      .creq_addr_o       (creq_addr),
      .creq_wdata_o      (creq_wdata),
      .creq_hold_o       (creq_hold),
      .crsp_valid_i      (crsp_valid),
      .crsp_rdata_i      (crsp_rdata),
      .crsp_err_i        (crsp_err),
      .crsp_latch_valid_i(crsp_latch_valid),
      .crsp_latch_i      (crsp_latch)
  );

  // ===========================================================================
  // Core-side access engine
  // ===========================================================================

  typedef enum logic [3:0] {
    ENG_IDLE,
    ENG_EXEC,
    ENG_COUNTER,
    ENG_TABLE_REQ,
    ENG_TABLE_RSP,
    ENG_MARKER,
    ENG_TIME,
    ENG_UREG_REQ,
    ENG_UREG_RSP,
    ENG_TS_POP,
    ENG_FILE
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
  logic [ERR_W-1:0] rsp_err;
  logic rsp_latch_valid;
  logic [LATCH_W-1:0] rsp_latch;
  logic rsp_valid_q;
  logic [DW-1:0] rsp_data_q;
  logic [ERR_W-1:0] rsp_err_q;
  logic rsp_latch_valid_q;
  logic [LATCH_W-1:0] rsp_latch_q;

  // address classes
  logic is_port_page;
  logic is_ts;
  logic is_counter;
  logic is_table;
  logic is_ureg;
  logic ureg_gcl;
  logic [SDR_PORT_W-1:0] reg_port;
  logic cnt_high;

  assign is_port_page = (acc_addr_q[AW-1:12] == 'h01);
  assign is_ts = is_port_page && (acc_addr_q[11:10] == 2'b11);
  assign is_counter = (acc_addr_q[AW-1:16] == 4'h1);
  assign is_table = (acc_addr_q[AW-1:17] == 3'b001) || (acc_addr_q[AW-1:17] == 3'b010);
  assign is_ureg = (acc_addr_q[AW-1:17] == 3'b011) || acc_addr_q[AW-1];
  assign ureg_gcl = (acc_addr_q[AW-1:AW-2] == 2'b10);
  assign reg_port = SDR_PORT_W'(acc_addr_q[10:6]);
  assign cnt_high = acc_addr_q[2];

  // table of an address: lane, table select and entry index
  logic [LANE_W-1:0] tbl_lane;
  logic [SDR_TBL_SEL_W-1:0] tbl_sel;
  logic [SDR_TBL_INDEX_W-1:0] tbl_index;

  always_comb begin
    tbl_lane  = LANE_FRER;
    tbl_sel   = SDR_TBL_RECOVERY;
    tbl_index = SDR_TBL_INDEX_W'(acc_addr_q[11:4]);
    if (acc_addr_q[AW-1:17] == 3'b001) begin
      tbl_lane  = LANE_FDB;
      tbl_sel   = '0;
      tbl_index = SDR_TBL_INDEX_W'(acc_addr_q[16:4]);
    end else if (acc_addr_q[AW-1:15] == 5'b01000) begin
      tbl_lane  = LANE_SID;
      tbl_sel   = '0;
      tbl_index = SDR_TBL_INDEX_W'(acc_addr_q[14:4]);
    end else if (acc_addr_q[AW-1:15] == 5'b01001) begin
      tbl_lane  = LANE_PSFP;
      tbl_sel   = acc_addr_q[14] ? SDR_TBL_METER : SDR_TBL_FILTER;
      tbl_index = SDR_TBL_INDEX_W'(acc_addr_q[12:4]);
    end else if (acc_addr_q[AW-1:13] == 7'b0101000) begin
      tbl_sel   = SDR_TBL_FRER_MAP;
      tbl_index = SDR_TBL_INDEX_W'(acc_addr_q[12:4]);
    end else if (acc_addr_q[AW-1:13] == 7'b0101001) begin
      tbl_sel = SDR_TBL_SEQGEN;
    end
  end

  // recovery function word 0 with an illegal history or path count
  logic [5:0] rcvy_history;
  logic [3:0] rcvy_paths;
  logic rcvy_bad;

  assign rcvy_history = acc_wdata_q[13:8];
  assign rcvy_paths = acc_wdata_q[19:16];
  assign rcvy_bad = (tbl_lane == LANE_FRER) && (tbl_sel == SDR_TBL_RECOVERY)
      && ((acc_wdata_q[0] && (rcvy_history == '0 || rcvy_history > 6'd32))
      || (acc_wdata_q[2] && rcvy_paths < 4'd2));

  // host strobes are ignored while the host side is fenced
  assign creq_ready = (eng_q == ENG_IDLE) && !core_fence_i;
  assign accept = creq_valid && creq_ready && !host_fence_i;

  // hooks into the counters, commit engine, timestamps and register file
  logic cnt_rd_req;
  logic cnt_rsp_valid;
  logic [SDR_CNT_W-1:0] cnt_rsp;
  logic commit_start;
  logic marker_pending;
  logic [NLANE-1:0] stage_full;
  logic stage_push;
  logic map_we;
  logic time_cmd_ok;
  logic time_busy;
  logic time_issue;
  logic ts_pop_req;
  logic ts_pop_valid;
  sdr_ts_evt_t ts_pop;
  logic file_we;
  logic file_re;
  logic file_init_done;
  logic cnt_init_done;
  logic [DW-1:0] file_rdata;
  logic [LATCH_W-1:0] file_latch;
  logic bad_bank;

  assign time_issue = (eng_q == ENG_TIME) && !time_busy;
  assign bad_bank   = gcl_stat_i.bad_bank || sg_stat_i.bad_bank;

  // table read handshakes of the addressed lane
  logic [NLANE-1:0] hrd_ready;
  logic [NLANE-1:0] hrd_rsp_valid;
  hrd_rsp_t [NLANE-1:0] hrd_rsp;
  logic ureg_ready;
  logic ureg_rsp_valid;
  ureg_rsp_t ureg_rsp;

  assign hrd_ready = {frer_hrd_ready_i, psfp_hrd_ready_i, sid_hrd_ready_i, fdb_hrd_ready_i};
  assign hrd_rsp_valid = {
    frer_hrd_rsp_valid_i, psfp_hrd_rsp_valid_i, sid_hrd_rsp_valid_i, fdb_hrd_rsp_valid_i
  };
  assign hrd_rsp = {frer_hrd_rsp_i, psfp_hrd_rsp_i, sid_hrd_rsp_i, fdb_hrd_rsp_i};
  assign ureg_ready = ureg_gcl ? gcl_ureg_ready_i : sg_ureg_ready_i;
  assign ureg_rsp_valid = ureg_gcl ? gcl_ureg_rsp_valid_i : sg_ureg_rsp_valid_i;
  assign ureg_rsp = ureg_gcl ? gcl_ureg_rsp_i : sg_ureg_rsp_i;

  always_comb begin
    respond      = 1'b0;
    rsp_err      = '0;
    cnt_rd_req   = 1'b0;
    commit_start = 1'b0;
    stage_push   = 1'b0;
    ts_pop_req   = 1'b0;
    file_we      = 1'b0;
    file_re      = 1'b0;
    unique case (eng_q)
      ENG_EXEC: begin
        if (is_counter) begin
          cnt_rd_req = 1'b1;
        end else if (is_table) begin
          if (acc_we_q && rcvy_bad) begin
            respond                = 1'b1;
            rsp_err[ERR_BAD_VALUE] = 1'b1;
          end else if (acc_we_q) begin
            respond                 = 1'b1;
            rsp_err[ERR_STAGE_FULL] = stage_full[tbl_lane];
            stage_push              = !stage_full[tbl_lane];
          end
        end else if (is_ureg) begin
          respond = 1'b0;
        end else if (is_ts && !acc_we_q && acc_addr_q[2]) begin
          ts_pop_req = 1'b1;
        end else if (acc_we_q && acc_addr_q == AW'('h10) && acc_wdata_q[0]) begin
          if (commit_busy) begin
            respond                  = 1'b1;
            rsp_err[ERR_COMMIT_BUSY] = 1'b1;
          end else if (bad_bank) begin
            respond                = 1'b1;
            rsp_err[ERR_BAD_VALUE] = 1'b1;
          end else begin
            commit_start = 1'b1;
          end
        end else if (acc_we_q && acc_addr_q == AW'('h7C) && acc_wdata_q[1:0] != 2'b00) begin
          respond                = !time_cmd_ok;
          rsp_err[ERR_BAD_VALUE] = !time_cmd_ok;
        end else if (acc_we_q) begin
          respond = 1'b1;
          file_we = 1'b1;
        end else begin
          file_re = 1'b1;
        end
      end
      ENG_FILE: respond = 1'b1;
      ENG_COUNTER: respond = cnt_rsp_valid;
      ENG_TABLE_RSP: respond = hrd_rsp_valid[tbl_lane];
      ENG_MARKER: respond = !marker_pending;
      ENG_TIME: respond = time_issue;
      ENG_TS_POP: respond = ts_pop_valid;
      ENG_UREG_RSP: begin
        respond = ureg_rsp_valid;
        if (ureg_rsp.err == SDR_UREG_UNMAPPED) begin
          rsp_err[ERR_UNMAPPED] = 1'b1;
        end else if (ureg_rsp.bad_write) begin
          rsp_err[ERR_BAD_WRITE] = 1'b1;
        end else if (ureg_rsp.err == SDR_UREG_LATCHED) begin
          rsp_err[ERR_BANK_LATCHED] = 1'b1;
        end else if (ureg_rsp.err == SDR_UREG_BAD_VALUE) begin
          rsp_err[ERR_BAD_VALUE] = 1'b1;
        end
      end
      default: ;
    endcase
  end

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
          end else if (is_ureg) begin
            eng_q <= ENG_UREG_REQ;
          end else if (ts_pop_req) begin
            eng_q <= ENG_TS_POP;
          end else if (file_re) begin
            eng_q <= ENG_FILE;
          end else if (!respond) begin
            eng_q <= ENG_TIME;
          end
        end
        ENG_TABLE_REQ: begin
          if (hrd_ready[tbl_lane]) begin
            eng_q <= ENG_TABLE_RSP;
          end
        end
        ENG_UREG_REQ: begin
          if (ureg_ready) begin
            eng_q <= ENG_UREG_RSP;
          end
        end
        default: ;
      endcase
      if (respond) begin
        eng_q       <= ENG_IDLE;
        rsp_valid_q <= !orphan_q && !host_fence_i;
        rsp_err_q   <= rsp_err;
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
      rsp_data_q        <= rsp_data;
      rsp_latch_valid_q <= rsp_latch_valid;
      rsp_latch_q       <= rsp_latch;
    end
  end

  assign crsp_valid = rsp_valid_q && !host_fence_i;
  assign crsp_rdata = rsp_data_q;
  assign crsp_err = rsp_err_q;
  assign crsp_latch_valid = rsp_latch_valid_q;
  assign crsp_latch = rsp_latch_q;

  // read data and the word latched on the host side
  always_comb begin
    rsp_data        = '0;
    rsp_latch_valid = 1'b0;
    rsp_latch       = file_latch;
    unique case (eng_q)
      ENG_COUNTER: begin
        rsp_data  = cnt_high ? cnt_rsp[63:32] : cnt_rsp[31:0];
        rsp_latch = LATCH_W'(cnt_rsp[63:32]);
      end
      ENG_TABLE_RSP: rsp_data = hrd_rsp[tbl_lane].data[32*acc_addr_q[3:2]+:32];
      ENG_TS_POP: begin
        rsp_data        = {ts_pop.valid, 15'd0, ts_pop.cookie};
        rsp_latch_valid = ts_pop.valid;
        rsp_latch       = LATCH_W'({ts_pop.sec, ts_pop.ns});
      end
      ENG_UREG_RSP: begin
        rsp_data        = ureg_rsp.rdata;
        rsp_latch_valid = ureg_rsp.latch;
        rsp_latch       = LATCH_W'(ureg_rsp.rlatch);
      end
      ENG_FILE: rsp_data = file_rdata;
      default:  ;
    endcase
  end

  // table and unit register requests
  hrd_req_t  hrd_req;
  ureg_req_t ureg_req;

  assign hrd_req = '{tbl: tbl_sel, index: tbl_index};
  assign ureg_req = '{write: acc_we_q, addr: acc_addr_q, wdata: acc_wdata_q};

  assign fdb_hrd_valid_o = (eng_q == ENG_TABLE_REQ) && (tbl_lane == LANE_FDB);
  assign sid_hrd_valid_o = (eng_q == ENG_TABLE_REQ) && (tbl_lane == LANE_SID);
  assign psfp_hrd_valid_o = (eng_q == ENG_TABLE_REQ) && (tbl_lane == LANE_PSFP);
  assign frer_hrd_valid_o = (eng_q == ENG_TABLE_REQ) && (tbl_lane == LANE_FRER);
  assign fdb_hrd_o = hrd_req;
  assign sid_hrd_o = hrd_req;
  assign psfp_hrd_o = hrd_req;
  assign frer_hrd_o = hrd_req;

  assign gcl_ureg_valid_o = (eng_q == ENG_UREG_REQ) && ureg_gcl;
  assign sg_ureg_valid_o = (eng_q == ENG_UREG_REQ) && !ureg_gcl;
  assign gcl_ureg_o = ureg_req;
  assign sg_ureg_o = ureg_req;

  // ===========================================================================
  // Register file
  // ===========================================================================

  logic [NPORTS-1:0][SDR_NUM_CLASSES-1:0] map_staged;
  logic [NPORTS-1:0][SDR_NUM_CLASSES-1:0] map_oper;
  logic [31:0] version;
  logic [NMAC-1:0][4:0] ts_level;
  logic [NMAC-1:0] ts_overflow;
  logic latent_set;

  assign latent_set = rf_stat_i.valid && rf_stat_i.incr[SDR_RF_LATENT_ERRORS];

  // the CPU port has no preemptable side
  assign map_we = file_we && is_port_page && !acc_addr_q[11] && (acc_addr_q[5:2] == 4'hC)
      && (reg_port != SDR_PORT_W'(CFG.cpu_port));

  sdr_regs_file #(
      .CFG(CFG)
  ) u_file (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .init_done_o   (file_init_done),
      .we_i          (file_we),
      .re_i          (file_re),
      .addr_i        (acc_addr_q),
      .wdata_i       (acc_wdata_q),
      .rdata_o       (file_rdata),
      .rlatch_o      (file_latch),
      .time_cmd_ok_o (time_cmd_ok),
      .time_busy_o   (time_busy),
      .time_issue_i  (time_issue),
      .tctl_o        (tctl_o),
      .now_i         (now_i),
      .commit_done_i (commit_done),
      .version_i     (version),
      .free_cells_i  (free_cells_i),
      .map_staged_i  (map_staged),
      .map_oper_i    (map_oper),
      .ts_level_i    (ts_level),
      .ts_overflow_i (ts_overflow),
      .latent_set_i  (latent_set),
      .latent_index_i(rf_stat_i.index[SDR_HANDLE_W-2:0]),
      .rcfg_o        (rcfg_o)
  );

  // ===========================================================================
  // Commit engine
  // ===========================================================================

  logic [NLANE-1:0] lane_valid;
  logic [NLANE-1:0] lane_ready;
  stage_t [NLANE-1:0] lane_stage;
  logic commit_latch;

  assign lane_ready = {
    frer_stage_ready_i, psfp_stage_ready_i, sid_stage_ready_i, fdb_stage_ready_i
  };
  assign {frer_stage_valid_o, psfp_stage_valid_o, sid_stage_valid_o, fdb_stage_valid_o} = lane_valid;
  assign {frer_stage_o, psfp_stage_o, sid_stage_o, fdb_stage_o} = lane_stage;

  sdr_regs_commit #(
      .CFG  (CFG),
      .NLANE(NLANE)
  ) u_commit (
      .clk(clk),
      .rst_n(core_rst_n),
      .host_fence_i(host_fence_i),
      .start_i(commit_start),
      .busy_o(commit_busy),
      .marker_pending_o(marker_pending),
      .stage_full_o(stage_full),
      .latch_o(commit_latch),
      .done_o(commit_done),
      .version_o(version),
      .data_valid_i(stage_push),
      .data_lane_i(tbl_lane),
      .data_i('{marker: 1'b0, tbl: tbl_sel, index: tbl_index, data: {acc_hold_q, acc_wdata_q}}),
      .stage_valid_o(lane_valid),
      .stage_ready_i(lane_ready),
      .stage_o(lane_stage),
      .token_wait_i(sg_stat_i.ref_wait),
      .commit_req_o(commit_req_o),
      .commit_ack_i(commit_ack_i),
      .commit_done_i(commit_done_i),
      .map_we_i(map_we),
      .map_port_i(reg_port),
      .map_i(acc_wdata_q[SDR_NUM_CLASSES-1:0]),
      .map_staged_o(map_staged),
      .map_oper_o(map_oper)
  );

  // COMMIT_TIME takes the same schedule time in the done cycle
  assign commit_evt_o = '{latch: commit_latch, done: commit_done, done_time: now_i.sched};

  // ===========================================================================
  // Timestamp FIFOs
  // ===========================================================================

  logic ts_pushed;
  logic ts_lost;

  sdr_regs_ts #(
      .CFG(CFG)
  ) u_ts (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .ts_i           (ts_i),
      .pop_req_i      (ts_pop_req),
      .pop_port_i     (acc_addr_q[7:4]),
      .pop_rsp_valid_o(ts_pop_valid),
      .pop_rsp_o      (ts_pop),
      .level_o        (ts_level),
      .overflow_o     (ts_overflow),
      .clear_i        (file_we && is_ts && !acc_addr_q[2] && acc_wdata_q[8]),
      .clear_port_i   (acc_addr_q[7:4]),
      .pushed_o       (ts_pushed),
      .lost_o         (ts_lost)
  );

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic learn_fail;

  sdr_regs_cnt #(
      .CFG   (CFG),
      .NLANES(NLANES)
  ) u_cnt (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .init_done_o   (cnt_init_done),
      .cnt_i         (cnt_i),
      .ing_ready_o   (cnt_ing_ready_o),
      .sf_stat_i     (sf_stat_i),
      .rf_stat_i     (rf_stat_i),
      .learn_fail_o  (learn_fail),
      .rd_req_i      (cnt_rd_req),
      .rd_addr_i     (acc_addr_q[15:3]),
      .rd_rsp_valid_o(cnt_rsp_valid),
      .rd_data_o     (cnt_rsp)
  );

  assign init_done_o = cnt_init_done && file_init_done;

  // ===========================================================================
  // Interrupt events and status
  // ===========================================================================

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      core_irq_q <= '0;
      realign_q  <= '0;
    end else begin
      core_irq_q                  <= '0;
      core_irq_q[IRQ_LEARN]       <= learn_fail;
      core_irq_q[IRQ_LATENT]      <= latent_set;
      core_irq_q[IRQ_TS_READY]    <= ts_pushed;
      core_irq_q[IRQ_TS_OVERFLOW] <= ts_lost;
      core_irq_q[IRQ_GATE_CHANGE] <= gcl_stat_i.gate_change || sg_stat_i.gate_change;
      core_irq_q[IRQ_BLOCKED]     <= stream_blocked_i;
      realign_q                   <= {sg_stat_i.realign, gcl_stat_i.realign};
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_hrd_held :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      (eng_q == ENG_TABLE_REQ) && !hrd_ready[tbl_lane] |=> (eng_q == ENG_TABLE_REQ) && $stable(
      hrd_req
  ))
  else $error("sdr_regs: table read request withdrawn");
  a_hrd_rsp_expected :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      hrd_rsp_valid != '0 |-> (eng_q == ENG_TABLE_RSP) && (hrd_rsp_valid == (NLANE'(1) << tbl_lane)))
  else $error("sdr_regs: table read response without a request");
  a_ureg_rsp_expected :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      gcl_ureg_rsp_valid_i || sg_ureg_rsp_valid_i |-> (eng_q == ENG_UREG_RSP)
      && (gcl_ureg_rsp_valid_i == ureg_gcl) && (sg_ureg_rsp_valid_i == !ureg_gcl))
  else $error("sdr_regs: unit register response without a request");
  int unsigned ureg_wait;

  always_ff @(posedge clk) begin
    ureg_wait <= (eng_q == ENG_UREG_RSP) ? ureg_wait + 1 : 0;
  end

  // a stream gate list write may also wait for the copy of its admin list
  localparam int unsigned UREG_WAIT_MAX = 60;
  localparam int unsigned SG_COPY_WAIT = 1_024;

  a_ureg_bound :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      ureg_wait <= UREG_WAIT_MAX + (ureg_gcl ? 0 : SG_COPY_WAIT))
  else $error("sdr_regs: unit register response later than its bound");
  a_counter_rsp_expected :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      cnt_rsp_valid |-> (eng_q == ENG_COUNTER))
  else $error("sdr_regs: counter response without a request");
  a_no_access_fenced :
  assert property (@(posedge clk) disable iff (!core_rst_n) host_fence_i |-> !accept)
  else $error("sdr_regs: host access taken while the host side is fenced");
  a_known :
  assert property (@(posedge clk) disable iff (!core_rst_n) !$isunknown(
      {
        commit_ack_i,
        commit_done_i,
        lane_ready,
        hrd_ready,
        hrd_rsp_valid,
        gcl_ureg_ready_i,
        gcl_ureg_rsp_valid_i,
        sg_ureg_ready_i,
        sg_ureg_rsp_valid_i
      }
  ))
  else $error("sdr_regs: unknown handshake");
`endif

endmodule
