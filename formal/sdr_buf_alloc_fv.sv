// =============================================================================
// sdr_buf_alloc_fv.sv : cell ownership proof harness for sdr_buf_alloc
// =============================================================================

module sdr_buf_alloc_fv
  import sdr_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          free_take,
    input logic                          link_valid,
    input sdr_link_t                     link,
    input logic                          rel_valid,
    input sdr_release_t                  rel,
    input logic                          qm_rel_valid,
    input sdr_release_t                  qm_rel,
    input logic                          succ_valid,
    input logic         [ SDR_CTX_W-1:0] succ_ctx,
    input logic         [SDR_CELL_W-1:0] succ_cell
);

  localparam int unsigned NCELLS = SDR_NUM_CELLS;

  // the proof's own package copy is cut down to a few cells
  if ((NCELLS > 8) || (SDR_CELL_W != $clog2(NCELLS)) ||
      (SDR_CELL_CNT_W != $clog2(NCELLS + 1))) begin : g_size
    $error("sdr_buf_alloc_fv: package not reduced, %0d cells", NCELLS);
  end

  function automatic sdr_cfg_t small_cfg();
    sdr_cfg_t cfg = SDR_CFG_ZONE;
    cfg.alloc_cache = 1;
    return cfg;
  endfunction

  logic free_valid;
  logic [SDR_CELL_W-1:0] free_cell;
  logic link_ready;
  logic rel_ready;
  logic qm_rel_ready;
  logic [SDR_CELL_CNT_W-1:0] used_cells;
  logic [SDR_CELL_CNT_W-1:0] free_cells;

  /* verilator lint_off PINCONNECTEMPTY */
  sdr_buf_alloc #(
      .CFG      (small_cfg()),
      .REL_DEPTH(2)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .free_valid_o    (free_valid),
      .free_cell_o     (free_cell),
      .free_take_i     (free_take),
      .link_valid_i    (link_valid),
      .link_ready_o    (link_ready),
      .link_i          (link),
      .rel_valid_i     (rel_valid),
      .rel_ready_o     (rel_ready),
      .rel_i           (rel),
      .qm_rel_valid_i  (qm_rel_valid),
      .qm_rel_ready_o  (qm_rel_ready),
      .qm_rel_i        (qm_rel),
      .succ_valid_i    (succ_valid),
      .succ_ready_o    (),
      .succ_ctx_i      (succ_ctx),
      .succ_cell_i     (succ_cell),
      .succ_rsp_valid_o(),
      .succ_rsp_ctx_o  (),
      .succ_rsp_next_o (),
      .used_cells_o    (used_cells),
      .free_cells_o    (free_cells)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Cells held by the user
  // ===========================================================================

  // Ingress and the queue manager are one user here. It links cells it
  // holds and releases linked chains of them.
  logic [NCELLS-1:0] own_q;
  logic [NCELLS-1:0] linked_q;
  logic [NCELLS-1:0][SDR_CELL_W-1:0] next_q;

  typedef struct packed {
    logic              ok;
    logic [NCELLS-1:0] cells;
  } chain_t;

  // chains of one or two cells
  function automatic chain_t walk(input sdr_release_t r);
    chain_t result;
    if ((32'(r.head) >= NCELLS) || (32'(r.tail) >= NCELLS)) begin
      return '0;
    end
    result.cells = '0;
    result.cells[r.head] = 1'b1;
    result.cells[r.tail] = 1'b1;
    if (r.ncells == SDR_NCELL_W'(1)) begin
      result.ok = own_q[r.head] && (r.head == r.tail);
    end else if (r.ncells == SDR_NCELL_W'(2)) begin
      result.ok = own_q[r.head] && own_q[r.tail] && (r.head != r.tail) && linked_q[r.head] &&
          (next_q[r.head] == r.tail);
    end else begin
      result.ok = 1'b0;
    end
    return result;
  endfunction

  chain_t rel_chain;
  chain_t qm_chain;
  logic take;
  logic link_go;
  logic rel_go;
  logic qm_go;

  assign rel_chain = walk(rel);
  assign qm_chain = walk(qm_rel);
  assign take = free_take && free_valid;
  assign link_go = link_valid && link_ready;
  assign rel_go = rel_valid && rel_ready;
  assign qm_go = qm_rel_valid && qm_rel_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_q    <= '0;
      linked_q <= '0;
    end else begin
      for (int index = 0; index < NCELLS; index++) begin
        if (take && (32'(free_cell) == index)) begin
          own_q[index]    <= 1'b1;
          linked_q[index] <= 1'b0;
        end else if ((rel_go && rel_chain.cells[index]) || (qm_go && qm_chain.cells[index])) begin
          own_q[index] <= 1'b0;
        end else if (link_go && (32'(link.cell_id) == index)) begin
          linked_q[index] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (link_go) begin
      next_q[link.cell_id] <= link.next;
    end
  end

  // ===========================================================================
  // Released chains not yet on the free list
  // ===========================================================================

  // Each release FIFO of the allocator is mirrored by the cell sets of its
  // chains, popped when the allocator returns the chain to its free list.
  logic in_done;
  logic qm_done;
  logic [NCELLS-1:0] in_pending;
  logic [NCELLS-1:0] qm_pending;
  logic [SDR_CELL_CNT_W-1:0] in_count;
  logic [SDR_CELL_CNT_W-1:0] qm_count;

  assign in_done = u_dut.in_rel_valid && u_dut.in_rel_ready;
  assign qm_done = u_dut.qm_rel_valid && u_dut.qm_rel_ready;

  sdr_buf_alloc_fv_chains #(
      .NCELLS(NCELLS),
      .DEPTH (2)
  ) u_in_chains (
      .clk     (clk),
      .rst_n   (rst_n),
      .push_i  (rel_go),
      .cells_i (rel_chain.cells),
      .pop_i   (in_done),
      .held_o  (in_pending),
      .count_o (in_count)
  );

  sdr_buf_alloc_fv_chains #(
      .NCELLS(NCELLS),
      .DEPTH (2)
  ) u_qm_chains (
      .clk     (clk),
      .rst_n   (rst_n),
      .push_i  (qm_go),
      .cells_i (qm_chain.cells),
      .pop_i   (qm_done),
      .held_o  (qm_pending),
      .count_o (qm_count)
  );

  // ===========================================================================
  // User behaviour
  // ===========================================================================

  logic started_q;
  logic link_wait_q;
  logic rel_wait_q;
  logic qm_wait_q;
  sdr_link_t link_q;
  sdr_release_t rel_q;
  sdr_release_t qm_rel_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q   <= 1'b1;
    link_wait_q <= rst_n && link_valid && !link_ready;
    rel_wait_q  <= rst_n && rel_valid && !rel_ready;
    qm_wait_q   <= rst_n && qm_rel_valid && !qm_rel_ready;
    link_q      <= link;
    rel_q       <= rel;
    qm_rel_q    <= qm_rel;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (started_q && rst_n) begin
      if (free_take) begin
        assume (free_valid);
      end
      assume (32'(succ_cell) < NCELLS);
      // links only cells it holds and is not releasing
      if (link_valid) begin
        assume ((32'(link.cell_id) < NCELLS) && (32'(link.next) < NCELLS));
        assume (own_q[link.cell_id] && own_q[link.next] && (link.cell_id != link.next));
        assume (!(rel_valid && rel_chain.cells[link.cell_id]));
        assume (!(qm_rel_valid && qm_chain.cells[link.cell_id]));
      end
      if (rel_valid) begin
        assume (rel_chain.ok);
      end
      if (qm_rel_valid) begin
        assume (qm_chain.ok);
      end
      // one chain is offered on one port at a time
      if (rel_valid && qm_rel_valid) begin
        assume ((rel_chain.cells & qm_chain.cells) == '0);
      end
      // an offer waits unchanged until it is taken
      if (link_wait_q) begin
        assume (link_valid && (link == link_q));
      end
      if (rel_wait_q) begin
        assume (rel_valid && (rel == rel_q));
      end
      if (qm_wait_q) begin
        assume (qm_rel_valid && (qm_rel == qm_rel_q));
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [SDR_CELL_CNT_W-1:0] owned;

  always_comb begin
    owned = '0;
    for (int index = 0; index < NCELLS; index++) begin
      owned = owned + SDR_CELL_CNT_W'(own_q[index]);
    end
  end

  always_comb begin
    if (started_q && rst_n) begin
      // a cell handed out is neither held nor on its way back
      if (take) begin
        assert (32'(free_cell) < NCELLS);
        assert (!own_q[free_cell] && !in_pending[free_cell] && !qm_pending[free_cell]);
      end
      // free plus used is the pool
      assert (32'(free_cells) + 32'(used_cells) == NCELLS);
      // free is fresh cells, free list and cache
      assert (32'(free_cells) == NCELLS - 32'(u_dut.fresh_q) + 32'(u_dut.fl_count_q) +
          32'(u_dut.cache_count));
      // used is what the user holds or has released to the FIFOs
      assert (32'(used_cells) == 32'(owned) + 32'(in_count) + 32'(qm_count));
    end
  end

endmodule

// =============================================================================
// Released chain queue
// =============================================================================

module sdr_buf_alloc_fv_chains #(
    parameter int unsigned NCELLS = 4,
    parameter int unsigned DEPTH = 2,
    localparam int unsigned CNT_W = $clog2(NCELLS + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push_i,
    input  logic [NCELLS-1:0] cells_i,
    input  logic              pop_i,
    output logic [NCELLS-1:0] held_o,
    output logic [ CNT_W-1:0] count_o
);

  logic [DEPTH-1:0][NCELLS-1:0] chain_q;
  logic [$clog2(DEPTH+1)-1:0] fill_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q <= '0;
      fill_q  <= '0;
    end else begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (pop_i) begin
          chain_q[slot] <= (slot + 1 < DEPTH) ? chain_q[slot+1] : '0;
        end
      end
      if (push_i) begin
        chain_q[32'(fill_q)-32'(pop_i)] <= cells_i;
      end
      fill_q <= fill_q + push_i - pop_i;
    end
  end

  always_comb begin
    held_o  = '0;
    count_o = '0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      held_o = held_o | chain_q[slot];
    end
    for (int index = 0; index < NCELLS; index++) begin
      count_o = count_o + CNT_W'(held_o[index]);
    end
  end

endmodule
