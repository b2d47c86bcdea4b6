// =============================================================================
// sdr_buf_adm.sv : per-copy admission and buffer usage counters
// =============================================================================

module sdr_buf_adm
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned NQ = CFG.num_queues,
    localparam int unsigned COPY_W = $clog2(SDR_MAX_PORTS + 1)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              enable_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the buffer limits are read here
    input  sdr_rcfg_t                         rcfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                              vd_valid_i,
    output logic                              vd_ready_o,
    input  sdr_verdict_t                      vd_i,
    input  logic         [SDR_CELL_CNT_W-1:0] used_cells_i,
    // a finished copy leaves the usage counters
    input  logic                              dec_valid_i,
    input  logic         [    SDR_PORT_W-1:0] dec_port_i,
    input  logic         [   SDR_CLASS_W-1:0] dec_cls_i,
    input  logic         [   SDR_NCELL_W-1:0] dec_ncells_i,
    // a dequeue returned its queue entry
    input  logic                              qe_free_i,
    // decided frames, dst_mask holding the admitted ports
    output logic                              frm_valid_o,
    input  logic                              frm_ready_i,
    output sdr_verdict_t                      frm_o,
    output logic         [        COPY_W-1:0] frm_copies_o,
    // frames left without an admitted copy
    output logic                              rel_valid_o,
    input  logic                              rel_ready_i,
    output sdr_release_t                      rel_o,
    output sdr_cnt_evt_t                      cnt_o
);

  localparam int unsigned CNT_W = SDR_CELL_CNT_W;
  localparam int unsigned SUM_W = SDR_CELL_CNT_W + 1;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned PIDX_W = SDR_PORT_W;

  typedef struct packed {
    sdr_verdict_t vd;
    logic [COPY_W-1:0] copies;
  } frm_entry_t;

  function automatic logic [NP-1:0] lowest(input logic [NP-1:0] mask);
    return mask & (~mask + NP'(1));
  endfunction

  function automatic logic [PIDX_W-1:0] index_of(input logic [NP-1:0] onehot);
    logic [PIDX_W-1:0] idx;
    idx = '0;
    for (int i = 0; i < NP; i++) begin
      if (onehot[i]) begin
        idx = idx | PIDX_W'(i);
      end
    end
    return idx;
  endfunction

  // ===========================================================================
  // Verdict FIFO
  // ===========================================================================

  logic fifo_ready;
  logic fifo_valid;
  logic fifo_pop;
  sdr_verdict_t fifo_vd;

  // unused FIFO status left open
  /* verilator lint_off PINCONNECTEMPTY */
  sdr_fifo #(
      .T    (sdr_verdict_t),
      .DEPTH(CFG.adm_fifo_depth)
  ) u_vd_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (vd_valid_i && enable_i),
      .in_ready_o (fifo_ready),
      .in_data_i  (vd_i),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_vd),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign vd_ready_o = enable_i && fifo_ready;

  // ===========================================================================
  // Usage counters
  // ===========================================================================

  logic [NP-1:0][CNT_W-1:0] port_used_q;
  logic [NQ-1:0][CNT_W-1:0] class_used_q;
  logic [CNT_W-1:0] qe_used_q;

  // ===========================================================================
  // Walk: one destination port per cycle, counters read
  // ===========================================================================

  logic w_valid_q;
  logic w_none_q;
  sdr_verdict_t w_vd_q;
  logic [NP-1:0] w_rem_q;
  logic [NP-1:0] w_sel;
  logic w_last;
  logic w_go;
  logic w_room;

  logic [NP-1:0][CNT_W-1:0] w_class_of_port;
  logic [CNT_W-1:0] w_port_used;
  logic [CNT_W-1:0] w_class_used;
  logic [CNT_W-1:0] w_port_lim;
  logic [CNT_W-1:0] w_class_lim;

  logic d_valid_q;
  logic d_none_q;
  logic [NP-1:0] d_sel_q;

  logic [OUT_CNT_W-1:0] frm_count;
  logic [OUT_CNT_W-1:0] rel_count;

  assign w_sel  = lowest(w_rem_q);
  assign w_last = w_none_q || ((w_rem_q & ~w_sel) == '0);

  // counters and limits of the selected port, class first
  always_comb begin
    w_port_used  = '0;
    w_class_used = '0;
    w_port_lim   = '0;
    w_class_lim  = '0;
    for (int i = 0; i < NP; i++) begin
      w_class_of_port[i] = class_used_q[i*SDR_NUM_CLASSES+int'(w_vd_q.cls)];
      if (w_sel[i]) begin
        w_port_used  = w_port_used | port_used_q[i];
        w_class_used = w_class_used | w_class_of_port[i];
        w_port_lim   = w_port_lim | rcfg_i.port[i].egress_limit;
        w_class_lim  = w_class_lim | rcfg_i.port[i].class_limit[w_vd_q.cls];
      end
    end
  end

  // The counter update of the copy in the decide stage is not visible to this
  // read, so a copy for the same port waits one cycle.
  assign w_room = (frm_count <= OUT_CNT_W'(OUT_DEPTH - 2)) && (rel_count <= OUT_CNT_W'(OUT_DEPTH - 2));
  assign w_go = w_valid_q && w_room && !(d_valid_q && !d_none_q && !w_none_q && ((d_sel_q & w_sel) != '0));
  assign fifo_pop = fifo_valid && (!w_valid_q || (w_go && w_last));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_none_q  <= 1'b0;
      w_rem_q   <= '0;
    end else if (fifo_pop) begin
      w_valid_q <= 1'b1;
      w_none_q  <= fifo_vd.drop || (fifo_vd.dst_mask[NP-1:0] == '0);
      w_rem_q   <= fifo_vd.drop ? '0 : fifo_vd.dst_mask[NP-1:0];
    end else if (w_go) begin
      w_valid_q <= !w_last;
      w_rem_q   <= w_rem_q & ~w_sel;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_pop) begin
      w_vd_q <= fifo_vd;
    end
  end

  // ===========================================================================
  // Decide
  // ===========================================================================

  logic d_last_q;
  logic [PIDX_W-1:0] d_port_q;
  logic [SUM_W-1:0] d_port_sum_q;
  logic [SUM_W-1:0] d_class_sum_q;
  logic [CNT_W-1:0] d_port_lim_q;
  logic [CNT_W-1:0] d_class_lim_q;
  sdr_verdict_t d_vd_q;

  logic [NP-1:0] acc_mask_q;
  logic [COPY_W-1:0] acc_copies_q;

  logic d_copy;
  logic over_pool;
  logic over_port;
  logic over_class;
  logic no_qentry;
  logic admit;
  logic refuse;
  sdr_drop_e reason;
  logic [NP-1:0] mask_final;
  logic [COPY_W-1:0] copies_final;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= w_go;
    end
  end

  always_ff @(posedge clk) begin
    if (w_go) begin
      d_none_q      <= w_none_q;
      d_last_q      <= w_last;
      d_sel_q       <= w_none_q ? '0 : w_sel;
      d_port_q      <= index_of(w_sel);
      d_port_sum_q  <= SUM_W'(w_port_used) + SUM_W'(w_vd_q.ncells);
      d_class_sum_q <= SUM_W'(w_class_used) + SUM_W'(w_vd_q.ncells);
      d_port_lim_q  <= w_port_lim;
      d_class_lim_q <= w_class_lim;
      d_vd_q        <= w_vd_q;
    end
  end

  // checks in the order of their drop reasons
  assign d_copy = d_valid_q && !d_none_q;
  assign over_pool = used_cells_i > rcfg_i.pool_limit;
  assign over_port = d_port_sum_q > SUM_W'(d_port_lim_q);
  assign over_class = d_class_sum_q > SUM_W'(d_class_lim_q);
  assign no_qentry = (qe_used_q == CNT_W'(SDR_NUM_QENTRIES));
  assign admit = d_copy && !over_pool && !over_port && !over_class && !no_qentry;
  assign refuse = d_copy && !admit;

  always_comb begin
    if (over_pool) begin
      reason = SDR_DROP_POOL;
    end else if (over_port) begin
      reason = SDR_DROP_PORT_LIMIT;
    end else if (over_class) begin
      reason = SDR_DROP_CLASS_LIMIT;
    end else begin
      reason = SDR_DROP_NO_QENTRY;
    end
  end

  assign mask_final   = acc_mask_q | (admit ? d_sel_q : '0);
  assign copies_final = acc_copies_q + COPY_W'(admit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_mask_q   <= '0;
      acc_copies_q <= '0;
    end else if (d_valid_q) begin
      acc_mask_q   <= d_last_q ? '0 : mask_final;
      acc_copies_q <= d_last_q ? '0 : copies_final;
    end
  end

  // refused copies, one event each
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_o <= '0;
    end else begin
      cnt_o.valid <= refuse;
      cnt_o.kind  <= SDR_EVT_DROP;
      cnt_o.drop  <= refuse ? reason : SDR_DROP_NONE;
      cnt_o.port  <= d_port_q;
      cnt_o.bytes <= d_vd_q.meta.len;
    end
  end

  // ===========================================================================
  // Counter updates
  // ===========================================================================

  // Both sums are formed next to the compare and the admit decision only
  // picks one, to keep the decide path short.
  logic [NP-1:0][CNT_W-1:0] port_kept;
  logic [NQ-1:0][CNT_W-1:0] class_kept;
  logic [NP-1:0][CNT_W-1:0] port_used_d;
  logic [NQ-1:0][CNT_W-1:0] class_used_d;

  always_comb begin
    for (int i = 0; i < NP; i++) begin
      port_kept[i] = port_used_q[i] -
          ((dec_valid_i && (dec_port_i == PIDX_W'(i))) ? CNT_W'(dec_ncells_i) : '0);
      port_used_d[i] = (admit && d_sel_q[i]) ? port_kept[i] + CNT_W'(d_vd_q.ncells) : port_kept[i];
      for (int c = 0; c < SDR_NUM_CLASSES; c++) begin
        class_kept[i*SDR_NUM_CLASSES+c] = class_used_q[i*SDR_NUM_CLASSES+c] -
            ((dec_valid_i && (dec_port_i == PIDX_W'(i)) && (dec_cls_i == SDR_CLASS_W'(c))) ?
             CNT_W'(dec_ncells_i) : '0);
        class_used_d[i*SDR_NUM_CLASSES+c] =
            (admit && d_sel_q[i] && (d_vd_q.cls == SDR_CLASS_W'(c))) ?
            class_kept[i*SDR_NUM_CLASSES+c] + CNT_W'(d_vd_q.ncells) : class_kept[i*SDR_NUM_CLASSES+c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_used_q  <= '0;
      class_used_q <= '0;
      qe_used_q    <= '0;
    end else begin
      port_used_q  <= port_used_d;
      class_used_q <= class_used_d;
      qe_used_q    <= qe_used_q + CNT_W'(admit) - CNT_W'(qe_free_i);
    end
  end

  // ===========================================================================
  // Decided frames and releases
  // ===========================================================================

  frm_entry_t frm_in;
  frm_entry_t frm_out;
  sdr_release_t rel_in;
  logic frm_push;
  logic rel_push;

  always_comb begin
    frm_in.vd = d_vd_q;
    frm_in.vd.dst_mask = SDR_MAX_PORTS'(mask_final);
    frm_in.copies = copies_final;
    rel_in = '{head: d_vd_q.head, tail: d_vd_q.tail, ncells: d_vd_q.ncells};
  end

  assign frm_push = d_valid_q && d_last_q && (copies_final != '0);
  assign rel_push = d_valid_q && d_last_q && (copies_final == '0);

  // unused FIFO status left open
  /* verilator lint_off PINCONNECTEMPTY */
  sdr_fifo #(
      .T    (frm_entry_t),
      .DEPTH(OUT_DEPTH)
  ) u_frm_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (frm_push),
      .in_ready_o (),
      .in_data_i  (frm_in),
      .out_valid_o(frm_valid_o),
      .out_ready_i(frm_ready_i),
      .out_data_o (frm_out),
      .count_o    (frm_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign frm_o = frm_out.vd;
  assign frm_copies_o = frm_out.copies;

  // unused FIFO status left open
  /* verilator lint_off PINCONNECTEMPTY */
  sdr_fifo #(
      .T    (sdr_release_t),
      .DEPTH(OUT_DEPTH)
  ) u_rel_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (rel_push),
      .in_ready_o (),
      .in_data_i  (rel_in),
      .out_valid_o(rel_valid_o),
      .out_ready_i(rel_ready_i),
      .out_data_o (rel_o),
      .count_o    (rel_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // disable iff reads the reset as a condition, not as a synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  a_vd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      vd_valid_i && !vd_ready_o |=> vd_valid_i && $stable(
      vd_i
  ))
  else $error("sdr_buf_adm: verdict withdrawn or changed while stalled");
  a_vd_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(vd_valid_i))
  else $error("sdr_buf_adm: unknown verdict valid");
  a_frm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      frm_valid_o && !frm_ready_i |=> frm_valid_o && $stable(
      frm_o
  ) && $stable(
      frm_copies_o
  ))
  else $error("sdr_buf_adm: decided frame withdrawn");
  a_rel_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid_o && !rel_ready_i |=> rel_valid_o && $stable(
      rel_o
  ))
  else $error("sdr_buf_adm: release withdrawn");
  a_frm_room :
  assert property (@(posedge clk) disable iff (!rst_n) frm_push |-> frm_count != OUT_CNT_W'(OUT_DEPTH))
  else $error("sdr_buf_adm: decided frame FIFO overflow");
  a_rel_room :
  assert property (@(posedge clk) disable iff (!rst_n) rel_push |-> rel_count != OUT_CNT_W'(OUT_DEPTH))
  else $error("sdr_buf_adm: release FIFO overflow");
  a_copies_match :
  assert property (@(posedge clk) disable iff (!rst_n) frm_valid_o |-> ($countones(
      frm_o.dst_mask
  ) == int'(frm_copies_o)) && (frm_copies_o != '0))
  else $error("sdr_buf_adm: copy count does not match the admitted ports");
  a_one_copy_per_port :
  assert property (@(posedge clk) disable iff (!rst_n) d_copy |-> (acc_mask_q & d_sel_q) == '0)
  else $error("sdr_buf_adm: two copies of one frame for one port");
  a_no_same_port_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_go && d_copy && !w_none_q |-> (w_sel & d_sel_q) == '0)
  else $error("sdr_buf_adm: counter read behind an update of the same port");
  a_sel_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) d_copy |-> $onehot(d_sel_q))
  else $error("sdr_buf_adm: decided copy without exactly one port");
  a_dec_port_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid_i |-> port_used_q[dec_port_i] >= CNT_W'(dec_ncells_i))
  else $error("sdr_buf_adm: port usage below zero");
  a_dec_class_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid_i |-> class_used_q[{dec_port_i, dec_cls_i}] >= CNT_W'(dec_ncells_i))
  else $error("sdr_buf_adm: class usage below zero");
  a_dec_port_range :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid_i |-> int'(dec_port_i) < NP)
  else $error("sdr_buf_adm: usage release for a port outside the build");
  a_qe_range :
  assert property (@(posedge clk) disable iff (!rst_n) qe_used_q <= CNT_W'(SDR_NUM_QENTRIES))
  else $error("sdr_buf_adm: more queue entries in use than exist");
  a_qe_free :
  assert property (@(posedge clk) disable iff (!rst_n) qe_free_i |-> qe_used_q != '0)
  else $error("sdr_buf_adm: queue entry returned while none in use");
  a_cnt_one :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_o.valid |-> cnt_o.kind == SDR_EVT_DROP)
  else $error("sdr_buf_adm: admission event of the wrong kind");

  // Destination set split

  localparam logic [SDR_MAX_PORTS-1:0] BUILD_PORTS = SDR_MAX_PORTS'((64'd1 << NP) - 64'd1);

  // A verdict that is not dropped must name at least one port of the build,
  // because an empty set would leave here with no copy and no drop counted.
  a_vd_dest :
  assert property (@(posedge clk) disable iff (!rst_n)
      vd_valid_i && vd_ready_o && !vd_i.drop |->
      (vd_i.dst_mask[NP-1:0] != '0) && ((vd_i.dst_mask & ~BUILD_PORTS) == '0))
  else $error("sdr_buf_adm: verdict passed with no destination in the build");

  logic [NP-1:0] chk_refused_q;
  logic [NP-1:0] refused_final;
  logic [NP-1:0] dest_set;
  logic [1:0] chk_walk_q;

  assign refused_final = chk_refused_q | (refuse ? d_sel_q : '0);
  assign dest_set = d_vd_q.drop ? '0 : d_vd_q.dst_mask[NP-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_refused_q <= '0;
    end else if (d_valid_q) begin
      chk_refused_q <= d_last_q ? '0 : refused_final;
    end
  end

  // frames between the verdict FIFO and their last decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_walk_q <= '0;
    end else begin
      chk_walk_q <= chk_walk_q + 2'(fifo_pop) - 2'(d_valid_q && d_last_q);
    end
  end

  a_split_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_valid_q |-> (mask_final & refused_final) == '0)
  else $error("sdr_buf_adm: a port both admitted and refused");
  a_split_union :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_valid_q && d_last_q |-> (mask_final | refused_final) == dest_set)
  else
    $error(
        "sdr_buf_adm: admitted and refused ports %0h and %0h do not make up %0h",
        mask_final,
        refused_final,
        dest_set
    );
  a_split_subset :
  assert property (@(posedge clk) disable iff (!rst_n) d_copy |-> (d_sel_q & ~dest_set) == '0)
  else $error("sdr_buf_adm: copy decided for a port outside the destination set");
  a_decided_once :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid_q && d_last_q |-> $onehot(
      {frm_push, rel_push}
  ))
  else $error("sdr_buf_adm: frame neither queued nor released, or both");
  a_walk_bound :
  assert property (@(posedge clk) disable iff (!rst_n) chk_walk_q <= 2'd2)
  else $error("sdr_buf_adm: verdict taken without a last decision");

  // one drop event per refused copy, at its own port with its reason
  a_refuse_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      refuse |=> cnt_o.valid && (cnt_o.port == $past(
      d_port_q
  )) && (cnt_o.drop == $past(
      reason
  )) && (cnt_o.drop != SDR_DROP_NONE))
  else $error("sdr_buf_adm: refused copy without its drop event");
  a_count_refused :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_o.valid |-> $past(refuse))
  else $error("sdr_buf_adm: drop event without a refused copy");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
