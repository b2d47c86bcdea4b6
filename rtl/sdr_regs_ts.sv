// =============================================================================
// sdr_regs_ts.sv : egress timestamp FIFOs of the MAC ports
// =============================================================================

module sdr_regs_ts
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    localparam int unsigned NMAC = CFG.num_mac_ports,
    localparam int unsigned LEVEL_W = 5
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  sdr_ts_evt_t [      NMAC-1:0]              ts_i,
    // host pop, one outstanding
    input  logic                                      pop_req_i,
    input  logic        [SDR_PORT_W-1:0]              pop_port_i,
    output logic                                      pop_rsp_valid_o,
    output sdr_ts_evt_t                               pop_rsp_o,
    // TS_STATUS of every port, and its OVERFLOW clear
    output logic        [      NMAC-1:0][LEVEL_W-1:0] level_o,
    output logic        [      NMAC-1:0]              overflow_o,
    input  logic                                      clear_i,
    input  logic        [SDR_PORT_W-1:0]              clear_port_i,
    // interrupt events
    output logic                                      pushed_o,
    output logic                                      lost_o
);

  localparam int unsigned DEPTH = 16;
  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned PORT_A = (NMAC > 1) ? $clog2(NMAC) : 1;
  localparam int unsigned ENTRY_W = SDR_COOKIE_W + 32 + SDR_NS_W;
  localparam int unsigned RAM_A = PORT_A + SLOT_W;

  // A macro is 256 rows deep, so the RAM asks for at least that many.
  localparam int unsigned RAM_DEPTH = (NMAC * DEPTH > 256) ? NMAC * DEPTH : 256;
  localparam int unsigned RAM_AW = $clog2(RAM_DEPTH);

  typedef struct packed {
    logic [SDR_COOKIE_W-1:0] cookie;
    logic [31:0] sec;
    logic [SDR_NS_W-1:0] ns;
  } entry_t;

  // ===========================================================================
  // Holding registers
  // ===========================================================================

  // Every port's events wait in one register for a RAM write slot. A port
  // sends at most one timestamp per frame start, at least 38 cycles apart at
  // 10 Gb/s, and the round-robin gives each port a slot within NMAC + 1
  // cycles, so a second event never meets a full register.
  logic [NMAC-1:0] hold_valid_q;
  entry_t [NMAC-1:0] hold_q;
  logic [NMAC-1:0] hold_take;
  logic [NMAC-1:0] hold_clash;
  logic [PORT_A-1:0] push_port;
  logic push_valid;
  logic push_slot;

  for (genvar p = 0; p < NMAC; p++) begin : g_hold
    assign hold_take[p]  = push_slot && (push_port == PORT_A'(p));
    assign hold_clash[p] = ts_i[p].valid && hold_valid_q[p] && !hold_take[p];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_valid_q[p] <= 1'b0;
      end else if (ts_i[p].valid) begin
        hold_valid_q[p] <= 1'b1;
      end else if (hold_take[p]) begin
        hold_valid_q[p] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (ts_i[p].valid && !hold_clash[p]) begin
        hold_q[p] <= '{cookie: ts_i[p].cookie, sec: ts_i[p].sec, ns: ts_i[p].ns};
      end
    end
  end

  sdr_rr_arb #(
      .N(NMAC)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (hold_valid_q),
      .take_i     (push_slot),
      .gnt_o      (),
      .gnt_idx_o  (push_port),
      .gnt_valid_o(push_valid)
  );

  // ===========================================================================
  // Pointers and levels
  // ===========================================================================

  logic [NMAC-1:0][SLOT_W-1:0] wr_ptr_q;
  logic [NMAC-1:0][SLOT_W-1:0] rd_ptr_q;
  logic [NMAC-1:0][LEVEL_W-1:0] level_q;
  logic [NMAC-1:0] overflow_q;
  logic pop_pend_q;
  logic [PORT_A-1:0] pop_port_q;
  logic pop_issue;
  logic pop_empty;
  logic pop_read_q;
  logic push_room;

  // a host pop takes the RAM port first, pushes wait in their registers
  assign pop_issue = pop_pend_q && !pop_empty;
  assign pop_empty = (level_q[pop_port_q] == '0);
  assign push_slot = push_valid && !pop_issue;
  assign push_room = (level_q[push_port] != LEVEL_W'(DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      level_q    <= '0;
      overflow_q <= '0;
      pop_pend_q <= 1'b0;
      pop_read_q <= 1'b0;
      pushed_o   <= 1'b0;
      lost_o     <= 1'b0;
    end else begin
      pushed_o   <= push_slot && push_room;
      lost_o     <= (push_slot && !push_room) || (hold_clash != '0);
      pop_read_q <= pop_issue;

      if (pop_req_i) begin
        pop_pend_q <= 1'b1;
      end else if (pop_pend_q) begin
        pop_pend_q <= 1'b0;
      end

      for (int p = 0; p < NMAC; p++) begin
        if (clear_i && (clear_port_i == SDR_PORT_W'(p))) begin
          overflow_q[p] <= 1'b0;
        end
        if (hold_clash[p]) begin
          overflow_q[p] <= 1'b1;
        end
      end

      if (pop_issue) begin
        rd_ptr_q[pop_port_q] <= rd_ptr_q[pop_port_q] + SLOT_W'(1);
        level_q[pop_port_q]  <= level_q[pop_port_q] - LEVEL_W'(1);
      end else if (push_slot && push_room) begin
        wr_ptr_q[push_port] <= wr_ptr_q[push_port] + SLOT_W'(1);
        level_q[push_port]  <= level_q[push_port] + LEVEL_W'(1);
      end else if (push_slot) begin
        overflow_q[push_port] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop_req_i) begin
      pop_port_q <= PORT_A'(pop_port_i);
    end
  end

  // ===========================================================================
  // Entry RAM
  // ===========================================================================

  logic ram_req;
  logic [RAM_A-1:0] ram_addr;
  entry_t ram_rdata;

  // A port number past the build folds to port 0. Only the state before the
  // first reset can hold one, and the RAM is never addressed outside its depth.
  logic [PORT_A-1:0] ram_port;
  logic [SLOT_W-1:0] ram_slot;

  assign ram_port = pop_issue ? pop_port_q : push_port;
  assign ram_slot = pop_issue ? rd_ptr_q[pop_port_q] : wr_ptr_q[push_port];
  assign ram_req  = pop_issue || (push_slot && push_room);
  assign ram_addr = {(32'(ram_port) < NMAC) ? ram_port : PORT_A'(0), ram_slot};

  sdr_ram_sp #(
      .WIDTH       (ENTRY_W),
      .DEPTH       (RAM_DEPTH),
      .READ_LATENCY(1)
  ) u_ram (
      .clk    (clk),
      .req_i  (ram_req),
      .we_i   (!pop_issue),
      .addr_i (RAM_AW'(ram_addr)),
      .wdata_i(hold_q[push_port]),
      .rdata_o(ram_rdata)
  );

  // an empty FIFO answers at once with VALID = 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_rsp_valid_o <= 1'b0;
    end else begin
      pop_rsp_valid_o <= pop_read_q || (pop_pend_q && pop_empty);
    end
  end

  always_ff @(posedge clk) begin
    if (pop_read_q) begin
      pop_rsp_o <= '{
          valid: 1'b1,
          cookie: ram_rdata.cookie,
          sec: ram_rdata.sec,
          ns: ram_rdata.ns
      };
    end else begin
      pop_rsp_o <= '0;
    end
  end

  assign level_o    = level_q;
  assign overflow_o = overflow_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pop_req_i |-> !pop_pend_q && !pop_read_q)
  else $error("sdr_regs_ts: second pop while one is outstanding");
  a_pop_port :
  assert property (@(posedge clk) disable iff (!rst_n) pop_req_i |-> (32'(pop_port_i) < NMAC))
  else $error("sdr_regs_ts: pop of a port outside the build");
  a_no_clash :
  assert property (@(posedge clk) disable iff (!rst_n) hold_clash == '0)
  else $error("sdr_regs_ts: timestamp met a full holding register");
  for (genvar p = 0; p < NMAC; p++) begin : g_check
    a_level :
    assert property (@(posedge clk) disable iff (!rst_n) level_q[p] <= LEVEL_W'(DEPTH))
    else $error("sdr_regs_ts: port %0d FIFO level past its depth", p);
    a_ptr_gap :
    assert property (@(posedge clk) disable iff (!rst_n)
        SLOT_W'(wr_ptr_q[p] - rd_ptr_q[p]) == SLOT_W'(level_q[p]))
    else $error("sdr_regs_ts: port %0d pointers disagree with the level", p);
  end
`endif

endmodule
