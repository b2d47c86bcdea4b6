// =============================================================================
// sdr_egress_tb_pkg.sv : frame model of the egress testbench
// =============================================================================

package sdr_egress_tb_pkg;

  import sdr_pkg::*;

  // ===========================================================================
  // Build under test
  // ===========================================================================

  localparam sdr_cfg_t TB_CFG = SDR_CFG_ZONE;
  localparam int unsigned NMAC = TB_CFG.num_mac_ports;
  localparam int unsigned NPORT = TB_CFG.num_ports;
  localparam int unsigned NCTX = TB_CFG.num_ctx;
  localparam int unsigned CPU_CTX = 2 * TB_CFG.cpu_port;
  // egress FIFO depth and credits of a context, smaller on 1 GbE ports
  function automatic int unsigned ctx_credits(int unsigned x);
    if (x != TB_CFG.num_ctx - 1 && !TB_CFG.port_10g[x/2]) return TB_CFG.eg_fifo_beats_1g;
    return TB_CFG.eg_fifo_beats;
  endfunction

  typedef byte unsigned byte_q_t[$];
  typedef sdr_rd_beat_t rd_beat_q_t[$];

  // tag actions a frame can carry, as the stream branch would set them
  typedef enum int {
    ACT_NONE,
    ACT_KEEP,
    ACT_PUSH,
    ACT_POP,
    ACT_REWRITE
  } action_e;

  localparam int unsigned NUM_ACTIONS = 5;

  function automatic int unsigned port_of_ctx(int unsigned ctx);
    return ctx / 2;
  endfunction

  // ===========================================================================
  // Frame
  // ===========================================================================

  class sdr_egress_tb_frame;

    int unsigned ctx;
    int unsigned port;
    int unsigned id;
    sdr_meta_t   meta;
    byte_q_t     data;
    byte_q_t     expected;

    // header and payload
    function void make(int unsigned ctx_index, int unsigned frame_id, int unsigned len, bit vlan,
                       action_e action, logic [15:0] rtag_etype);
      int unsigned rtag_at;
      logic [15:0] etype;

      ctx  = ctx_index;
      port = port_of_ctx(ctx_index);
      id   = frame_id;
      data.delete();
      for (int unsigned k = 0; k < len; k++) data.push_back(8'($urandom));

      meta = sdr_meta_t'({$urandom, $urandom, $urandom, $urandom});
      meta.len = SDR_LEN_W'(len);
      meta.src_port = SDR_PORT_W'($urandom_range(NPORT - 1));
      meta.reason = sdr_reason_e'($urandom_range(3));

      rtag_at = 12;
      if (vlan) begin
        data[12] = 8'h81;
        data[13] = 8'h00;
        rtag_at  = 16;
      end
      if (action inside {ACT_KEEP, ACT_POP, ACT_REWRITE}) begin
        data[rtag_at]   = rtag_etype[15:8];
        data[rtag_at+1] = rtag_etype[7:0];
        rtag_at += 6;
      end
      do etype = 16'($urandom); while (etype == SDR_TPID_CTAG || etype == rtag_etype);
      data[rtag_at] = etype[15:8];
      data[rtag_at+1] = etype[7:0];

      meta.edit.vlan_tagged = vlan;
      meta.edit.rtag_present = action inside {ACT_KEEP, ACT_POP, ACT_REWRITE};
      meta.edit.rtag_push = action == ACT_PUSH;
      meta.edit.rtag_pop = action == ACT_POP;
      meta.edit.rtag_rewrite = action == ACT_REWRITE;
      if (action inside {ACT_PUSH, ACT_REWRITE}) begin
        meta.edit.seq = 16'($urandom);
      end else if (meta.edit.rtag_present) begin
        meta.edit.seq = {data[rtag_at-2], data[rtag_at-1]};
      end
    endfunction

    // reference edit
    function void edit(bit strip, logic [15:0] rtag_etype);
      int unsigned rtag_at;
      logic [15:0] seq;

      expected = data;
      seq = meta.edit.seq;
      rtag_at = 12;
      if (meta.edit.vlan_tagged) begin
        if (strip) begin
          for (int k = 0; k < 4; k++) expected.delete(12);
        end else begin
          rtag_at = 16;
        end
      end

      if (meta.edit.rtag_pop) begin
        for (int k = 0; k < 6; k++) expected.delete(rtag_at);
      end else if (meta.edit.rtag_rewrite) begin
        expected[rtag_at+4] = seq[15:8];
        expected[rtag_at+5] = seq[7:0];
      end
      if (meta.edit.rtag_push) begin
        expected.insert(rtag_at, seq[7:0]);
        expected.insert(rtag_at, seq[15:8]);
        expected.insert(rtag_at, 8'h00);
        expected.insert(rtag_at, 8'h00);
        expected.insert(rtag_at, rtag_etype[7:0]);
        expected.insert(rtag_at, rtag_etype[15:8]);
      end

      while (expected.size() < SDR_MIN_FRAME) expected.push_back(8'h00);
    endfunction

    // buffer beats, with junk past the frame and in fields not valid on a beat
    function rd_beat_q_t beats();
      rd_beat_q_t   out;
      sdr_rd_beat_t beat;
      int unsigned  nbeats;

      nbeats = (data.size() + SDR_BEAT_BYTES - 1) / SDR_BEAT_BYTES;
      for (int unsigned b = 0; b < nbeats; b++) begin
        for (int w = 0; w < SDR_BEAT_W / 32; w++) beat.data[32*w+:32] = $urandom;
        for (int unsigned i = 0; i < SDR_BEAT_BYTES; i++) begin
          if (b * SDR_BEAT_BYTES + i < data.size()) beat.data[8*i+:8] = data[b*SDR_BEAT_BYTES+i];
        end
        beat.ctx = SDR_CTX_W'(ctx);
        beat.sof = b == 0;
        beat.eof = b == nbeats - 1;
        beat.last_bytes = beat.eof ? 5'(data.size() - 1) : 5'($urandom);
        beat.meta = beat.sof ? meta : sdr_meta_t'({$urandom, $urandom, $urandom, $urandom});
        out.push_back(beat);
      end
      return out;
    endfunction

    function int unsigned nbeats();
      return (data.size() + SDR_BEAT_BYTES - 1) / SDR_BEAT_BYTES;
    endfunction

    function string describe();
      return $sformatf(
          "frame %0d ctx %0d len %0d tagged %0b present %0b push %0b pop %0b rewrite %0b",
          id,
          ctx,
          data.size(),
          meta.edit.vlan_tagged,
          meta.edit.rtag_present,
          meta.edit.rtag_push,
          meta.edit.rtag_pop,
          meta.edit.rtag_rewrite
      );
    endfunction

  endclass

endpackage
