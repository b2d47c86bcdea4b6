// =============================================================================
// sdr_regs_cnt.sv : port, stream filter and recovery counter banks
// =============================================================================

module sdr_regs_cnt
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter int unsigned NLANES = 6 + CFG.num_ports
) (
    input  logic                          clk,
    input  logic                          rst_n,
    output logic                          init_done_o,
    input  sdr_cnt_evt_t  [   NLANES-1:0] cnt_i,
    // the receive context lane may send an event
    output logic                          ing_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    // filter events carry no lost amount
    input  sdr_stat_evt_t                 sf_stat_i,
    // verilator lint_on UNUSEDSIGNAL
    input  sdr_stat_evt_t                 rf_stat_i,
    // a LEARN_FAIL event arrived
    output logic                          learn_fail_o,
    // host read of one counter, address within the counter regions
    input  logic                          rd_req_i,
    input  logic          [         15:3] rd_addr_i,
    output logic                          rd_rsp_valid_o,
    output logic          [SDR_CNT_W-1:0] rd_data_o
);

  localparam int unsigned NPORTS = CFG.num_ports;
  localparam int unsigned ID_W = 5;

  // event lanes
  localparam int unsigned LANE_ING = 0;
  localparam int unsigned LANE_FDB = 1;
  localparam int unsigned LANE_JOIN = 2;
  localparam int unsigned LANE_ADM = 3;
  localparam int unsigned LANE_PSFP = 4;
  localparam int unsigned LANE_FRER = 5;
  localparam int unsigned LANE_EGR = 6;

  // banks and their rows
  localparam int unsigned ING_RPP = 4;
  localparam int unsigned CLS_RPP = 5;
  localparam int unsigned ADM_RPP = 2;
  localparam int unsigned ING_ROWS = NPORTS * ING_RPP;
  localparam int unsigned CLS_ROWS = NPORTS * CLS_RPP;
  localparam int unsigned ADM_ROWS = ((NPORTS + 1) / 2) * ADM_RPP;
  localparam int unsigned ING_A = $clog2(ING_ROWS);
  localparam int unsigned CLS_A = $clog2(CLS_ROWS);
  localparam int unsigned ADM_A = $clog2(ADM_ROWS);
  localparam int unsigned EGR_A = $clog2(NPORTS);
  localparam int unsigned SF_A = $clog2(CFG.num_filters);
  localparam int unsigned RF_A = $clog2(CFG.num_recovery);
  localparam int unsigned SF_CNT = 6;
  localparam int unsigned EGR_CNT = 3;
  localparam logic [ID_W-1:0] ID_NO_WINDOW = ID_W'(8 + int'(SDR_DROP_NO_WINDOW));
  localparam int unsigned RF_CNT = 8;
  localparam int unsigned LOST_W = 6;

  // The recovery FIFO holds a whole 64-entry backlog, because sdr_frer can
  // empty its statistics FIFO back to back after a commit hold and this
  // one-port bank takes one event every two cycles.
  localparam int unsigned RF_FIFO_DEPTH = 64;
  localparam int unsigned NCLS = 4;

  typedef enum logic [2:0] {
    BANK_ING,
    BANK_CLS,
    BANK_ADM0,
    BANK_ADM1,
    BANK_EGR,
    BANK_SF,
    BANK_RF
  } bank_e;

  localparam int unsigned NBANKS = 7;

  // ===========================================================================
  // Counter ids of the port map
  // ===========================================================================

  function automatic logic [ID_W-1:0] event_id(input sdr_evt_e kind, input sdr_drop_e drop);
    unique case (kind)
      SDR_EVT_RX: return ID_W'(0);
      SDR_EVT_TX: return ID_W'(2);
      SDR_EVT_LEARN_FAIL: return ID_W'(4);
      default: return ID_W'(8) + ID_W'(drop);
    endcase
  endfunction

  // row within the port and counter within the row
  function automatic logic [3:0] port_slot(input logic [ID_W-1:0] id);
    if (id <= ID_W'(4)) begin
      return {3'd0, id[0] && (id != ID_W'(4))};
    end else if (id <= ID_W'(13)) begin
      return {3'((id - ID_W'(7)) >> 1), !id[0]};
    end else if (id <= ID_W'(21)) begin
      return {3'((id - ID_W'(12)) >> 1), id[0]};
    end else begin
      return {3'((id - ID_W'(22)) >> 1), id[0]};
    end
  endfunction

  function automatic bank_e port_bank(input logic [ID_W-1:0] id, input logic odd_port);
    if (id <= ID_W'(1) || (id >= ID_W'(9) && id <= ID_W'(13))) begin
      return BANK_ING;
    end else if (id <= ID_W'(3) || id == ID_NO_WINDOW) begin
      return BANK_EGR;
    end else if (id <= ID_W'(21)) begin
      return BANK_CLS;
    end else begin
      return odd_port ? BANK_ADM1 : BANK_ADM0;
    end
  endfunction

  // ===========================================================================
  // Event decode, registered
  // ===========================================================================

  logic ing_valid_q;
  logic [ING_A-1:0] ing_row_q;
  logic [1:0][SDR_LEN_W-1:0] ing_incr_q;
  logic [NCLS-1:0] cls_valid_q;
  logic [NCLS-1:0][CLS_A-1:0] cls_row_q;
  logic [NCLS-1:0][1:0][0:0] cls_incr_q;
  logic [1:0] adm_valid_q;
  logic [ADM_A-1:0] adm_row_q;
  logic [1:0][0:0] adm_incr_q;
  logic [NPORTS-1:0] egr_valid_q;
  logic [NPORTS-1:0][EGR_A-1:0] egr_row_q;
  logic [NPORTS-1:0][EGR_CNT-1:0][SDR_LEN_W-1:0] egr_incr_q;
  logic sf_valid_q;
  logic [SF_A-1:0] sf_row_q;
  logic [SF_CNT-1:0][0:0] sf_incr_q;
  logic rf_valid_q;
  logic [RF_A-1:0] rf_row_q;
  logic [RF_CNT-1:0][LOST_W-1:0] rf_incr_q;

  localparam int unsigned CLS_LANE[NCLS] = '{LANE_FDB, LANE_JOIN, LANE_PSFP, LANE_FRER};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_valid_q  <= 1'b0;
      cls_valid_q  <= '0;
      adm_valid_q  <= '0;
      egr_valid_q  <= '0;
      sf_valid_q   <= 1'b0;
      rf_valid_q   <= 1'b0;
      learn_fail_o <= 1'b0;
    end else begin
      ing_valid_q <= cnt_i[LANE_ING].valid;
      for (int c = 0; c < NCLS; c++) begin
        cls_valid_q[c] <= cnt_i[CLS_LANE[c]].valid;
      end
      adm_valid_q[0] <= cnt_i[LANE_ADM].valid && !cnt_i[LANE_ADM].port[0];
      adm_valid_q[1] <= cnt_i[LANE_ADM].valid && cnt_i[LANE_ADM].port[0];
      for (int p = 0; p < NPORTS; p++) begin
        egr_valid_q[p] <= cnt_i[LANE_EGR+p].valid;
      end
      sf_valid_q   <= sf_stat_i.valid;
      rf_valid_q   <= rf_stat_i.valid;
      learn_fail_o <= cnt_i[LANE_FDB].valid && (cnt_i[LANE_FDB].kind == SDR_EVT_LEARN_FAIL);
    end
  end

  logic [3:0] ing_slot;
  logic [NCLS-1:0][3:0] cls_slot;
  logic [3:0] adm_slot;

  logic [ID_W-1:0] ing_id;
  logic [NCLS-1:0][ID_W-1:0] cls_id;
  logic [ID_W-1:0] adm_id;

  always_comb begin
    ing_id   = event_id(cnt_i[LANE_ING].kind, cnt_i[LANE_ING].drop);
    ing_slot = port_slot(ing_id);
    for (int c = 0; c < NCLS; c++) begin
      cls_id[c]   = event_id(cnt_i[CLS_LANE[c]].kind, cnt_i[CLS_LANE[c]].drop);
      cls_slot[c] = port_slot(cls_id[c]);
    end
    adm_id   = event_id(cnt_i[LANE_ADM].kind, cnt_i[LANE_ADM].drop);
    adm_slot = port_slot(adm_id);
  end

  always_ff @(posedge clk) begin
    // receive contexts: frame and bytes, or one ingress drop
    ing_row_q <= ING_A'(cnt_i[LANE_ING].port * ING_RPP + ing_slot[3:1]);
    if (cnt_i[LANE_ING].kind == SDR_EVT_RX) begin
      ing_incr_q <= {cnt_i[LANE_ING].bytes, SDR_LEN_W'(1)};
    end else if (ing_slot[0]) begin
      ing_incr_q <= {SDR_LEN_W'(1), SDR_LEN_W'(0)};
    end else begin
      ing_incr_q <= {SDR_LEN_W'(0), SDR_LEN_W'(1)};
    end

    // classification drops and learning failures
    for (int c = 0; c < NCLS; c++) begin
      cls_row_q[c]  <= CLS_A'(cnt_i[CLS_LANE[c]].port * CLS_RPP + cls_slot[c][3:1]);
      cls_incr_q[c] <= cls_slot[c][0] ? 2'b10 : 2'b01;
    end

    // refused copies, split by port parity
    adm_row_q  <= ADM_A'(cnt_i[LANE_ADM].port[SDR_PORT_W-1:1] * ADM_RPP + adm_slot[3:1]);
    adm_incr_q <= adm_slot[0] ? 2'b10 : 2'b01;

    // transmitted frames and discarded head copies
    for (int p = 0; p < NPORTS; p++) begin
      egr_row_q[p] <= EGR_A'(cnt_i[LANE_EGR+p].port);
      if (cnt_i[LANE_EGR+p].kind == SDR_EVT_TX) begin
        egr_incr_q[p] <= {SDR_LEN_W'(0), cnt_i[LANE_EGR+p].bytes, SDR_LEN_W'(1)};
      end else begin
        egr_incr_q[p] <= {SDR_LEN_W'(1), SDR_LEN_W'(0), SDR_LEN_W'(0)};
      end
    end

    // stream statistics, LOST adds its amount
    sf_row_q <= SF_A'(sf_stat_i.index);
    for (int k = 0; k < SF_CNT; k++) begin
      sf_incr_q[k] <= sf_stat_i.incr[k];
    end
    rf_row_q <= RF_A'(rf_stat_i.index);
    for (int k = 0; k < RF_CNT; k++) begin
      rf_incr_q[k] <= LOST_W'(rf_stat_i.incr[k]);
    end
    if (rf_stat_i.incr[SDR_RF_LOST]) begin
      rf_incr_q[SDR_RF_LOST] <= rf_stat_i.lost;
    end
  end

  // ===========================================================================
  // Host read decode
  // ===========================================================================

  logic [SDR_PORT_W-1:0] rd_port;
  logic [ID_W-1:0] rd_id;
  logic [3:0] rd_slot;
  bank_e rd_bank;
  bank_e rd_bank_q;
  logic [NBANKS-1:0] bank_rd;

  assign rd_port = SDR_PORT_W'(rd_addr_i[11:8]);
  assign rd_id   = rd_addr_i[7:3];
  assign rd_slot = port_slot(rd_id);

  always_comb begin
    if (rd_addr_i[15]) begin
      rd_bank = BANK_SF;
    end else if (rd_addr_i[14]) begin
      rd_bank = BANK_RF;
    end else begin
      rd_bank = port_bank(rd_id, rd_port[0]);
    end
    bank_rd = '0;
    bank_rd[rd_bank] = rd_req_i;
  end

  always_ff @(posedge clk) begin
    if (rd_req_i) begin
      rd_bank_q <= rd_bank;
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic [NBANKS-1:0] bank_done;
  logic [NBANKS-1:0] bank_rsp_valid;
  logic [NBANKS-1:0][SDR_CNT_W-1:0] bank_rsp;

  sdr_regs_cnt_bank #(
      .NSRC      (1),
      .ROWS      (ING_ROWS),
      .NCNT      (2),
      .INC_W     (SDR_LEN_W),
      .WIDE      (1),
      .FIFO_DEPTH(8)
  ) u_ing (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done_o   (bank_done[BANK_ING]),
      .evt_valid_i   (ing_valid_q),
      .evt_row_i     (ing_row_q),
      .evt_incr_i    (ing_incr_q),
      .evt_room_o    (ing_ready_o),
      .rd_req_i      (bank_rd[BANK_ING]),
      .rd_row_i      (ING_A'(rd_port * ING_RPP + rd_slot[3:1])),
      .rd_cnt_i      (rd_slot[0]),
      .rd_rsp_valid_o(bank_rsp_valid[BANK_ING]),
      .rd_data_o     (bank_rsp[BANK_ING])
  );

  sdr_regs_cnt_bank #(
      .NSRC      (NCLS),
      .ROWS      (CLS_ROWS),
      .NCNT      (2),
      .INC_W     (1),
      .FIFO_DEPTH(16)
  ) u_cls (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done_o   (bank_done[BANK_CLS]),
      .evt_valid_i   (cls_valid_q),
      .evt_row_i     (cls_row_q),
      .evt_incr_i    (cls_incr_q),
      .evt_room_o    (),
      .rd_req_i      (bank_rd[BANK_CLS]),
      .rd_row_i      (CLS_A'(rd_port * CLS_RPP + rd_slot[3:1])),
      .rd_cnt_i      (rd_slot[0]),
      .rd_rsp_valid_o(bank_rsp_valid[BANK_CLS]),
      .rd_data_o     (bank_rsp[BANK_CLS])
  );

  for (genvar a = 0; a < 2; a++) begin : g_adm
    localparam bank_e BANK = (a == 0) ? BANK_ADM0 : BANK_ADM1;

    sdr_regs_cnt_bank #(
        .NSRC      (1),
        .ROWS      (ADM_ROWS),
        .NCNT      (2),
        .INC_W     (1),
        .FIFO_DEPTH(16)
    ) u_adm (
        .clk           (clk),
        .rst_n         (rst_n),
        .init_done_o   (bank_done[BANK]),
        .evt_valid_i   (adm_valid_q[a]),
        .evt_row_i     (adm_row_q),
        .evt_incr_i    (adm_incr_q),
        .evt_room_o    (),
        .rd_req_i      (bank_rd[BANK]),
        .rd_row_i      (ADM_A'(rd_port[SDR_PORT_W-1:1] * ADM_RPP + rd_slot[3:1])),
        .rd_cnt_i      (rd_slot[0]),
        .rd_rsp_valid_o(bank_rsp_valid[BANK]),
        .rd_data_o     (bank_rsp[BANK])
    );
  end

  sdr_regs_cnt_bank #(
      .NSRC      (NPORTS),
      .ROWS      (NPORTS),
      .NCNT      (EGR_CNT),
      .INC_W     (SDR_LEN_W),
      .WIDE      (1),
      .FIFO_DEPTH(2)
  ) u_egr (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done_o   (bank_done[BANK_EGR]),
      .evt_valid_i   (egr_valid_q),
      .evt_row_i     (egr_row_q),
      .evt_incr_i    (egr_incr_q),
      .evt_room_o    (),
      .rd_req_i      (bank_rd[BANK_EGR]),
      .rd_row_i      (EGR_A'(rd_port)),
      .rd_cnt_i      ((rd_id == ID_NO_WINDOW) ? 2'd2 : {1'b0, rd_id[0]}),
      .rd_rsp_valid_o(bank_rsp_valid[BANK_EGR]),
      .rd_data_o     (bank_rsp[BANK_EGR])
  );

  sdr_regs_cnt_bank #(
      .NSRC      (1),
      .ROWS      (CFG.num_filters),
      .NCNT      (SF_CNT),
      .INC_W     (1),
      .FIFO_DEPTH(16)
  ) u_sf (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done_o   (bank_done[BANK_SF]),
      .evt_valid_i   (sf_valid_q),
      .evt_row_i     (sf_row_q),
      .evt_incr_i    (sf_incr_q),
      .evt_room_o    (),
      .rd_req_i      (bank_rd[BANK_SF]),
      .rd_row_i      (SF_A'(rd_addr_i[14:6])),
      .rd_cnt_i      (3'(rd_addr_i[5:3])),
      .rd_rsp_valid_o(bank_rsp_valid[BANK_SF]),
      .rd_data_o     (bank_rsp[BANK_SF])
  );

  sdr_regs_cnt_bank #(
      .NSRC      (1),
      .ROWS      (CFG.num_recovery),
      .NCNT      (RF_CNT),
      .INC_W     (LOST_W),
      .WIDE      (SDR_RF_LOST),
      .FIFO_DEPTH(RF_FIFO_DEPTH)
  ) u_rf (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done_o   (bank_done[BANK_RF]),
      .evt_valid_i   (rf_valid_q),
      .evt_row_i     (rf_row_q),
      .evt_incr_i    (rf_incr_q),
      .evt_room_o    (),
      .rd_req_i      (bank_rd[BANK_RF]),
      .rd_row_i      (RF_A'(rd_addr_i[13:6])),
      .rd_cnt_i      (rd_addr_i[5:3]),
      .rd_rsp_valid_o(bank_rsp_valid[BANK_RF]),
      .rd_data_o     (bank_rsp[BANK_RF])
  );

  assign init_done_o = &bank_done;
  assign rd_rsp_valid_o = |bank_rsp_valid;
  assign rd_data_o = bank_rsp[rd_bank_q];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_port_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_i && !rd_addr_i[15] && !rd_addr_i[14] |-> (32'(rd_port) < NPORTS))
  else $error("sdr_regs_cnt: read of a port outside the build");
  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_rsp_valid))
  else $error("sdr_regs_cnt: two banks answered at once");
  a_ing_kind :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_i[LANE_ING].valid |-> (port_bank(
      ing_id, 1'b0
  ) == BANK_ING))
  else $error("sdr_regs_cnt: ingress lane event of another bank");
  a_adm_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_i[LANE_ADM].valid |-> (cnt_i[LANE_ADM].kind == SDR_EVT_DROP) && (adm_id >= ID_W'(22)))
  else $error("sdr_regs_cnt: admission lane event of another bank");
  for (genvar c = 0; c < NCLS; c++) begin : g_cls_check
    a_cls_kind :
    assert property (@(posedge clk) disable iff (!rst_n) cnt_i[CLS_LANE[c]].valid |-> (port_bank(
        cls_id[c], 1'b0
    ) == BANK_CLS))
    else $error("sdr_regs_cnt: classification lane %0d event of another bank", CLS_LANE[c]);
  end
  for (genvar l = 0; l < NLANES; l++) begin : g_lane_check
    a_event_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        cnt_i[l].valid |-> (32'(cnt_i[l].port) < NPORTS))
    else $error("sdr_regs_cnt: event on lane %0d for a port outside the build", l);
    a_event_code :
    assert property (@(posedge clk) disable iff (!rst_n)
        cnt_i[l].valid && (cnt_i[l].kind == SDR_EVT_DROP) |-> (cnt_i[l].drop != SDR_DROP_NONE))
    else $error("sdr_regs_cnt: drop event without a reason on lane %0d", l);
    a_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cnt_i[l].valid))
    else $error("sdr_regs_cnt: unknown event valid on lane %0d", l);
    if (l >= LANE_EGR) begin : g_egress
      a_egress_kind :
      assert property (@(posedge clk) disable iff (!rst_n)
          cnt_i[l].valid |-> (cnt_i[l].kind == SDR_EVT_TX || (cnt_i[l].kind == SDR_EVT_DROP
          && cnt_i[l].drop == SDR_DROP_NO_WINDOW)) && (32'(cnt_i[l].port) == l - LANE_EGR))
      else $error("sdr_regs_cnt: egress lane %0d event of another port or kind", l);
    end
  end
  a_stat_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {sf_stat_i.valid, rf_stat_i.valid}
  ))
  else $error("sdr_regs_cnt: unknown statistics event valid");
`endif

endmodule
