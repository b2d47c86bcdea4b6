// =============================================================================
// sdr_regs_cnt.sv : per-port counter banks fed by event lanes
// =============================================================================

module sdr_regs_cnt
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter int unsigned NLANES = 4 + CFG.num_ports,
    localparam int unsigned ID_W = 5,
    localparam int unsigned WORD_A = 4
) (
    input  logic                           clk,
    input  logic                           rst_n,
    output logic                           init_done_o,
    input  sdr_cnt_evt_t [     NLANES-1:0] cnt_i,
    // a LEARN_FAIL event arrived
    output logic                           learn_fail_o,
    // host read of one 128-bit word (two counters)
    input  logic                           rd_req_i,
    input  logic         [ SDR_PORT_W-1:0] rd_port_i,
    input  logic         [     WORD_A-1:0] rd_word_i,
    output logic                           rd_rsp_valid_o,
    output logic         [2*SDR_CNT_W-1:0] rd_data_o
);

  localparam int unsigned NPORTS = CFG.num_ports;

  // ===========================================================================
  // Bank split
  // ===========================================================================

  // Each port has its own bank, which counts everything charged to that
  // port. Its worst event rate at 575 MHz, with a 10 Gb/s port (the CPU port
  // is paced as one), is the sum of:
  //   ingress lane, one RX or ingress drop per frame end: a frame, runt
  //     included, takes at least 25 byte times on the wire with preamble
  //     and gap, 20 ns or 11.5 cycles, so 0.087 per cycle;
  //   FDB and join lanes, one LEARN_FAIL and one NO_DEST per descriptor of
  //     the port: at least 84 wire bytes per descriptor, so 2 x 0.026;
  //   admission lane, one refused copy per descriptor and destination port:
  //     the descriptor arbiter issues at most one descriptor every 4 cycles,
  //     so 0.25 even when every port broadcasts to this one;
  //   own egress lane, one TX per frame of at least 60 bytes: 0.026.
  // The total of 0.42 per cycle stays below the one read-modify-write every
  // two cycles that a bank takes. A broadcast adds one TX and at most one
  // refused copy to each bank, never several to one bank. Events wait as
  // per-counter increments in the bank, so a burst above the rate is merged
  // rather than queued, and nothing is dropped.

  // ===========================================================================
  // Lane decode
  // ===========================================================================

  logic [NLANES-1:0] lane_valid_q;
  logic [NLANES-1:0][SDR_PORT_W-1:0] lane_port_q;
  logic [NLANES-1:0][ID_W-1:0] lane_id_q;
  logic [NLANES-1:0][SDR_LEN_W-1:0] lane_bytes_q;
  logic [NLANES-1:0] lane_learn_fail;

  always_comb begin
    for (int l = 0; l < NLANES; l++) begin
      lane_learn_fail[l] = cnt_i[l].valid && (cnt_i[l].kind == SDR_EVT_LEARN_FAIL)
          && (32'(cnt_i[l].port) < NPORTS);
    end
  end

  // FRER events carry no counter of this map and are not counted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= '0;
      learn_fail_o <= 1'b0;
    end else begin
      learn_fail_o <= |lane_learn_fail;
      for (int l = 0; l < NLANES; l++) begin
        lane_valid_q[l] <= 1'b0;
        if (cnt_i[l].valid && (32'(cnt_i[l].port) < NPORTS)) begin
          unique case (cnt_i[l].kind)
            SDR_EVT_RX, SDR_EVT_TX, SDR_EVT_LEARN_FAIL: lane_valid_q[l] <= 1'b1;
            SDR_EVT_DROP: lane_valid_q[l] <= (cnt_i[l].drop != SDR_DROP_NONE);
            default: lane_valid_q[l] <= 1'b0;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < NLANES; l++) begin
      lane_port_q[l]  <= cnt_i[l].port;
      lane_bytes_q[l] <= cnt_i[l].bytes;
      unique case (cnt_i[l].kind)
        SDR_EVT_RX: lane_id_q[l] <= ID_W'(0);
        SDR_EVT_TX: lane_id_q[l] <= ID_W'(2);
        SDR_EVT_LEARN_FAIL: lane_id_q[l] <= ID_W'(4);
        default: lane_id_q[l] <= ID_W'(8) + ID_W'(cnt_i[l].drop);
      endcase
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic [NPORTS-1:0] bank_done;
  logic [NPORTS-1:0] bank_rsp_valid;
  logic [NPORTS-1:0][2*SDR_CNT_W-1:0] bank_rsp;
  logic [SDR_PORT_W-1:0] rd_port_q;

  for (genvar p = 0; p < NPORTS; p++) begin : g_bank
    logic [NLANES-1:0] bank_valid;

    for (genvar l = 0; l < NLANES; l++) begin : g_lane
      assign bank_valid[l] = lane_valid_q[l] && (lane_port_q[l] == SDR_PORT_W'(p));
    end

    sdr_regs_cnt_bank #(
        .NLANES(NLANES)
    ) u_bank (
        .clk           (clk),
        .rst_n         (rst_n),
        .init_done_o   (bank_done[p]),
        .evt_valid_i   (bank_valid),
        .evt_id_i      (lane_id_q),
        .evt_bytes_i   (lane_bytes_q),
        .rd_req_i      (rd_req_i && (rd_port_i == SDR_PORT_W'(p))),
        .rd_word_i     (rd_word_i),
        .rd_rsp_valid_o(bank_rsp_valid[p]),
        .rd_data_o     (bank_rsp[p])
    );
  end

  always_ff @(posedge clk) begin
    if (rd_req_i) begin
      rd_port_q <= rd_port_i;
    end
  end

  assign init_done_o = &bank_done;
  assign rd_rsp_valid_o = |bank_rsp_valid;
  assign rd_data_o = bank_rsp[rd_port_q];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_port_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_i |-> (32'(rd_port_i) < NPORTS))
  else $error("sdr_regs_cnt: read of a port outside the build");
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
  end
`endif

endmodule
