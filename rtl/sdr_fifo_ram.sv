// =============================================================================
// sdr_fifo_ram.sv : first-word-fall-through FIFO on a register file
// =============================================================================

module sdr_fifo_ram #(
    parameter  type         T     = logic [31:0],
    parameter  int unsigned DEPTH = 64,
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

  // ===========================================================================
  // Head and counts
  // ===========================================================================

  // The head word sits in a register, or on the RAM output in the cycle after
  // its read, so a pop and the read of the next word share one cycle.
  T out_q;
  T ram_rdata;
  logic out_valid_q;
  logic rd_pend_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [CNT_W-1:0] ram_count_q;
  logic [CNT_W-1:0] count_q;
  logic head_valid;
  logic push;
  logic pop;
  logic head_free;
  logic ram_read;
  logic bypass;
  logic ram_write;

  assign head_valid = out_valid_q || rd_pend_q;
  assign out_valid_o = head_valid;
  assign out_data_o = rd_pend_q ? ram_rdata : out_q;
  assign in_ready_o = (count_q != CNT_W'(DEPTH));
  assign count_o = count_q;

  assign push = in_valid_i && in_ready_o;
  assign pop = head_valid && out_ready_i;
  assign head_free = !head_valid || pop;
  assign ram_read = head_free && (ram_count_q != '0);
  assign bypass = head_free && (ram_count_q == '0) && push;
  assign ram_write = push && !bypass;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + PTR_W'(1);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      rd_pend_q   <= 1'b0;
      rd_ptr_q    <= '0;
      wr_ptr_q    <= '0;
      ram_count_q <= '0;
      count_q     <= '0;
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
      rd_pend_q   <= 1'b0;
      rd_ptr_q    <= '0;
      wr_ptr_q    <= '0;
      ram_count_q <= '0;
      count_q     <= '0;
    end else begin
      out_valid_q <= !head_free || bypass;
      rd_pend_q   <= ram_read;
      if (ram_read) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (ram_write) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      ram_count_q <= ram_count_q + CNT_W'(ram_write) - CNT_W'(ram_read);
      count_q     <= count_q + CNT_W'(push) - CNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (bypass) begin
      out_q <= in_data_i;
    end else if (!head_free) begin
      out_q <= out_data_o;
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  sdr_ram_1r1w #(
      .WIDTH  ($bits(T)),
      .DEPTH  (DEPTH),
      .REGFILE(1'b1)
  ) u_ram (
      .clk    (clk),
      .we_i   (ram_write && !flush_i),
      .waddr_i(wr_ptr_q),
      .wdata_i(in_data_i),
      .re_i   (ram_read && !flush_i),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= DEPTH)
  else $error("sdr_fifo_ram: count above depth");
  a_count_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_q == ram_count_q + CNT_W'(head_valid))
  else $error("sdr_fifo_ram: count is not the RAM words plus the head");
  a_head_one_place :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_valid_q && rd_pend_q))
  else $error("sdr_fifo_ram: head both in the register and on the RAM output");
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush_i)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("sdr_fifo_ram: head changed while waiting");
  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_read && ram_write |-> rd_ptr_q != wr_ptr_q)
  else $error("sdr_fifo_ram: read and write of one word in one cycle");
  a_known_ctl :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid_i, out_ready_i, flush_i}
  ))
  else $error("sdr_fifo_ram: unknown handshake");
`endif

endmodule
