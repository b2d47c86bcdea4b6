// =============================================================================
// sdr_regs_cnt_bank.sv : counter RAM with one read-modify-write pipeline
// =============================================================================

module sdr_regs_cnt_bank
  import sdr_pkg::*;
#(
    parameter  int unsigned NSRC       = 1,
    parameter  int unsigned ROWS       = 16,
    parameter  int unsigned NCNT       = 2,
    parameter  int unsigned INC_W      = 1,
    // the one counter that may add more than one per event
    parameter  int unsigned WIDE       = 0,
    parameter  int unsigned FIFO_DEPTH = 16,
    localparam int unsigned ROW_A      = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned CNT_A      = (NCNT > 1) ? $clog2(NCNT) : 1
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    output logic                                       init_done_o,
    // events, at most one per source and cycle
    input  logic [     NSRC-1:0]                       evt_valid_i,
    input  logic [     NSRC-1:0][ROW_A-1:0]            evt_row_i,
    input  logic [     NSRC-1:0][ NCNT-1:0][INC_W-1:0] evt_incr_i,
    // room for an event in flight ahead of the FIFO and one more
    output logic [     NSRC-1:0]                       evt_room_o,
    // host read of one counter, one outstanding
    input  logic                                       rd_req_i,
    input  logic [    ROW_A-1:0]                       rd_row_i,
    input  logic [    CNT_A-1:0]                       rd_cnt_i,
    output logic                                       rd_rsp_valid_o,
    output logic [SDR_CNT_W-1:0]                       rd_data_o
);

  localparam int unsigned ROW_W = NCNT * SDR_CNT_W;
  localparam int unsigned HALF_W = SDR_CNT_W / 2;
  localparam int unsigned SRC_A = (NSRC > 1) ? $clog2(NSRC) : 1;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned HOST_WAIT = 16;
  localparam int unsigned AGE_W = $clog2(HOST_WAIT + 1);
  localparam logic [AGE_W-1:0] AGE_MAX = AGE_W'(HOST_WAIT);

  // Banks up to 4,096 bits sit on two-port register file macros (flops in
  // simulation) and take an event every cycle. Larger banks sit on one-port
  // macros and alternate read and write cycles.
  localparam bit DUAL = (ROWS * ROW_W <= 4096);

  // A macro is 256 rows deep, so a one-port bank asks for at least that many
  // and leaves the rows past ROWS unused.
  localparam int unsigned RAM_ROWS = (DUAL || ROWS >= 256) ? ROWS : 256;
  localparam int unsigned RAM_A = $clog2(RAM_ROWS);

  // events wait with one wide increment and a bit for every other counter
  typedef struct packed {
    logic [ROW_A-1:0] row;
    logic [INC_W-1:0] wide;
    logic [NCNT-1:0]  ones;
  } event_t;

  function automatic event_t pack_event(input logic [ROW_A-1:0] row,
                                        input logic [NCNT-1:0][INC_W-1:0] incr);
    event_t evt;
    evt.row  = row;
    evt.wide = incr[WIDE];
    for (int k = 0; k < NCNT; k++) begin
      evt.ones[k] = incr[k][0];
    end
    return evt;
  endfunction

  // ===========================================================================
  // Source FIFOs
  // ===========================================================================

  logic [NSRC-1:0] fifo_in_ready;
  logic [NSRC-1:0] fifo_valid;
  logic [NSRC-1:0] fifo_take;
  event_t [NSRC-1:0] fifo_head;
  logic [NSRC-1:0][FIFO_CNT_W-1:0] fifo_count;

  for (genvar s = 0; s < NSRC; s++) begin : g_src
    // deep FIFOs sit on a register file macro
    if (FIFO_DEPTH > 16) begin : g_ram
      sdr_fifo_ram #(
          .T    (event_t),
          .DEPTH(FIFO_DEPTH)
      ) u_fifo (
          .clk        (clk),
          .rst_n      (rst_n),
          .flush_i    (1'b0),
          .in_valid_i (evt_valid_i[s]),
          .in_ready_o (fifo_in_ready[s]),
          .in_data_i  (pack_event(evt_row_i[s], evt_incr_i[s])),
          .out_valid_o(fifo_valid[s]),
          .out_ready_i(fifo_take[s]),
          .out_data_o (fifo_head[s]),
          .count_o    (fifo_count[s])
      );
    end else begin : g_flops
      sdr_fifo #(
          .T    (event_t),
          .DEPTH(FIFO_DEPTH)
      ) u_fifo (
          .clk        (clk),
          .rst_n      (rst_n),
          .flush_i    (1'b0),
          .in_valid_i (evt_valid_i[s]),
          .in_ready_o (fifo_in_ready[s]),
          .in_data_i  (pack_event(evt_row_i[s], evt_incr_i[s])),
          .out_valid_o(fifo_valid[s]),
          .out_ready_i(fifo_take[s]),
          .out_data_o (fifo_head[s]),
          .count_o    (fifo_count[s])
      );
    end

    assign evt_room_o[s] = (32'(fifo_count[s]) + 2 <= FIFO_DEPTH);
  end

  // ===========================================================================
  // Issue: one row read per slot, host or event
  // ===========================================================================

  logic sweep_q;
  logic [ROW_A-1:0] sweep_row_q;
  logic write_slot_q;
  logic read_slot;
  logic [NSRC-1:0] arb_gnt;
  logic [SRC_A-1:0] arb_idx;
  logic arb_valid;
  event_t grant;
  logic hazard;
  logic take;
  logic host_pend_q;
  logic [ROW_A-1:0] host_row_q;
  logic [CNT_A-1:0] host_cnt_q;
  logic [AGE_W-1:0] host_age_q;
  logic host_issue;

  // stage registers
  logic b_valid_q;
  logic b_host_q;
  logic [ROW_A-1:0] b_row_q;
  logic [INC_W-1:0] b_wide_q;
  logic [NCNT-1:0] b_ones_q;
  logic c_valid_q;
  logic [ROW_A-1:0] c_row_q;
  logic [NCNT-1:0][HALF_W-1:0] c_low_q;
  logic [NCNT-1:0][HALF_W-1:0] c_high_q;
  logic [NCNT-1:0] c_carry_q;
  logic w_valid_q;
  logic [ROW_A-1:0] issue_row;
  logic [ROW_A-1:0] read_row;
  logic w_pend_q;
  logic [ROW_A-1:0] w_row_q;
  logic [ROW_W-1:0] w_data_q;

  assign read_slot = !sweep_q && (DUAL || !write_slot_q);
  assign issue_row = host_issue ? host_row_q : grant.row;
  assign grant = fifo_head[arb_idx];

  // a row one stage ahead has no result yet to bypass, so it waits a cycle
  assign hazard = DUAL && b_valid_q && !b_host_q && (b_row_q == grant.row);

  assign host_issue = read_slot && host_pend_q && (!arb_valid || hazard || (host_age_q == AGE_MAX));
  assign take = read_slot && arb_valid && !hazard && !host_issue;

  for (genvar s = 0; s < NSRC; s++) begin : g_take
    assign fifo_take[s] = take && arb_gnt[s];
  end

  if (NSRC > 1) begin : g_arb
    sdr_rr_arb #(
        .N(NSRC)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req_i      (fifo_valid),
        .take_i     (take),
        .gnt_o      (arb_gnt),
        .gnt_idx_o  (arb_idx),
        .gnt_valid_o(arb_valid)
    );
  end else begin : g_one_source
    assign arb_gnt   = fifo_valid;
    assign arb_idx   = '0;
    assign arb_valid = fifo_valid[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q      <= 1'b1;
      sweep_row_q  <= '0;
      write_slot_q <= 1'b0;
      host_pend_q  <= 1'b0;
      host_age_q   <= '0;
    end else begin
      if (sweep_q) begin
        sweep_row_q <= sweep_row_q + ROW_A'(1);
        if (sweep_row_q == ROW_A'(ROWS - 1)) begin
          sweep_q <= 1'b0;
        end
      end else begin
        write_slot_q <= !write_slot_q;
      end

      if (rd_req_i) begin
        host_pend_q <= 1'b1;
        host_age_q  <= '0;
      end else if (host_issue) begin
        host_pend_q <= 1'b0;
      end else if (host_pend_q && host_age_q != AGE_MAX) begin
        host_age_q <= host_age_q + AGE_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_req_i) begin
      host_row_q <= rd_row_i;
      host_cnt_q <= rd_cnt_i;
    end
  end

  // ===========================================================================
  // Read, add low halves, add high halves, write back
  // ===========================================================================

  logic [ROW_W-1:0] ram_rdata;
  logic [ROW_W-1:0] base;
  logic [ROW_W-1:0] result;
  logic [NCNT-1:0][HALF_W:0] low_sum;

  // Same-address bypass from the row written last. The row compare is made
  // at issue, against the row that the write register will hold one cycle
  // later, so that only a multiplexer sits between the RAM and the adders.
  logic issue_row_written;
  logic bypass_q;

  assign issue_row_written = c_valid_q ? (c_row_q == issue_row) : (w_valid_q && w_row_q == issue_row);
  assign base = bypass_q ? w_data_q : ram_rdata;

  always_comb begin
    for (int k = 0; k < NCNT; k++) begin
      low_sum[k] = {1'b0, base[k*SDR_CNT_W+:HALF_W]}
          + ((k == WIDE) ? (HALF_W + 1)'(b_wide_q) : (HALF_W + 1)'(b_ones_q[k]));
      result[k*SDR_CNT_W+:SDR_CNT_W] = {c_high_q[k] + HALF_W'(c_carry_q[k]), c_low_q[k]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_host_q  <= 1'b0;
      c_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
      w_pend_q  <= 1'b0;
    end else begin
      b_valid_q <= take || host_issue;
      b_host_q  <= host_issue;
      c_valid_q <= b_valid_q && !b_host_q;
      if (c_valid_q) begin
        w_valid_q <= 1'b1;
      end
      w_pend_q <= c_valid_q && !DUAL;
    end
  end

  always_ff @(posedge clk) begin
    b_row_q  <= issue_row;
    bypass_q <= issue_row_written;
    b_wide_q <= grant.wide;
    b_ones_q <= grant.ones;
    c_row_q  <= b_row_q;
    for (int k = 0; k < NCNT; k++) begin
      c_low_q[k]   <= low_sum[k][HALF_W-1:0];
      c_carry_q[k] <= low_sum[k][HALF_W];
      c_high_q[k]  <= base[k*SDR_CNT_W+HALF_W+:HALF_W];
    end
    if (c_valid_q) begin
      w_row_q  <= c_row_q;
      w_data_q <= result;
    end
  end

  // host read data, with the bypass applied
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rsp_valid_o <= 1'b0;
    end else begin
      rd_rsp_valid_o <= b_valid_q && b_host_q;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid_q && b_host_q) begin
      rd_data_o <= base[host_cnt_q*SDR_CNT_W+:SDR_CNT_W];
    end
  end

  assign init_done_o = !sweep_q;

  // ===========================================================================
  // RAM
  // ===========================================================================

  logic [ROW_A-1:0] write_row;

  // Rows past the end fold to row 0. Only the state before the first reset
  // can hold one, and the RAM is never addressed outside its depth.
  function automatic logic [ROW_A-1:0] fold(input logic [ROW_A-1:0] row);
    return (32'(row) < ROWS) ? row : '0;
  endfunction

  assign read_row = fold(issue_row);

  if (DUAL) begin : g_dual
    assign write_row = fold(sweep_q ? sweep_row_q : c_row_q);

    sdr_ram_1r1w #(
        .WIDTH  (ROW_W),
        .DEPTH  (ROWS),
        .REGFILE(ROWS <= 64)
    ) u_ram (
        .clk    (clk),
        .we_i   (sweep_q || c_valid_q),
        .waddr_i(write_row),
        .wdata_i(sweep_q ? '0 : result),
        .re_i   (take || host_issue),
        .raddr_i(read_row),
        .rdata_o(ram_rdata)
    );
  end else begin : g_single
    logic ram_we;

    assign ram_we = sweep_q || w_pend_q;
    assign write_row = fold(sweep_q ? sweep_row_q : w_row_q);

    sdr_ram_sp #(
        .WIDTH       (ROW_W),
        .DEPTH       (RAM_ROWS),
        .READ_LATENCY(1)
    ) u_ram (
        .clk    (clk),
        .req_i  (ram_we || take || host_issue),
        .we_i   (ram_we),
        .addr_i (RAM_A'(ram_we ? write_row : read_row)),
        .wdata_i(sweep_q ? '0 : w_data_q),
        .rdata_o(ram_rdata)
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  function automatic bit narrow_ok(input logic [NCNT-1:0][INC_W-1:0] incr);
    for (int k = 0; k < NCNT; k++) begin
      if (k != WIDE && (incr[k] & ~INC_W'(1)) != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  for (genvar s = 0; s < NSRC; s++) begin : g_check
    a_no_loss :
    assert property (@(posedge clk) disable iff (!rst_n) evt_valid_i[s] |-> fifo_in_ready[s])
    else $error("sdr_regs_cnt_bank: event of source %0d lost on a full FIFO", s);
    a_narrow_increments :
    assert property (@(posedge clk) disable iff (!rst_n) evt_valid_i[s] |-> narrow_ok(
        evt_incr_i[s]
    ))
    else $error("sdr_regs_cnt_bank: source %0d adds more than one to a narrow counter", s);
    a_row_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        evt_valid_i[s] |-> (32'(evt_row_i[s]) < ROWS))
    else $error("sdr_regs_cnt_bank: event row of source %0d out of range", s);
  end
  a_one_host_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_i |-> !host_pend_q && !b_host_q)
  else $error("sdr_regs_cnt_bank: second host read while one is outstanding");
  a_host_read_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_i |-> (32'(rd_row_i) < ROWS) && (32'(rd_cnt_i) < NCNT))
  else $error("sdr_regs_cnt_bank: host read out of range");
  a_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n) w_pend_q |-> write_slot_q)
  else $error("sdr_regs_cnt_bank: write-back outside its write slot");
  if (!DUAL) begin : g_slot_check
    a_no_read_in_write_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        take || host_issue |-> !write_slot_q && !sweep_q)
    else $error("sdr_regs_cnt_bank: read issued in a write slot");
  end
  a_bypass_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid_q |-> (bypass_q == (w_valid_q && (w_row_q == b_row_q))))
  else $error("sdr_regs_cnt_bank: early bypass select disagrees with the written row");
  a_no_adjacent_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid_q && !b_host_q && c_valid_q |-> (b_row_q != c_row_q))
  else $error("sdr_regs_cnt_bank: same row one stage apart without a result to bypass");
  a_host_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_pend_q && (host_age_q == AGE_MAX) && read_slot |-> host_issue)
  else $error("sdr_regs_cnt_bank: aged host read not issued");
`endif

endmodule
