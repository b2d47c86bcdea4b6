// =============================================================================
// sdr_frer_stat.sv : recovery counter events, paced to the bank
// =============================================================================

module sdr_frer_stat
  import sdr_pkg::*;
#(
    parameter  int unsigned DEPTH = 16,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic          clk,
    input  logic          rst_n,
    // events of the two recovery steps of one frame and of one scan visit
    input  sdr_stat_evt_t ind_i,
    input  sdr_stat_evt_t rcvy_i,
    input  sdr_stat_evt_t scan_i,
    // a scan visit may start
    output logic          scan_room_o,
    output sdr_stat_evt_t stat_o
);

  // Room kept for a visit: the three held events, three frames of two
  // events each and the visit itself, less four sends, with margin.
  localparam int unsigned VISIT_ROOM = 8;

  if (DEPTH <= VISIT_ROOM) begin : g_bad_depth
    $error("sdr_frer_stat: depth must exceed the room kept for a visit");
  end

  // ===========================================================================
  // Held events
  // ===========================================================================

  sdr_stat_evt_t ind_q;
  sdr_stat_evt_t rcvy_q;
  sdr_stat_evt_t scan_q;
  sdr_stat_evt_t push_data;
  logic push;
  logic push_ready;

  always_comb begin
    push_data = scan_q;
    if (ind_q.valid) begin
      push_data = ind_q;
    end else if (rcvy_q.valid) begin
      push_data = rcvy_q;
    end
  end

  assign push = ind_q.valid || rcvy_q.valid || scan_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ind_q  <= '0;
      rcvy_q <= '0;
      scan_q <= '0;
    end else begin
      if (ind_i.valid) begin
        ind_q <= ind_i;
      end else if (ind_q.valid) begin
        ind_q.valid <= 1'b0;
      end

      if (rcvy_i.valid) begin
        rcvy_q <= rcvy_i;
      end else if (rcvy_q.valid && !ind_q.valid) begin
        rcvy_q.valid <= 1'b0;
      end

      if (scan_i.valid) begin
        scan_q <= scan_i;
      end else if (scan_q.valid && !ind_q.valid && !rcvy_q.valid) begin
        scan_q.valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Queue and send
  // ===========================================================================

  // The recovery bank takes one event every two cycles, so events leave at
  // that rate and any backlog stays here, where the scan can see it.
  logic out_valid;
  logic pop;
  logic sent_q;
  logic [CNT_W-1:0] count;
  sdr_stat_evt_t out_data;

  sdr_fifo #(
      .T    (sdr_stat_evt_t),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (push_ready),
      .in_data_i  (push_data),
      .out_valid_o(out_valid),
      .out_ready_i(pop),
      .out_data_o (out_data),
      .count_o    (count)
  );

  assign pop = out_valid && !sent_q;
  assign scan_room_o = (32'(count) <= DEPTH - VISIT_ROOM) && !scan_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= 1'b0;
      stat_o <= '0;
    end else begin
      sent_q <= pop;
      stat_o <= pop ? out_data : '0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_ready)
  else $error("sdr_frer_stat: event queue full");

  a_ind_held :
  assert property (@(posedge clk) disable iff (!rst_n) ind_i.valid |-> !ind_q.valid)
  else $error("sdr_frer_stat: individual recovery event overwritten");

  a_rcvy_held :
  assert property (@(posedge clk) disable iff (!rst_n) rcvy_i.valid |-> !rcvy_q.valid)
  else $error("sdr_frer_stat: sequence recovery event overwritten");

  a_scan_held :
  assert property (@(posedge clk) disable iff (!rst_n) scan_i.valid |-> !scan_q.valid)
  else $error("sdr_frer_stat: scan event overwritten");

  // every event taken is sent, queued or held
  longint unsigned taken_q;
  longint unsigned sent_total_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q      <= 0;
      sent_total_q <= 0;
    end else begin
      taken_q <= taken_q + longint'(ind_i.valid) + longint'(rcvy_i.valid) + longint'(scan_i.valid);
      sent_total_q <= sent_total_q + longint'(stat_o.valid);
    end
  end

  a_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken_q == sent_total_q + longint'(stat_o.valid) + longint'(count) +
      longint'(ind_q.valid) + longint'(rcvy_q.valid) + longint'(scan_q.valid))
  else $error("sdr_frer_stat: events taken and sent do not balance");

  a_bank_rate :
  assert property (@(posedge clk) disable iff (!rst_n) stat_o.valid |=> !stat_o.valid)
  else $error("sdr_frer_stat: events sent faster than the bank takes them");
`endif

endmodule
