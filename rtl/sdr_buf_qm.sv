// =============================================================================
// sdr_buf_qm.sv : buffer queue manager, admission to release
// =============================================================================

module sdr_buf_qm
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE
) (
    input  logic                               clk,
    input  logic                               rst_n,
    output logic                               init_done_o,
    input  sdr_rcfg_t                          rcfg_i,
    input  logic                               vd_valid_i,
    output logic                               vd_ready_o,
    input  sdr_verdict_t                       vd_i,
    input  logic          [SDR_CELL_CNT_W-1:0] used_cells_i,
    output logic          [CFG.num_queues-1:0] hoq_valid_o,
    output sdr_hoq_t      [CFG.num_queues-1:0] hoq_o,
    input  logic                               deq_valid_i,
    output logic                               deq_ready_o,
    input  sdr_deq_t                           deq_i,
    output logic          [   CFG.num_ctx-1:0] ctx_idle_o,
    input  logic          [   CFG.num_ctx-1:0] eng_idle_i,
    output logic                               start_valid_o,
    input  logic                               start_ready_i,
    output sdr_rd_start_t                      start_o,
    input  logic                               done_valid_i,
    output logic                               done_ready_o,
    input  sdr_rd_done_t                       done_i,
    output logic                               rel_valid_o,
    input  logic                               rel_ready_i,
    output sdr_release_t                       rel_o,
    output sdr_cnt_evt_t                       cnt_o
);

  localparam int unsigned COPY_W = $clog2(SDR_MAX_PORTS + 1);
  localparam int unsigned UNI_DEPTH = 4;
  localparam int unsigned NSRC = 3;

  // ===========================================================================
  // Ready after reset
  // ===========================================================================

  // The fresh-entry pointer makes the entry structures usable at once, so
  // this only keeps every port closed during reset.
  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign init_done_o = ready_q;

  // ===========================================================================
  // Admission
  // ===========================================================================

  logic dec_valid_q;
  logic [SDR_PORT_W-1:0] dec_port_q;
  logic [SDR_CLASS_W-1:0] dec_cls_q;
  logic [SDR_NCELL_W-1:0] dec_ncells_q;
  logic qe_free;

  logic frm_valid;
  logic frm_ready;
  sdr_verdict_t frm;
  logic [COPY_W-1:0] frm_copies;

  logic [NSRC-1:0] src_valid;
  logic [NSRC-1:0] src_ready;
  sdr_release_t [NSRC-1:0] src_rel;

  sdr_buf_adm #(
      .CFG(CFG)
  ) u_adm (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable_i    (ready_q),
      .rcfg_i      (rcfg_i),
      .vd_valid_i  (vd_valid_i),
      .vd_ready_o  (vd_ready_o),
      .vd_i        (vd_i),
      .used_cells_i(used_cells_i),
      .dec_valid_i (dec_valid_q),
      .dec_port_i  (dec_port_q),
      .dec_cls_i   (dec_cls_q),
      .dec_ncells_i(dec_ncells_q),
      .qe_free_i   (qe_free),
      .frm_valid_o (frm_valid),
      .frm_ready_i (frm_ready),
      .frm_o       (frm),
      .frm_copies_o(frm_copies),
      .rel_valid_o (src_valid[0]),
      .rel_ready_i (src_ready[0]),
      .rel_o       (src_rel[0]),
      .cnt_o       (cnt_o)
  );

  // ===========================================================================
  // Queues
  // ===========================================================================

  logic init_valid;
  logic init_ready;
  logic [SDR_CELL_W-1:0] init_head;
  logic [COPY_W-1:0] init_count;

  sdr_buf_queue #(
      .CFG(CFG)
  ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable_i     (ready_q),
      .frm_valid_i  (frm_valid),
      .frm_ready_o  (frm_ready),
      .frm_i        (frm),
      .frm_copies_i (frm_copies),
      .init_valid_o (init_valid),
      .init_ready_i (init_ready),
      .init_head_o  (init_head),
      .init_count_o (init_count),
      .hoq_valid_o  (hoq_valid_o),
      .hoq_o        (hoq_o),
      .deq_valid_i  (deq_valid_i),
      .deq_ready_o  (deq_ready_o),
      .deq_i        (deq_i),
      .ctx_idle_o   (ctx_idle_o),
      .eng_idle_i   (eng_idle_i),
      .start_valid_o(start_valid_o),
      .start_ready_i(start_ready_i),
      .start_o      (start_o),
      .qe_free_o    (qe_free)
  );

  // ===========================================================================
  // Done events
  // ===========================================================================

  sdr_release_t done_frame;
  logic uni_ready;
  logic ref_done_ready;
  logic done_accept;

  assign done_frame   = '{head: done_i.head, tail: done_i.tail, ncells: done_i.ncells};
  assign done_ready_o = ready_q && uni_ready && ref_done_ready;
  assign done_accept  = done_valid_i && done_ready_o;

  // a copy that was the only one of its frame releases the frame at once
  // unused FIFO status left open
  /* verilator lint_off PINCONNECTEMPTY */
  sdr_fifo #(
      .T    (sdr_release_t),
      .DEPTH(UNI_DEPTH)
  ) u_uni_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (done_accept && !done_i.multi),
      .in_ready_o (uni_ready),
      .in_data_i  (done_frame),
      .out_valid_o(src_valid[1]),
      .out_ready_i(src_ready[1]),
      .out_data_o (src_rel[1]),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  sdr_buf_ref u_ref (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_valid_i(init_valid),
      .init_ready_o(init_ready),
      .init_head_i (init_head),
      .init_count_i(init_count),
      .done_valid_i(done_accept && done_i.multi),
      .done_ready_o(ref_done_ready),
      .done_i      (done_frame),
      .rel_valid_o (src_valid[2]),
      .rel_ready_i (src_ready[2]),
      .rel_o       (src_rel[2])
  );

  // usage counters drop by the copy's cells one cycle after its done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_q <= 1'b0;
    end else begin
      dec_valid_q <= done_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (done_accept) begin
      dec_port_q   <= SDR_PORT_W'(done_i.ctx >> 1);
      dec_cls_q    <= done_i.cls;
      dec_ncells_q <= done_i.ncells;
    end
  end

  // ===========================================================================
  // Release arbitration
  // ===========================================================================

  logic [NSRC-1:0] rel_gnt;
  logic [$clog2(NSRC)-1:0] rel_gnt_idx;
  logic rel_gnt_valid;
  logic out_ready;

  sdr_rr_arb #(
      .N(NSRC)
  ) u_rel_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (src_valid),
      .take_i     (out_ready),
      .gnt_o      (rel_gnt),
      .gnt_idx_o  (rel_gnt_idx),
      .gnt_valid_o(rel_gnt_valid)
  );

  assign src_ready = out_ready ? rel_gnt : '0;

  // unused FIFO status left open
  /* verilator lint_off PINCONNECTEMPTY */
  sdr_fifo #(
      .T    (sdr_release_t),
      .DEPTH(2)
  ) u_rel_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (rel_gnt_valid),
      .in_ready_o (out_ready),
      .in_data_i  (src_rel[rel_gnt_idx]),
      .out_valid_o(rel_valid_o),
      .out_ready_i(rel_ready_i),
      .out_data_o (rel_o),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // disable iff reads the reset as a condition, not as a synchronous reset
  /* verilator lint_off SYNCASYNCNET */
  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid_i && !done_ready_o |=> done_valid_i && $stable(
      done_i
  ))
  else $error("sdr_buf_qm: done event withdrawn or changed while stalled");
  a_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {done_valid_i, deq_valid_i, vd_valid_i}
  ))
  else $error("sdr_buf_qm: unknown valid");
  a_rel_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid_o && !rel_ready_i |=> rel_valid_o && $stable(
      rel_o
  ))
  else $error("sdr_buf_qm: release withdrawn or changed while stalled");
  a_rel_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rel_valid_o, start_valid_o, cnt_o.valid}
  ))
  else $error("sdr_buf_qm: unknown output valid");
  a_no_transfer_in_reset :
  assert property (@(posedge clk) !ready_q |-> !vd_ready_o && !deq_ready_o && !done_ready_o)
  else $error("sdr_buf_qm: port ready before the queue manager is");
  a_start_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid_o && !start_ready_i |=> start_valid_o && $stable(
      start_o
  ))
  else $error("sdr_buf_qm: read start withdrawn or changed while stalled");
  /* verilator lint_on SYNCASYNCNET */

  // Copies of each frame

  // Frames between admission and release, by head cell. No flop holds which
  // copies of a frame are still out, so this table exists in simulation only.
  typedef struct {
    logic [SDR_MAX_PORTS-1:0] admitted;
    logic [SDR_MAX_PORTS-1:0] started;
    logic [SDR_MAX_PORTS-1:0] finished;
    sdr_release_t frame;
  } chk_frame_t;

  chk_frame_t chk_frames[int unsigned];

  logic chk_frm_take;
  logic chk_start_take;
  logic [SDR_PORT_W-1:0] chk_start_port;
  logic [SDR_PORT_W-1:0] chk_done_port;
  logic [SDR_MAX_PORTS-1:0] chk_start_sel;
  logic [SDR_MAX_PORTS-1:0] chk_done_sel;

  assign chk_frm_take   = frm_valid && frm_ready;
  assign chk_start_take = start_valid_o && start_ready_i;
  assign chk_start_port = SDR_PORT_W'(start_o.ctx >> 1);
  assign chk_done_port  = SDR_PORT_W'(done_i.ctx >> 1);
  assign chk_start_sel  = SDR_MAX_PORTS'(1) << chk_start_port;
  assign chk_done_sel   = SDR_MAX_PORTS'(1) << chk_done_port;

  // The table is a simulation model, updated in order within the cycle.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_frames.delete();
    end else begin
      // admitted frame
      if (chk_frm_take) begin
        a_frame_new :
        assert (!chk_frames.exists(int'(frm.head)))
        else $error("sdr_buf_qm: frame at cell %0d admitted while still held", frm.head);
        chk_frames[int'(frm.head)] = '{
            admitted: frm.dst_mask,
            started: '0,
            finished: '0,
            frame: '{head: frm.head, tail: frm.tail, ncells: frm.ncells}
        };
      end

      // queue entry read, once per admitted port
      if (chk_start_take) begin
        if (chk_frames.exists(int'(start_o.head))) begin
          a_start_once :
          assert (((chk_frames[int'(start_o.head)].admitted & chk_start_sel) != '0) &&
                  ((chk_frames[int'(start_o.head)].started & chk_start_sel) == '0))
          else
            $error(
                "sdr_buf_qm: copy of cell %0d for port %0d read twice or never queued",
                start_o.head,
                chk_start_port
            );
          a_start_multi :
          assert (start_o.multi == ($countones(chk_frames[int'(start_o.head)].admitted) > 1))
          else $error("sdr_buf_qm: copy of cell %0d with the wrong multicast flag", start_o.head);
          chk_frames[int'(start_o.head)].started |= chk_start_sel;
        end else begin
          a_start_known :
          assert (1'b0)
          else $error("sdr_buf_qm: read start for cell %0d, which holds no frame", start_o.head);
        end
      end

      // copy finished, once per read
      if (done_accept) begin
        if (chk_frames.exists(int'(done_i.head))) begin
          a_done_once :
          assert (((chk_frames[int'(done_i.head)].started & chk_done_sel) != '0) &&
                  ((chk_frames[int'(done_i.head)].finished & chk_done_sel) == '0))
          else
            $error(
                "sdr_buf_qm: copy of cell %0d for port %0d finished twice or unread",
                done_i.head,
                chk_done_port
            );
          chk_frames[int'(done_i.head)].finished |= chk_done_sel;
        end else begin
          a_done_held :
          assert (1'b0)
          else $error("sdr_buf_qm: copy done for cell %0d, which holds no frame", done_i.head);
        end
      end

      // release only after every admitted copy finished
      for (int s = 1; s < NSRC; s++) begin
        if (src_valid[s] && src_ready[s]) begin
          if (chk_frames.exists(int'(src_rel[s].head))) begin
            a_release_complete :
            assert (chk_frames[int'(src_rel[s].head)].finished ==
                    chk_frames[int'(src_rel[s].head)].admitted)
            else
              $error(
                  "sdr_buf_qm: cell %0d released with copies %0h of %0h finished",
                  src_rel[s].head,
                  chk_frames[int'(src_rel[s].head)].finished,
                  chk_frames[int'(src_rel[s].head)].admitted
              );
            a_release_chain :
            assert (src_rel[s] == chk_frames[int'(src_rel[s].head)].frame)
            else
              $error(
                  "sdr_buf_qm: release of cell %0d with another tail or length", src_rel[s].head
              );
            chk_frames.delete(int'(src_rel[s].head));
          end else begin
            a_release_once :
            assert (1'b0)
            else $error("sdr_buf_qm: cell %0d released twice", src_rel[s].head);
          end
        end
      end
      if (src_valid[0] && src_ready[0]) begin
        a_release_uncopied :
        assert (!chk_frames.exists(int'(src_rel[0].head)))
        else $error("sdr_buf_qm: cell %0d released as uncopied while queued", src_rel[0].head);
      end
    end
  end
  /* verilator lint_on BLKSEQ */
`endif

endmodule
