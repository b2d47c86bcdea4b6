// =============================================================================
// sdr_stage_fifo.sv : RAM-backed staging FIFO with commit markers
// =============================================================================

module sdr_stage_fifo
  import sdr_pkg::*;
#(
    parameter type T = sdr_stage_t,
    parameter int unsigned DEPTH = 65,
    // keep the entries on 64 x 64 register file macros
    parameter bit REGFILE = 1'b0,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  T                 in_i,
    input  logic             drop_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output T                 out_o,
    output logic [CNT_W-1:0] count_o
);

  // The output register holds one entry, and the RAM is never full while it
  // is empty, so register file macros of DEPTH - 1 rows are enough.
  localparam int unsigned W = $bits(T);
  localparam int unsigned RAM_DEPTH = REGFILE ? DEPTH - 1 : DEPTH;
  localparam int unsigned RAM_A = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1;
  localparam int unsigned RAM_MAX_BITS = 4096;
  localparam int unsigned MAX_SLICE_W = REGFILE ? W : RAM_MAX_BITS / RAM_DEPTH;
  localparam int unsigned SLICES = (W + MAX_SLICE_W - 1) / MAX_SLICE_W;
  localparam int unsigned SLICE_W = (W + SLICES - 1) / SLICES;

  if (MAX_SLICE_W == 0) begin : g_too_deep
    $error("sdr_stage_fifo: DEPTH too large for one RAM slice");
  end

  // ===========================================================================
  // Pointers and counts
  // ===========================================================================

  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [CNT_W-1:0] ram_count_q;
  logic [CNT_W-1:0] count_q;
  logic [CNT_W-1:0] tail_q;
  logic out_valid_q;
  logic push;
  logic pop;
  logic ram_read;
  logic [CNT_W-1:0] kept;
  logic [CNT_W-1:0] tail_after_pop;
  logic [CNT_W-1:0] drop_count;
  logic [CNT_W-1:0] ram_drop;
  logic out_dropped;

  function automatic logic [PTR_W-1:0] ptr_next(input logic [PTR_W-1:0] ptr);
    return (32'(ptr) == RAM_DEPTH - 1) ? '0 : ptr + PTR_W'(1);
  endfunction

  function automatic logic [PTR_W-1:0] ptr_back(input logic [PTR_W-1:0] ptr,
                                                input logic [CNT_W-1:0] n);
    return (32'(ptr) >= 32'(n)) ? PTR_W'(32'(ptr) - 32'(n)) :
        PTR_W'(32'(ptr) + RAM_DEPTH - 32'(n));
  endfunction

  // While drop_i is high no entry is taken. Each drop cycle removes the
  // entries behind the last marker, which are left only in the first one,
  // and the owner keeps reading the entries ahead of it throughout.
  assign in_ready_o = (count_q < CNT_W'(DEPTH)) && !drop_i;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_q && out_ready_i;
  assign out_valid_o = out_valid_q;
  assign count_o = count_q;

  // The tail counts entries behind the last marker that are still stored,
  // so a consumer that pops past the marker cannot make it overflow.
  assign kept = count_q - CNT_W'(pop);
  assign tail_after_pop = tail_q - CNT_W'(pop && (tail_q == count_q));

  // drop the youngest entries, RAM first, then the output register
  assign drop_count = drop_i ? tail_after_pop : '0;
  assign ram_drop = (drop_count < ram_count_q) ? drop_count : ram_count_q;
  assign out_dropped = drop_count > ram_count_q;

  // A drop that empties the RAM holds the read off, because the row at the
  // read pointer is then one of the dropped entries. Only the pop is late
  // here, so the compares come straight from the flops.
  logic tail_ge_ram;
  logic tail_eq_ram;
  logic ram_emptied;

  assign tail_ge_ram = tail_q >= ram_count_q;
  assign tail_eq_ram = tail_q == ram_count_q;
  assign ram_emptied = drop_i && tail_ge_ram && !(pop && (tail_q == count_q) && tail_eq_ram);
  assign ram_read = (ram_count_q != '0) && (!out_valid_q || out_ready_i) && !ram_emptied;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      ram_count_q <= '0;
      count_q     <= '0;
      tail_q      <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= ptr_next(wr_ptr_q);
      end else if (drop_i) begin
        wr_ptr_q <= ptr_back(wr_ptr_q, ram_drop);
      end
      if (ram_read) begin
        rd_ptr_q <= ptr_next(rd_ptr_q);
      end
      ram_count_q <= ram_count_q + CNT_W'(push) - CNT_W'(ram_read) - ram_drop;
      count_q     <= kept + CNT_W'(push) - drop_count;

      if (drop_i) begin
        tail_q <= '0;
      end else if (push) begin
        tail_q <= in_i.marker ? '0 : tail_after_pop + CNT_W'(1);
      end else begin
        tail_q <= tail_after_pop;
      end

      if (ram_read) begin
        out_valid_q <= 1'b1;
      end else if (pop || out_dropped) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  // The entries are cut into column slices so that each stays within the
  // two-port wrapper. Its read register is the output stage.
  logic [W-1:0] wdata;
  logic [W-1:0] rdata;
  logic [RAM_A-1:0] waddr;
  logic [RAM_A-1:0] raddr;

  // Pointers past the depth are folded to 0. They occur only in random
  // state before the first reset, which would otherwise address past the RAM.
  assign waddr = (32'(wr_ptr_q) < RAM_DEPTH) ? RAM_A'(wr_ptr_q) : '0;
  assign raddr = (32'(rd_ptr_q) < RAM_DEPTH) ? RAM_A'(rd_ptr_q) : '0;

  assign wdata = W'(in_i);

  // A register file macro drives its read word only in the cycle after the
  // read, so the head is captured there and held.
  if (REGFILE) begin : g_head
    logic fresh_q;
    logic [W-1:0] head_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fresh_q <= 1'b0;
      end else begin
        fresh_q <= ram_read;
      end
    end

    always_ff @(posedge clk) begin
      if (fresh_q) begin
        head_q <= rdata;
      end
    end

    assign out_o = T'(fresh_q ? rdata : head_q);
  end else begin : g_ram_head
    assign out_o = T'(rdata);
  end

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    localparam int unsigned LO = s * SLICE_W;
    localparam int unsigned SW = (LO + SLICE_W <= W) ? SLICE_W : W - LO;

    sdr_ram_1r1w #(
        .WIDTH  (SW),
        .DEPTH  (RAM_DEPTH),
        .REGFILE(REGFILE)
    ) u_ram (
        .clk    (clk),
        .we_i   (push),
        .waddr_i(waddr),
        .wdata_i(wdata[LO+:SW]),
        .re_i   (ram_read),
        .raddr_i(raddr),
        .rdata_o(rdata[LO+:SW])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // entries up to and including the last marker, kept apart from the tail
  // count so that the drop is checked against an independent figure
  logic [CNT_W-1:0] owned_q;
  logic [CNT_W-1:0] owned_after_pop;

  assign owned_after_pop = owned_q - CNT_W'(pop && (owned_q != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else if (push && in_i.marker) begin
      owned_q <= kept + CNT_W'(1);
    end else begin
      owned_q <= owned_after_pop;
    end
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CNT_W'(DEPTH))
  else $error("sdr_stage_fifo: count above depth");

  a_ram_fits :
  assert property (@(posedge clk) disable iff (!rst_n) ram_count_q <= CNT_W'(RAM_DEPTH))
  else $error("sdr_stage_fifo: more entries than RAM rows");

  a_counts :
  assert property (@(posedge clk) disable iff (!rst_n) count_q == ram_count_q + CNT_W'(out_valid_q))
  else $error("sdr_stage_fifo: count and storage disagree");

  a_tail_range :
  assert property (@(posedge clk) disable iff (!rst_n) tail_q <= count_q)
  else $error("sdr_stage_fifo: more tail entries than stored");

  a_owned_range :
  assert property (@(posedge clk) disable iff (!rst_n) owned_q <= count_q)
  else $error("sdr_stage_fifo: more owned entries than stored");

  a_drop_keeps_owned :
  assert property (@(posedge clk) disable iff (!rst_n) drop_i |=> (count_q == $past(
      owned_after_pop
  )) && (tail_q == '0))
  else $error("sdr_stage_fifo: drop removed an owned entry or kept a tail entry");

  // a drop never holds back an entry that a commit owns
  a_owned_served :
  assert property (@(posedge clk) disable iff (!rst_n) owned_after_pop != '0 |=> out_valid_o)
  else $error("sdr_stage_fifo: owned entry stored but not offered");

  a_full_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      (count_q == CNT_W'(DEPTH)) && out_ready_i |=> count_q != CNT_W'(DEPTH))
  else $error("sdr_stage_fifo: full after a read");

  a_no_push_in_drop :
  assert property (@(posedge clk) disable iff (!rst_n) drop_i |-> !push)
  else $error("sdr_stage_fifo: entry taken during a drop");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_o && !out_ready_i && !drop_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("sdr_stage_fifo: output changed while held");

  a_known_ctl :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid_i, out_ready_i, drop_i}
  ))
  else $error("sdr_stage_fifo: unknown handshake");
`endif

endmodule
