// =============================================================================
// sdr_psfp_grec.sv : stream gate records and frame lookup
// =============================================================================

module sdr_psfp_grec
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    localparam int unsigned GATE_W = $clog2(CFG.num_stream_gates)
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    output logic                                                init_done_o,
    // frame lookup, verdict three cycles later
    input  logic                                                lk_i,
    input  logic                     [              GATE_W-1:0] lk_index_i,
    input  logic                     [          SDR_TIME_W-1:0] lk_sched_i,
    output logic                                                lk_valid_o,
    output logic                                                lk_closed_o,
    output logic                                                lk_realign_o,
    output logic                                                lk_ipv_valid_o,
    output logic                     [         SDR_CLASS_W-1:0] lk_ipv_o,
    input  logic                     [CFG.num_stream_gates-1:0] stale_i,
    // walker access, never in a lookup cycle
    input  logic                                                wk_req_i,
    input  logic                                                wk_we_i,
    input  logic                     [              GATE_W-1:0] wk_index_i,
    input  sdr_psfp_gate_pkg::grec_t                            wk_wdata_i,
    output sdr_psfp_gate_pkg::grec_t                            wk_rdata_o
);

  import sdr_psfp_gate_pkg::*;

  localparam int unsigned GATES = CFG.num_stream_gates;
  localparam int unsigned HALF_W = SDR_TIME_W / 2;
  localparam int unsigned EDGES = 4;

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  // every gate starts disabled and open, which a record that covers all time
  // with the reset state of OPER_CTRL gives
  logic init_done_q;
  logic [GATE_W-1:0] init_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q  <= 1'b0;
      init_index_q <= '0;
    end else if (!init_done_q) begin
      init_index_q <= init_index_q + GATE_W'(1);
      if (init_index_q == GATE_W'(GATES - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // ===========================================================================
  // Record RAM
  // ===========================================================================

  logic ram_req;
  logic ram_we;
  logic [GATE_W-1:0] ram_addr;
  grec_t ram_wdata;
  grec_t ram_rdata;

  always_comb begin
    ram_req   = lk_i || wk_req_i;
    ram_we    = wk_req_i && wk_we_i;
    ram_addr  = lk_i ? lk_index_i : wk_index_i;
    ram_wdata = wk_wdata_i;
    if (!init_done_q) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = init_index_q;
      ram_wdata = grec_still(GSTATE_RESET);
    end
  end

  sdr_ram_sp #(
      .WIDTH       ($bits(grec_t)),
      .DEPTH       (GATES),
      .READ_LATENCY(1)
  ) u_rec_ram (
      .clk    (clk),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign wk_rdata_o = ram_rdata;

  // ===========================================================================
  // Lookup
  // ===========================================================================

  logic [1:0] lk_q;
  logic [SDR_TIME_W-1:0] sched1_q;
  logic [EDGES-1:0] high_lt2_q;
  logic [EDGES-1:0] high_eq2_q;
  logic [EDGES-1:0] low_lt2_q;
  logic stale1_q;
  logic stale2_q;
  gstate_t [2:0] state2_q;
  logic [SDR_TIME_W-1:0] edge1[EDGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_q <= '0;
    end else begin
      lk_q <= {lk_q[0], lk_i};
    end
  end

  assign edge1[0] = ram_rdata.t_prev;
  assign edge1[1] = ram_rdata.t_cur;
  assign edge1[2] = ram_rdata.t_next;
  assign edge1[3] = ram_rdata.t_after;

  // each 64-bit compare is split into halves and joined a cycle later
  always_ff @(posedge clk) begin
    sched1_q <= lk_sched_i;
    stale1_q <= stale_i[lk_index_i];
    for (int e = 0; e < EDGES; e++) begin
      high_lt2_q[e] <= sched1_q[SDR_TIME_W-1:HALF_W] < edge1[e][SDR_TIME_W-1:HALF_W];
      high_eq2_q[e] <= sched1_q[SDR_TIME_W-1:HALF_W] == edge1[e][SDR_TIME_W-1:HALF_W];
      low_lt2_q[e]  <= sched1_q[HALF_W-1:0] < edge1[e][HALF_W-1:0];
    end
    stale2_q <= ram_rdata.stale || stale1_q;
    state2_q <= {ram_rdata.s_next, ram_rdata.s_cur, ram_rdata.s_prev};
  end

  // the list entry of a state is only shown in GATE_STATUS
  logic [EDGES-1:0] before2;
  /* verilator lint_off UNUSEDSIGNAL */
  gstate_t state2;
  /* verilator lint_on UNUSEDSIGNAL */

  assign before2 = high_lt2_q | (high_eq2_q & low_lt2_q);
  assign state2  = before2[1] ? state2_q[0] : before2[2] ? state2_q[1] : state2_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_valid_o     <= 1'b0;
      lk_closed_o    <= 1'b0;
      lk_realign_o   <= 1'b0;
      lk_ipv_valid_o <= 1'b0;
      lk_ipv_o       <= '0;
    end else begin
      lk_valid_o     <= lk_q[1];
      lk_realign_o   <= lk_q[1] && (stale2_q || before2[0] || !before2[3]);
      lk_closed_o    <= lk_q[1] && !state2.open;
      lk_ipv_valid_o <= lk_q[1] && state2.ipv_valid;
      lk_ipv_o       <= state2.ipv;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(lk_i && wk_req_i))
  else $error("sdr_psfp_grec: walker access in a lookup cycle");

  a_no_lookup_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done_q |-> !lk_i && !wk_req_i)
  else $error("sdr_psfp_grec: access during the initialization sweep");
`endif

endmodule
