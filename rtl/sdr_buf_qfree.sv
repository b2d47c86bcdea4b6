// =============================================================================
// sdr_buf_qfree.sv : free queue-entry cache and free list
// =============================================================================

module sdr_buf_qfree
  import sdr_pkg::*;
#(
    parameter int unsigned CACHE_DEPTH = 8,
    parameter int unsigned RET_DEPTH = 4,
    localparam int unsigned QE_W = SDR_QENTRY_W,
    localparam int unsigned CNT_W = SDR_QENTRY_W + 1
) (
    input  logic             clk,
    input  logic             rst_n,
    // cache head for the enqueue engine
    output logic             ent_valid_o,
    output logic [ QE_W-1:0] ent_o,
    input  logic             ent_take_i,
    input  logic             enq_busy_i,
    // entries returned by dequeues
    input  logic             ret_valid_i,
    input  logic [ QE_W-1:0] ret_i,
    output logic             ret_room_o,
    // next-entry RAM cycles left over by dequeues and enqueues
    input  logic             slot_i,
    output logic             ram_req_o,
    output logic             ram_we_o,
    output logic [ QE_W-1:0] ram_addr_o,
    output logic [ QE_W-1:0] ram_wdata_o,
    input  logic [ QE_W-1:0] ram_rdata_i,
    output logic [CNT_W-1:0] free_count_o
);

  localparam int unsigned CACHE_CNT_W = $clog2(CACHE_DEPTH + 1);
  localparam int unsigned RET_CNT_W = $clog2(RET_DEPTH + 1);

  // ===========================================================================
  // Returned entries
  // ===========================================================================

  logic ret_out_valid;
  logic ret_pop;
  logic [QE_W-1:0] ret_out;
  logic [RET_CNT_W-1:0] ret_count;

  // unused FIFO status left open
  /* verilator lint_off PINCONNECTEMPTY */
  sdr_fifo #(
      .T    (logic [QE_W-1:0]),
      .DEPTH(RET_DEPTH)
  ) u_ret_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (ret_valid_i),
      .in_ready_o (),
      .in_data_i  (ret_i),
      .out_valid_o(ret_out_valid),
      .out_ready_i(ret_pop),
      .out_data_o (ret_out),
      .count_o    (ret_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // room for the dequeue in flight and one more
  assign ret_room_o = (ret_count <= RET_CNT_W'(RET_DEPTH - 2));

  // ===========================================================================
  // Sources: returned entries, fresh pointer, free list
  // ===========================================================================

  logic [CNT_W-1:0] fresh_q;
  logic [QE_W-1:0] list_head_q;
  logic [CNT_W-1:0] list_count_q;
  logic pop_wait_q;
  logic [CNT_W-1:0] out_q;
  logic rearm;

  logic cache_room;
  logic [CACHE_CNT_W-1:0] cache_count;
  logic fresh_left;
  logic ret_to_cache;
  logic fresh_push;
  logic list_pop;
  logic spill;
  logic cache_push;
  logic [QE_W-1:0] cache_in;

  // Returned entries go straight back into the cache, so the free list only
  // sees the overflow. After reset the fresh pointer hands out every entry
  // once, so no initialization walk is needed.
  //
  // Every list pop costs a next RAM read, which a burst of enqueues leaves no
  // room for, so a fill fed from the list runs at half rate. When every entry
  // is free again the list and the cache are dropped and the fresh pointer
  // restarts at zero. This waits for an idle enqueue engine, so no entry is
  // taken from the cache as it is flushed.
  assign rearm = (out_q == '0) && !ret_out_valid && (list_count_q != '0) && !enq_busy_i;
  assign fresh_left = (fresh_q != CNT_W'(SDR_NUM_QENTRIES));
  assign ret_to_cache = ret_out_valid && cache_room;
  assign fresh_push = !ret_to_cache && cache_room && fresh_left;
  assign list_pop = !ret_to_cache && cache_room && !fresh_left && (list_count_q != '0) && !pop_wait_q
      && slot_i;
  assign spill = ret_out_valid && !cache_room && !pop_wait_q && slot_i;
  assign ret_pop = ret_to_cache || spill;
  assign cache_push = ret_to_cache || fresh_push || list_pop;

  always_comb begin
    if (ret_to_cache) begin
      cache_in = ret_out;
    end else if (fresh_push) begin
      cache_in = fresh_q[QE_W-1:0];
    end else begin
      cache_in = list_head_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q      <= '0;
      list_count_q <= '0;
      pop_wait_q   <= 1'b0;
      out_q        <= '0;
    end else begin
      if (rearm) begin
        fresh_q      <= '0;
        list_count_q <= '0;
      end else begin
        if (fresh_push) begin
          fresh_q <= fresh_q + CNT_W'(1);
        end
        list_count_q <= list_count_q + CNT_W'(spill) - CNT_W'(list_pop);
      end
      pop_wait_q <= list_pop;
      out_q      <= out_q + CNT_W'(ent_take_i) - CNT_W'(ret_valid_i);
    end
  end

  // the successor of a popped head arrives one cycle after its read
  always_ff @(posedge clk) begin
    if (spill) begin
      list_head_q <= ret_out;
    end else if (pop_wait_q) begin
      list_head_q <= ram_rdata_i;
    end
  end

  assign ram_req_o   = list_pop || spill;
  assign ram_we_o    = spill;
  assign ram_addr_o  = spill ? ret_out : list_head_q;
  assign ram_wdata_o = list_head_q;

  // ===========================================================================
  // Cache
  // ===========================================================================

  logic cache_ready;

  sdr_fifo #(
      .T    (logic [QE_W-1:0]),
      .DEPTH(CACHE_DEPTH)
  ) u_cache (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (rearm),
      .in_valid_i (cache_push),
      .in_ready_o (cache_ready),
      .in_data_i  (cache_in),
      .out_valid_o(ent_valid_o),
      .out_ready_i(ent_take_i),
      .out_data_o (ent_o),
      .count_o    (cache_count)
  );

  assign cache_room = cache_ready;

  assign free_count_o = CNT_W'(SDR_NUM_QENTRIES) - fresh_q + list_count_q + CNT_W'(cache_count)
      + CNT_W'(ret_count);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // disable iff reads the reset as a condition, not as a synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ent_take_i |-> ent_valid_o)
  else $error("sdr_buf_qfree: entry taken from an empty cache");
  a_ret_room :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid_i |-> ret_count != RET_CNT_W'(RET_DEPTH))
  else $error("sdr_buf_qfree: returned entry FIFO overflow");
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ret_to_cache, fresh_push, list_pop}
  ))
  else $error("sdr_buf_qfree: two entries pushed into the cache");
  a_pop_spill :
  assert property (@(posedge clk) disable iff (!rst_n) !(list_pop && spill))
  else $error("sdr_buf_qfree: free list pushed and popped together");
  a_ram_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ram_req_o |-> slot_i)
  else $error("sdr_buf_qfree: next RAM used outside a free slot");
  a_list_range :
  assert property (@(posedge clk) disable iff (!rst_n) list_count_q <= CNT_W'(SDR_NUM_QENTRIES))
  else $error("sdr_buf_qfree: free list longer than the entry count");
  a_free_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_count_o <= CNT_W'(SDR_NUM_QENTRIES))
  else $error("sdr_buf_qfree: more free entries than exist");
  a_out_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (CNT_W + 1)'(out_q) + (CNT_W + 1)'(free_count_o) == (CNT_W + 1)'(SDR_NUM_QENTRIES))
  else $error("sdr_buf_qfree: entries in use and free entries differ from %0d", SDR_NUM_QENTRIES);
  a_rearm_no_take :
  assert property (@(posedge clk) disable iff (!rst_n) rearm |-> !ent_take_i && !ret_valid_i)
  else $error("sdr_buf_qfree: entry moved while the free entries restart");
  // a fill that starts with every entry free must not be fed from the list
  a_empty_pool_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_q == '0) && !ret_out_valid && !enq_busy_i |=> list_count_q == '0)
  else $error("sdr_buf_qfree: every entry free but the free list still in use");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
