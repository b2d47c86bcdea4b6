// =============================================================================
// sdr_buf_alloc.sv : cell link RAM, free list and allocation cache
// =============================================================================

module sdr_buf_alloc
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter int unsigned REL_DEPTH = 4
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // cells to ingress
    output logic                              free_valid_o,
    output logic         [    SDR_CELL_W-1:0] free_cell_o,
    input  logic                              free_take_i,
    // link writes from ingress
    input  logic                              link_valid_i,
    output logic                              link_ready_o,
    input  sdr_link_t                         link_i,
    // released frames from ingress and from the queue manager
    input  logic                              rel_valid_i,
    output logic                              rel_ready_o,
    input  sdr_release_t                      rel_i,
    input  logic                              qm_rel_valid_i,
    output logic                              qm_rel_ready_o,
    input  sdr_release_t                      qm_rel_i,
    // successor reads for the read engines
    input  logic                              succ_valid_i,
    output logic                              succ_ready_o,
    input  logic         [     SDR_CTX_W-1:0] succ_ctx_i,
    input  logic         [    SDR_CELL_W-1:0] succ_cell_i,
    output logic                              succ_rsp_valid_o,
    output logic         [     SDR_CTX_W-1:0] succ_rsp_ctx_o,
    output logic         [    SDR_CELL_W-1:0] succ_rsp_next_o,
    // pool occupancy
    output logic         [SDR_CELL_CNT_W-1:0] used_cells_o,
    output logic         [SDR_CELL_CNT_W-1:0] free_cells_o
);

  localparam int unsigned NCELLS = SDR_NUM_CELLS;
  localparam int unsigned CACHE_DEPTH = CFG.alloc_cache;
  localparam int unsigned CACHE_CNT_W = $clog2(CACHE_DEPTH + 1);

  logic run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Link writes and successor reads
  // ===========================================================================

  // Both sources alternate when they meet, so neither waits more than one
  // cycle for the link RAM.
  logic lw_valid_q;
  sdr_link_t lw_q;
  logic lw_turn_q;
  logic lw_pick;
  logic succ_pick;

  assign lw_pick = lw_valid_q && (!succ_valid_i || lw_turn_q);
  assign succ_pick = succ_valid_i && (!lw_valid_q || !lw_turn_q);
  assign succ_ready_o = run_q && (!lw_valid_q || !lw_turn_q);
  assign link_ready_o = run_q && (!lw_valid_q || lw_pick);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lw_valid_q <= 1'b0;
      lw_turn_q  <= 1'b0;
    end else begin
      if (link_valid_i && link_ready_o) begin
        lw_valid_q <= 1'b1;
      end else if (lw_pick) begin
        lw_valid_q <= 1'b0;
      end
      if (lw_valid_q && succ_valid_i) begin
        lw_turn_q <= succ_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (link_valid_i && link_ready_o) begin
      lw_q <= link_i;
    end
  end

  // ===========================================================================
  // Fresh cells and the free list
  // ===========================================================================

  logic [SDR_CELL_CNT_W-1:0] fresh_q;
  logic [SDR_CELL_W-1:0] fl_head_q;
  logic [SDR_CELL_W-1:0] fl_tail_q;
  logic [SDR_CELL_CNT_W-1:0] fl_count_q;
  // a head read is in the RAM (bit 0) or on its output (bit 1)
  logic [1:0] pend_q;
  logic [SDR_CELL_W-1:0] link_rdata;

  logic cache_room;
  logic [CACHE_CNT_W-1:0] cache_count;
  logic fresh_avail;
  logic fresh_go;
  logic fl_last;
  logic list_want;
  logic list_go;
  logic list_read;
  logic port_free;
  logic [SDR_CELL_W-1:0] cur_head;

  assign fresh_avail = (fresh_q < SDR_CELL_CNT_W'(NCELLS));
  assign fresh_go = fresh_avail && cache_room;
  assign cur_head = pend_q[1] ? link_rdata : fl_head_q;
  assign fl_last = (fl_count_q == SDR_CELL_CNT_W'(1));
  assign port_free = !lw_pick && !succ_pick;
  assign list_want = !fresh_avail && cache_room && (fl_count_q != '0) && !pend_q[0];
  // the last cell of the list needs no link read
  assign list_go = list_want && (fl_last || port_free);
  assign list_read = list_go && !fl_last;

  // ===========================================================================
  // Release FIFOs
  // ===========================================================================

  logic in_rel_valid;
  logic in_rel_ready;
  sdr_release_t in_rel;
  logic in_fifo_ready;
  logic qm_rel_valid;
  logic qm_rel_ready;
  sdr_release_t qm_rel;
  logic qm_fifo_ready;

  // release FIFO fill levels are not needed
  /* verilator lint_off PINCONNECTEMPTY */
  sdr_fifo #(
      .T    (sdr_release_t),
      .DEPTH(REL_DEPTH)
  ) u_rel_in_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (rel_valid_i && rel_ready_o),
      .in_ready_o (in_fifo_ready),
      .in_data_i  (rel_i),
      .out_valid_o(in_rel_valid),
      .out_ready_i(in_rel_ready),
      .out_data_o (in_rel),
      .count_o    ()
  );

  sdr_fifo #(
      .T    (sdr_release_t),
      .DEPTH(REL_DEPTH)
  ) u_rel_qm_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (qm_rel_valid_i && qm_rel_ready_o),
      .in_ready_o (qm_fifo_ready),
      .in_data_i  (qm_rel_i),
      .out_valid_o(qm_rel_valid),
      .out_ready_i(qm_rel_ready),
      .out_data_o (qm_rel),
      .count_o    ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign rel_ready_o = run_q && in_fifo_ready;
  assign qm_rel_ready_o = run_q && qm_fifo_ready;

  // releases take link cycles that nothing else wants
  logic rel_turn_q;
  logic rel_pick_qm;
  logic rel_go;
  logic rel_write;
  sdr_release_t rel;

  assign rel_pick_qm = qm_rel_valid && (!in_rel_valid || rel_turn_q);
  assign rel = rel_pick_qm ? qm_rel : in_rel;
  assign rel_go = (in_rel_valid || qm_rel_valid) && port_free && !list_go;
  assign rel_write = rel_go && (fl_count_q != '0);
  assign in_rel_ready = rel_go && !rel_pick_qm;
  assign qm_rel_ready = rel_go && rel_pick_qm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_turn_q <= 1'b0;
    end else if (rel_go && in_rel_valid && qm_rel_valid) begin
      rel_turn_q <= !rel_pick_qm;
    end
  end

  // ===========================================================================
  // Free list state
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q    <= '0;
      fl_count_q <= '0;
      pend_q     <= '0;
    end else begin
      if (fresh_go) begin
        fresh_q <= fresh_q + SDR_CELL_CNT_W'(1);
      end
      if (list_go) begin
        fl_count_q <= fl_count_q - SDR_CELL_CNT_W'(1);
      end else if (rel_go) begin
        fl_count_q <= fl_count_q + SDR_CELL_CNT_W'(rel.ncells);
      end
      pend_q <= {pend_q[0], list_read};
    end
  end

  always_ff @(posedge clk) begin
    if (rel_go && (fl_count_q == '0)) begin
      fl_head_q <= rel.head;
    end else if (pend_q[1] && !list_go) begin
      fl_head_q <= link_rdata;
    end
    if (rel_go) begin
      fl_tail_q <= rel.tail;
    end
  end

  // ===========================================================================
  // Allocation cache
  // ===========================================================================

  logic cache_valid;

  sdr_fifo #(
      .T    (logic [SDR_CELL_W-1:0]),
      .DEPTH(CACHE_DEPTH)
  ) u_cache (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (fresh_go || list_go),
      .in_ready_o (cache_room),
      .in_data_i  (fresh_go ? fresh_q[SDR_CELL_W-1:0] : cur_head),
      .out_valid_o(cache_valid),
      .out_ready_i(free_take_i),
      .out_data_o (free_cell_o),
      .count_o    (cache_count)
  );

  assign free_valid_o = cache_valid;

  // ===========================================================================
  // Link RAM
  // ===========================================================================

  logic lr_req_q;
  logic lr_we_q;
  logic lr_succ_q;
  logic [SDR_CELL_W-1:0] lr_addr_q;
  logic [SDR_CELL_W-1:0] lr_wdata_q;
  logic [SDR_CTX_W-1:0] lr_ctx_q;
  logic out_succ_q;
  logic [SDR_CTX_W-1:0] out_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lr_req_q         <= 1'b0;
      lr_we_q          <= 1'b0;
      lr_succ_q        <= 1'b0;
      out_succ_q       <= 1'b0;
      succ_rsp_valid_o <= 1'b0;
    end else begin
      lr_req_q         <= lw_pick || succ_pick || list_read || rel_write;
      lr_we_q          <= lw_pick || rel_write;
      lr_succ_q        <= succ_pick;
      out_succ_q       <= lr_succ_q;
      succ_rsp_valid_o <= out_succ_q;
    end
  end

  always_ff @(posedge clk) begin
    if (lw_pick) begin
      lr_addr_q  <= lw_q.cell_id;
      lr_wdata_q <= lw_q.next;
    end else if (succ_pick) begin
      lr_addr_q <= succ_cell_i;
    end else if (list_read) begin
      lr_addr_q <= cur_head;
    end else if (rel_write) begin
      lr_addr_q  <= fl_tail_q;
      lr_wdata_q <= rel.head;
    end
    lr_ctx_q <= succ_ctx_i;
    out_ctx_q <= lr_ctx_q;
    succ_rsp_ctx_o <= out_ctx_q;
    succ_rsp_next_o <= link_rdata;
  end

  sdr_ram_sp #(
      .WIDTH       (SDR_CELL_W),
      .DEPTH       (NCELLS),
      .READ_LATENCY(1)
  ) u_link_ram (
      .clk    (clk),
      .req_i  (lr_req_q),
      .we_i   (lr_we_q),
      .addr_i (lr_addr_q),
      .wdata_i(lr_wdata_q),
      .rdata_o(link_rdata)
  );

  // ===========================================================================
  // Pool counts
  // ===========================================================================

  logic take;
  logic [SDR_CELL_CNT_W-1:0] returned;
  logic [SDR_CELL_CNT_W-1:0] used_q;
  logic [SDR_CELL_CNT_W-1:0] free_q;

  assign take = free_take_i && free_valid_o;
  assign returned = rel_go ? SDR_CELL_CNT_W'(rel.ncells) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
      free_q <= SDR_CELL_CNT_W'(NCELLS);
    end else begin
      used_q <= used_q + SDR_CELL_CNT_W'(take) - returned;
      free_q <= free_q - SDR_CELL_CNT_W'(take) + returned;
    end
  end

  assign used_cells_o = used_q;
  assign free_cells_o = free_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_pool_invariant :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_q) + 32'(used_q) == NCELLS)
  else $error("sdr_buf_alloc: free %0d + used %0d is not %0d", free_q, used_q, NCELLS);
  a_free_parts :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(free_q) == NCELLS - 32'(fresh_q) + 32'(fl_count_q) + 32'(cache_count))
  else $error("sdr_buf_alloc: free count differs from fresh, list and cache");
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) free_take_i |-> free_valid_o)
  else $error("sdr_buf_alloc: cell taken from an empty cache");
  a_release_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_go |-> rel.ncells != '0 && SDR_CELL_CNT_W'(rel.ncells) <= used_q)
  else $error("sdr_buf_alloc: release of %0d cells with %0d in use", rel.ncells, used_q);
  a_fresh_range :
  assert property (@(posedge clk) disable iff (!rst_n) fresh_q <= SDR_CELL_CNT_W'(NCELLS))
  else $error("sdr_buf_alloc: fresh pointer past the last cell");
  a_pend_has_cells :
  assert property (@(posedge clk) disable iff (!rst_n) pend_q[1] |-> fl_count_q != '0)
  else $error("sdr_buf_alloc: head read pending on an empty list");
  a_succ_wait :
  assert property (@(posedge clk) disable iff (!rst_n) succ_valid_i && !succ_ready_o |=> succ_ready_o)
  else $error("sdr_buf_alloc: successor read held back two cycles");
  a_link_wait :
  assert property (@(posedge clk) disable iff (!rst_n) lw_valid_q && !lw_pick |=> lw_pick)
  else $error("sdr_buf_alloc: link write held back two cycles");
  a_link_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid_i && !link_ready_o |=> link_valid_i && $stable(
      link_i
  ))
  else $error("sdr_buf_alloc: link write withdrawn or changed while waiting");
  a_rel_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid_i && !rel_ready_o |=> rel_valid_i && $stable(
      rel_i
  ))
  else $error("sdr_buf_alloc: release withdrawn or changed while waiting");
`endif

endmodule
