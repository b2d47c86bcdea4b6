// =============================================================================
// sdr_join.sv : joins stream branch and FDB results into verdicts
// =============================================================================

module sdr_join
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter type cdesc_t = sdr_cdesc_t,
    parameter type fdb_res_t = sdr_fdb_res_t,
    parameter type verdict_t = sdr_verdict_t
) (
    input  logic         clk,
    input  logic         rst_n,
    input  sdr_rcfg_t    rcfg_i,
    // stream branch
    input  logic         sb_valid_i,
    output logic         sb_ready_o,
    input  cdesc_t       sb_i,
    // FDB result
    input  logic         fdb_valid_i,
    output logic         fdb_ready_o,
    input  fdb_res_t     fdb_i,
    // verdict to admission
    output logic         vd_valid_o,
    input  logic         vd_ready_i,
    output verdict_t     vd_o,
    output logic         commit_done_o,
    output sdr_cnt_evt_t cnt_o
);

  localparam logic [SDR_MAX_PORTS-1:0] BUILD_PORTS = SDR_MAX_PORTS'((1 << CFG.num_ports) - 1);
  localparam logic [SDR_MAX_PORTS-1:0] CPU_ONLY = SDR_MAX_PORTS'(1) << CFG.cpu_port;

  // ===========================================================================
  // Input registers
  // ===========================================================================

  // Each side is held in its own register so that neither ready depends on
  // the other side's valid.
  logic sb_full_q;
  cdesc_t sb_q;
  logic fdb_full_q;
  fdb_res_t fdb_q;
  logic vd_valid_q;
  verdict_t vd_q;
  logic fire;

  assign sb_ready_o = !sb_full_q;
  assign fdb_ready_o = !fdb_full_q;
  assign fire = sb_full_q && fdb_full_q && (!vd_valid_q || vd_ready_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_full_q  <= 1'b0;
      fdb_full_q <= 1'b0;
    end else begin
      if (sb_valid_i && sb_ready_o) begin
        sb_full_q <= 1'b1;
      end else if (fire) begin
        sb_full_q <= 1'b0;
      end
      if (fdb_valid_i && fdb_ready_o) begin
        fdb_full_q <= 1'b1;
      end else if (fire) begin
        fdb_full_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sb_valid_i && sb_ready_o) begin
      sb_q <= sb_i;
    end
    if (fdb_valid_i && fdb_ready_o) begin
      fdb_q <= fdb_i;
    end
  end

  // ===========================================================================
  // Destination set, class and reason
  // ===========================================================================

  logic token;
  logic [SDR_MAX_PORTS-1:0] dst_base;
  logic [SDR_MAX_PORTS-1:0] dst;
  logic [SDR_MAX_PORTS-1:0] src_onehot;
  logic [SDR_CLASS_W-1:0] cls;
  sdr_reason_e reason;
  logic no_dest;
  logic rewrite_seq;
  verdict_t vd_new;

  assign token = sb_q.desc.token;
  assign src_onehot = SDR_MAX_PORTS'(1) << sb_q.desc.src_port;

  always_comb begin
    if (sb_q.desc.cpu_directed) begin
      dst_base = sb_q.desc.cpu_mask;
    end else if (sb_q.stream.split_valid) begin
      dst_base = sb_q.stream.split_mask;
    end else if (sb_q.desc.ptp) begin
      dst_base = CPU_ONLY;
    end else begin
      dst_base = fdb_q.dst_mask;
    end
  end

  assign dst = dst_base & BUILD_PORTS & ~src_onehot;
  assign no_dest = (dst == '0) && !sb_q.stream.drop;

  always_comb begin
    if (sb_q.desc.cpu_directed) begin
      cls = sb_q.desc.cpu_class;
    end else if (sb_q.stream.ipv_valid) begin
      cls = sb_q.stream.ipv;
    end else begin
      cls = rcfg_i.pcp_class[sb_q.desc.pcp];
    end
  end

  always_comb begin
    if (sb_q.desc.ptp) begin
      reason = SDR_REASON_PTP;
    end else if (!fdb_q.hit) begin
      reason = SDR_REASON_FLOOD;
    end else if (fdb_q.is_static) begin
      reason = SDR_REASON_STATIC;
    end else begin
      reason = SDR_REASON_FORWARD;
    end
  end

  assign rewrite_seq = sb_q.stream.rtag_push || sb_q.stream.rtag_rewrite;

  always_comb begin
    vd_new                        = '0;
    vd_new.drop                   = sb_q.stream.drop || no_dest;
    vd_new.head                   = sb_q.desc.head;
    vd_new.tail                   = sb_q.desc.tail;
    vd_new.ncells                 = sb_q.desc.ncells;
    vd_new.cls                    = cls;
    vd_new.dst_mask               = dst;
    vd_new.meta.len               = sb_q.desc.len;
    vd_new.meta.src_port          = sb_q.desc.src_port;
    vd_new.meta.edit.vlan_tagged  = sb_q.desc.vlan_tagged;
    vd_new.meta.edit.rtag_present = sb_q.desc.rtag;
    vd_new.meta.edit.rtag_push    = sb_q.stream.rtag_push;
    vd_new.meta.edit.rtag_pop     = sb_q.stream.rtag_pop;
    vd_new.meta.edit.rtag_rewrite = sb_q.stream.rtag_rewrite;
    vd_new.meta.edit.seq          = rewrite_seq ? sb_q.stream.seq : sb_q.desc.rtag_seq;
    vd_new.meta.rx_ts             = sb_q.desc.rx_ts;
    vd_new.meta.handle_valid      = sb_q.stream.handle_valid;
    vd_new.meta.handle            = sb_q.stream.handle;
    vd_new.meta.reason            = reason;
    vd_new.meta.ts_req            = sb_q.desc.ts_req;
    vd_new.meta.cookie            = sb_q.desc.cookie;
  end

  // ===========================================================================
  // Output registers
  // ===========================================================================

  logic done_q;
  logic drop_evt_q;
  logic [SDR_PORT_W-1:0] drop_port_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vd_valid_q <= 1'b0;
      done_q     <= 1'b0;
      drop_evt_q <= 1'b0;
    end else begin
      if (fire && !token) begin
        vd_valid_q <= 1'b1;
      end else if (vd_ready_i) begin
        vd_valid_q <= 1'b0;
      end
      done_q     <= fire && token;
      drop_evt_q <= fire && !token && no_dest;
    end
  end

  always_ff @(posedge clk) begin
    if (fire && !token) begin
      vd_q <= vd_new;
    end
    if (fire) begin
      drop_port_q <= sb_q.desc.src_port;
    end
  end

  assign vd_valid_o = vd_valid_q;
  assign vd_o = vd_q;
  assign commit_done_o = done_q;
  assign cnt_o = '{
          valid: drop_evt_q,
          kind: SDR_EVT_DROP,
          drop: SDR_DROP_NO_DEST,
          port: drop_port_q,
          bytes: '0
      };

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_pair_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_full_q && fdb_full_q |-> (sb_q.desc.token == fdb_q.token))
  else $error("sdr_join: token met a frame result");

  a_vd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      vd_valid_o && !vd_ready_i |=> vd_valid_o && $stable(
      vd_o
  ))
  else $error("sdr_join: verdict changed while held");

  a_known_ctl :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {sb_valid_i, fdb_valid_i, vd_ready_i}
  ))
  else $error("sdr_join: unknown handshake");
`endif

endmodule
