// =============================================================================
// sdr_tb_release_probe.sv : last read to free list, bound into sdr_buf
// =============================================================================

module sdr_tb_release_probe
  import sdr_pkg::*;
  import sdr_tb_pkg::*;
#(
    parameter int unsigned NCTX = 1
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic         [NCTX-1:0]       done_pend,
    input sdr_rd_done_t [NCTX-1:0]       done_info,
    input logic                          release_take,
    input sdr_release_t                  release_entry
);

  logic [NCTX-1:0] pend_q;

  initial sdr_tb_release_log::attach();

  // sampled on the falling edge, as the testbench classes are
  always @(negedge clk) begin
    longint cycle;
    cycle = longint'($time / TB_PERIOD_PS);
    if (!rst_n) begin
      sdr_tb_release_log::reset();
      pend_q = '0;
    end else begin
      for (int c = 0; c < int'(NCTX); c++) begin
        if (done_pend[c] && !pend_q[c]) sdr_tb_release_log::read_done(done_info[c].head, cycle);
      end
      if (release_take) sdr_tb_release_log::released(release_entry.head, cycle);
      pend_q = done_pend;
    end
  end

endmodule

bind sdr_buf sdr_tb_release_probe #(
    .NCTX(NCTX)
) u_release_probe (
    .clk          (clk),
    .rst_n        (rst_n),
    .done_pend    (u_rd.done_pend_q),
    .done_info    (u_rd.done_info_q),
    .release_take (u_alloc.qm_rel_ready),
    .release_entry(u_alloc.qm_rel)
);
