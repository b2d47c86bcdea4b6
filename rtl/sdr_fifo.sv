// =============================================================================
// sdr_fifo.sv : synchronous first-word-fall-through FIFO in flops
// =============================================================================

module sdr_fifo #(
    parameter type T = logic [31:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             flush_i,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  T                 in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output T                 out_data_o,
    output logic [CNT_W-1:0] count_o
);

  T mem_q[DEPTH];
  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [CNT_W-1:0] count_q;
  logic push;
  logic pop;

  assign in_ready_o = (count_q != CNT_W'(DEPTH));
  assign out_valid_o = (count_q != '0);
  assign out_data_o = mem_q[rd_ptr_q];
  assign count_o = count_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + PTR_W'(1);
  endfunction

  // pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      count_q <= count_q + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // storage
  always_ff @(posedge clk) begin
    if (push && !flush_i) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= DEPTH)
  else $error("sdr_fifo: count above depth");
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush_i)
      out_valid_o && !out_ready_i |=> out_valid_o)
  else $error("sdr_fifo: output valid withdrawn");
  a_full_drains :
  assert property (@(posedge clk) disable iff (!rst_n) !in_ready_o && out_ready_i |=> in_ready_o)
  else $error("sdr_fifo: full after a read");
  a_ptr_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(wr_ptr_q) == ((32'(rd_ptr_q) + 32'(count_q) >= DEPTH) ?
          32'(rd_ptr_q) + 32'(count_q) - DEPTH : 32'(rd_ptr_q) + 32'(count_q)))
  else $error("sdr_fifo: write pointer is not read pointer plus count");
  a_known_ctl :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid_i, out_ready_i, flush_i}
  ))
  else $error("sdr_fifo: unknown handshake");
`endif

endmodule
