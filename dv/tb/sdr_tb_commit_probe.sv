// =============================================================================
// sdr_tb_commit_probe.sv : commit hold of the lookup stages, bound into sdr_switch
// =============================================================================

module sdr_tb_commit_probe
  import sdr_tb_pkg::*;
(
    input logic clk,
    input logic sid_held,
    input logic fdb_held,
    input logic fork_held,
    input int   queued,
    input logic slot_wait
);

  // sampled on the falling edge, as the testbench classes are
  always @(negedge clk) begin
    sdr_tb_commit_hold_log::sample(sid_held, fdb_held, fork_held, queued, slot_wait);
  end

endmodule

bind sdr_switch sdr_tb_commit_probe u_commit_probe (
    .clk      (clk),
    .sid_held (u_streamid.hash_valid_q && u_streamid.hash_q.token),
    .fdb_held (u_fdb.init_done && (!u_fdb.mode_run || (u_fdb.hs_valid_q && u_fdb.hs_q.token))),
    .fork_held(desc_valid && !desc_ready),
    .queued   (int'(u_ingress.u_descq.stored_q) + int'(u_ingress.u_descq.rd_pend_q) +
               int'(u_ingress.u_descq.out_valid_q)),
    .slot_wait(u_regs.commit_busy && sg_stat.ref_wait)
);
