// =============================================================================
// sdr_ing_descq.sv : descriptor queue ahead of classification
// =============================================================================

module sdr_ing_descq
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter type desc_t = sdr_desc_t,
    localparam int unsigned DEPTH = CFG.desc_queue
) (
    input  logic  clk,
    input  logic  rst_n,
    // from the descriptor arbiter
    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  desc_t in_i,
    // to classification, one descriptor per interval at most
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output desc_t out_o,
    // few enough descriptors queued for a commit token to go in
    output logic  token_room_o
);

  localparam int unsigned GAP = CFG.desc_interval;
  localparam int unsigned GAP_W = $clog2(GAP + 1);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned TOTAL_W = $clog2(DEPTH + 3);

  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [CNT_W-1:0] stored_q;
  logic rd_pend_q;
  logic out_valid_q;
  desc_t out_q;
  desc_t ram_rdata;
  logic [GAP_W-1:0] gap_q;
  logic room_q;

  logic accept;
  logic read;
  logic bypass_free;
  logic bypass;
  logic write;
  logic [CNT_W-1:0] stored_next;
  logic out_valid_next;
  logic [TOTAL_W-1:0] total_next;

  // ===========================================================================
  // Port use and output spacing
  // ===========================================================================

  // The RAM has one port. A read takes it first, and the arbiter holds its
  // descriptor for that cycle, which costs nothing because both sides move
  // at most one descriptor per interval.
  assign accept = out_valid_q && out_ready_i;
  assign read = !out_valid_q && !rd_pend_q && (gap_q <= GAP_W'(1)) && (stored_q != '0);
  assign bypass_free = !out_valid_q && !rd_pend_q && (gap_q == '0) && (stored_q == '0);
  assign bypass = in_valid_i && bypass_free;
  assign write = in_valid_i && !bypass && !read && (stored_q != CNT_W'(DEPTH));
  assign in_ready_o = bypass_free || (!read && (stored_q != CNT_W'(DEPTH)));

  // A read issued GAP-2 cycles after an acceptance lands GAP cycles after it.
  // While a backlog drains, descriptors leave one cycle further apart, so a
  // counter bank that takes two events per descriptor at one event every two
  // cycles keeps room for host reads through a long catch-up.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
    end else if (accept) begin
      gap_q <= room_q ? GAP_W'(GAP - 2) : GAP_W'(GAP - 1);
    end else if (gap_q != '0) begin
      gap_q <= gap_q - GAP_W'(1);
    end
  end

  // ===========================================================================
  // Pointers and counts
  // ===========================================================================

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + PTR_W'(1);
  endfunction

  assign stored_next = stored_q + CNT_W'(write) - CNT_W'(read);
  assign out_valid_next = (out_valid_q && !accept) || bypass || rd_pend_q;
  assign total_next = TOTAL_W'(stored_next) + TOTAL_W'(read) + TOTAL_W'(out_valid_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q    <= '0;
      wr_ptr_q    <= '0;
      stored_q    <= '0;
      rd_pend_q   <= 1'b0;
      out_valid_q <= 1'b0;
      room_q      <= 1'b1;
    end else begin
      if (read) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (write) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      stored_q    <= stored_next;
      rd_pend_q   <= read;
      out_valid_q <= out_valid_next;
      room_q      <= (32'(total_next) <= CFG.token_backlog);
    end
  end

  // ===========================================================================
  // Storage and output register
  // ===========================================================================

  sdr_ram_sp #(
      .WIDTH       ($bits(desc_t)),
      .DEPTH       (DEPTH),
      .READ_LATENCY(1)
  ) u_ram (
      .clk    (clk),
      .req_i  (read || write),
      .we_i   (write),
      .addr_i (write ? wr_ptr_q : rd_ptr_q),
      .wdata_i(in_i),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (bypass) begin
      out_q <= in_i;
    end else if (rd_pend_q) begin
      out_q <= ram_rdata;
    end
  end

  assign out_valid_o  = out_valid_q;
  assign out_o        = out_q;
  assign token_room_o = room_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if (GAP < 3) begin : g_bad_interval
    $error("sdr_ing_descq: descriptor interval below 3 cycles");
  end
  if (DEPTH != 2 ** PTR_W) begin : g_bad_depth
    $error("sdr_ing_descq: depth must be a power of two");
  end

`ifndef SYNTHESIS
  logic out_stall;

  assign out_stall = out_valid_o && !out_ready_i;

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_stall |=> out_valid_o)
  else $error("sdr_ing_descq: descriptor withdrawn while stalled");
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_stall |=> $stable(out_o))
  else $error("sdr_ing_descq: out_o changed while stalled");
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> !accept [* (GAP - 1)])
  else $error("sdr_ing_descq: descriptors closer than the interval");
  a_catch_up_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) accept && !room_q |=> !accept [* GAP])
  else $error("sdr_ing_descq: backlog drained faster than one descriptor per interval plus one");
  a_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(read && write))
  else $error("sdr_ing_descq: read and write in one cycle");
  a_head_one_place :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_valid_q && rd_pend_q))
  else $error("sdr_ing_descq: head both in the register and on the RAM output");
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(stored_q) <= DEPTH)
  else $error("sdr_ing_descq: count above depth");
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) bypass |-> (stored_q == '0) && !rd_pend_q)
  else $error("sdr_ing_descq: descriptor passed queued ones");
  a_ptr_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(wr_ptr_q) == (32'(rd_ptr_q) + 32'(stored_q)) % DEPTH)
  else $error("sdr_ing_descq: write pointer is not read pointer plus count");
  a_known_ctl :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid_i, out_ready_i}))
  else $error("sdr_ing_descq: unknown handshake");
`endif

endmodule
