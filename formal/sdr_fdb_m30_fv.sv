// =============================================================================
// sdr_fdb_m30_fv.sv : the line of mutant M30 never sees source port 11
// =============================================================================

module sdr_fdb_m30_fv
  import sdr_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input sdr_rcfg_t       rcfg,
    input logic            desc_valid,
    input sdr_desc_t       desc,
    input logic            res_ready,
    input logic            stage_valid,
    input sdr_stage_t      stage,
    input logic            stage_drop,
    input logic            hrd_valid,
    input sdr_tbl_rd_req_t hrd
);

  // zone ports with a small table, as the line does not depend on its size
  function automatic sdr_cfg_t small_cfg();
    sdr_cfg_t cfg = SDR_CFG_ZONE;
    cfg.fdb_sets  = 4;
    cfg.stage_fdb = 2;
    return cfg;
  endfunction

  localparam sdr_cfg_t CFG = small_cfg();

  logic desc_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  sdr_fdb #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done_o    (),
      .rcfg_i         (rcfg),
      .desc_valid_i   (desc_valid),
      .desc_ready_o   (desc_ready),
      .desc_i         (desc),
      .res_valid_o    (),
      .res_ready_i    (res_ready),
      .res_o          (),
      .stage_valid_i  (stage_valid),
      .stage_ready_o  (),
      .stage_i        (stage),
      .stage_drop_i   (stage_drop),
      .hrd_valid_i    (hrd_valid),
      .hrd_ready_o    (),
      .hrd_i          (hrd),
      .hrd_rsp_valid_o(),
      .hrd_rsp_o      (),
      .cnt_o          ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // The original line compares the source port below SDR_MAX_PORTS, the
  // mutant at or below it. The two differ only for port SDR_MAX_PORTS, which
  // no descriptor of either build carries (asserted in sdr_ing_arb). When
  // the line never sees that port, the mutant takes the same steps as the
  // original from reset.
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (started_q && rst_n && desc_valid && desc_ready) begin
      assume (desc.token || (32'(desc.src_port) < CFG.num_ports));
    end
    // the compare is one term of the learn condition, read only with the rest
    if (started_q && rst_n && u_dut.hs_load && !u_dut.in_q.token && !u_dut.in_q.cpu_directed &&
        !u_dut.in_q.sa[40]) begin
      assert ((32'(u_dut.in_q.src) < SDR_MAX_PORTS) == (32'(u_dut.in_q.src) <= SDR_MAX_PORTS));
    end
  end

endmodule
