// =============================================================================
// sdr_buf_tb_pkg.sv : frame records and helpers of the buffer testbench
// =============================================================================

package sdr_buf_tb_pkg;

  import sdr_pkg::*;

  // ===========================================================================
  // Build under test
  // ===========================================================================

  localparam sdr_cfg_t TB_CFG = SDR_CFG_ZONE;
  localparam int unsigned NPORT = TB_CFG.num_ports;
  localparam int unsigned NCTX = TB_CFG.num_ctx;
  localparam int unsigned NQ = TB_CFG.num_queues;
  localparam int unsigned NCELL = TB_CFG.num_cells;
  localparam int unsigned NQENTRY = TB_CFG.num_qentries;
  // egress FIFO depth and credits of a context, smaller on 1 GbE ports
  function automatic int unsigned ctx_credits(int unsigned x);
    if (x != TB_CFG.num_ctx - 1 && !TB_CFG.port_10g[x/2]) return TB_CFG.eg_fifo_beats_1g;
    return TB_CFG.eg_fifo_beats;
  endfunction
  localparam int unsigned LIMIT_MAX = (1 << SDR_CELL_CNT_W) - 1;

  typedef enum int {
    CELL_FREE,
    CELL_SPARE,
    CELL_FRAME,
    CELL_RELEASED
  } cell_state_e;

  typedef struct {
    sdr_drop_e   drop;
    int unsigned port;
  } drop_rec_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic int unsigned port_of_queue(int unsigned queue);
    return queue / SDR_NUM_CLASSES;
  endfunction

  function automatic int unsigned ones(logic [SDR_MAX_PORTS-1:0] mask);
    return $countones(mask);
  endfunction

  function automatic logic [31:0] mix32(logic [31:0] x);
    logic [31:0] y;
    y = x ^ (x >> 16);
    y = y * 32'h7FEB_352D;
    y = y ^ (y >> 15);
    y = y * 32'h846C_A68B;
    y = y ^ (y >> 16);
    return y;
  endfunction

  function automatic int unsigned pick(int unsigned lo, int unsigned hi);
    return $urandom_range(hi, lo);
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // ===========================================================================
  // Pass and fail record
  // ===========================================================================

  class sdr_buf_tb_report;

    string           name;
    int unsigned     seed;
    bit              failed;
    string           reason;
    longint unsigned cycle;

    function void fail(string msg);
      if (!failed) begin
        failed = 1'b1;
        reason = msg;
        $display("ERROR cycle %0d: %s", cycle, msg);
      end
    endfunction

    function void note(string msg);
      $display("INFO  cycle %0d: %s", cycle, msg);
    endfunction

  endclass

  // ===========================================================================
  // One frame in the buffer
  // ===========================================================================

  class sdr_buf_frame;

    int unsigned                         id;
    int unsigned                         len;
    int unsigned                         nbeats;
    int unsigned                         ncells;
    logic            [             31:0] seed;
    sdr_meta_t                           meta;
    logic            [  SDR_CLASS_W-1:0] cls;
    logic            [SDR_MAX_PORTS-1:0] dst_mask;
    bit                                  verdict_drop;

    // ingress progress
    int unsigned                         stop_beat;
    bit                                  cut;
    int unsigned                         next_beat;
    int unsigned                         links_open;
    int unsigned                         cell_wait;
    longint unsigned                     ready_cycle;
    int unsigned                         cells        [$];

    // buffer progress
    int unsigned                         admitted;
    int unsigned                         dequeued;
    int unsigned                         done;
    bit                                  released;

    function new(int unsigned id, int unsigned len);
      this.id = id;
      this.len = len;
      nbeats = (len + SDR_BEAT_BYTES - 1) / SDR_BEAT_BYTES;
      ncells = (nbeats + 1) / 2;
      seed = mix32(id ^ 32'hA5C3_0F00) ^ $urandom();
      stop_beat = nbeats;
      meta = '0;
      meta.len = SDR_LEN_W'(len);
      meta.src_port = SDR_PORT_W'($urandom_range(NPORT - 1));
      meta.edit.vlan_tagged = $urandom_range(1);
      meta.edit.rtag_present = $urandom_range(1);
      meta.edit.rtag_push = $urandom_range(1);
      meta.edit.rtag_pop = $urandom_range(1);
      meta.edit.rtag_rewrite = $urandom_range(1);
      meta.edit.seq = SDR_SEQ_W'($urandom());
      meta.rx_ts = $urandom();
      meta.handle_valid = $urandom_range(1);
      meta.handle = SDR_HANDLE_W'($urandom());
      meta.reason = sdr_reason_e'($urandom_range(3));
      meta.ts_req = $urandom_range(1);
      meta.cookie = SDR_COOKIE_W'($urandom());
    endfunction

    // random words keyed by frame and beat, so a beat read from the wrong
    // cell or frame never matches by accident
    function logic [SDR_BEAT_W-1:0] beat_data(int unsigned beat);
      logic [SDR_BEAT_W-1:0] data;
      for (int w = 0; w < SDR_BEAT_W / 32; w++) begin
        data[32*w+:32] = mix32(seed ^ ((beat * 8 + w) * 32'h9E37_79B9));
      end
      return data;
    endfunction

    function sdr_hoq_t hoq();
      sdr_hoq_t h;
      h.len = meta.len;
      h.vlan_tagged = meta.edit.vlan_tagged;
      h.rtag_push = meta.edit.rtag_push;
      h.rtag_pop = meta.edit.rtag_pop;
      return h;
    endfunction

    function string describe();
      return $sformatf(
          "frame %0d (len %0d, %0d cells, head %0d, mask %03h, class %0d)",
          id,
          len,
          ncells,
          (cells.size() > 0) ? cells[0] : -1,
          dst_mask,
          cls
      );
    endfunction

  endclass

  // ===========================================================================
  // One admitted copy
  // ===========================================================================

  class sdr_buf_copy;

    sdr_buf_frame frame;
    int unsigned  port;
    int unsigned  queue;
    int unsigned  ctx;
    int unsigned  beat;

    function new(sdr_buf_frame frame, int unsigned port);
      this.frame = frame;
      this.port = port;
      queue = port * SDR_NUM_CLASSES + int'(frame.cls);
    endfunction

  endclass

endpackage
