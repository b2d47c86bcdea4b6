// =============================================================================
// sdr_tb_rx_port.svh : MAC and CPU receive model paced at line rate
// =============================================================================

class sdr_tb_rx_port;

  localparam int EXP = 0;
  localparam int PRE = 1;

  sdr_tb_vif        vif;
  sdr_tb_report     report;
  sdr_tb_scoreboard sb;
  int               port;
  bit               is_cpu;
  longint           ps_per_byte;

  sdr_tb_frame      queue             [2] [$];
  bit               split_preemptable;
  bit               paused;

  // the wire carries one item at a time: an express frame or a piece of a
  // preemptable frame
  bit               item_active;
  int               item_ctx;
  int               item_end;
  int               item_first_byte;
  int               item_bytes;
  longint           item_start_ps;
  longint           wire_free_ps;

  sdr_tb_frame      current           [2];
  int               next_beat         [2];
  bit               presented         [2];
  int               late_beat         [2];
  int               overruns;
  longint           cycle;

  function new(sdr_tb_vif vif, sdr_tb_report report, sdr_tb_scoreboard sb, int port);
    this.vif         = vif;
    this.report      = report;
    this.sb          = sb;
    this.port        = port;
    this.is_cpu      = port == TB_CPU;
    this.ps_per_byte = TB_CFG.port_10g[port] ? 800 : 8000;
    late_beat        = '{-1, -1};
  endfunction

  function void send(sdr_tb_frame frame);
    frame.src_port = port;
    if (is_cpu) frame.src_pre = 1'b0;
    queue[frame.src_pre].push_back(frame);
  endfunction

  function bit idle();
    return queue[EXP].size() == 0 && queue[PRE].size() == 0 && current[EXP] == null &&
        current[PRE] == null && !item_active;
  endfunction

  function int backlog();
    return queue[EXP].size() + queue[PRE].size();
  endfunction

  // called when the pin rises: a frame with beats taken before then was cut
  function void core_reset();
    for (int ctx = 0; ctx < 2; ctx++) begin
      if (current[ctx] != null && next_beat[ctx] > 0) current[ctx].reset_cut = 1'b1;
    end
  endfunction

  // ===========================================================================
  // Per cycle
  // ===========================================================================

  function void step(longint cycle, longint now_ps);
    this.cycle = cycle;
    for (int ctx = 0; ctx < 2; ctx++) begin
      if (presented[ctx] && fired(ctx)) accept(ctx);
    end
    if (!item_active) start_item(now_ps);
    for (int ctx = 0; ctx < (is_cpu ? 1 : 2); ctx++) present(ctx, now_ps);
  endfunction

  function bit fired(int ctx);
    if (is_cpu) return vif.cpu_rx_fire;
    return ctx == EXP ? vif.rx_exp_fire[port] : vif.rx_pre_fire[port];
  endfunction

  function void accept(int ctx);
    sdr_tb_frame frame = current[ctx];
    if (next_beat[ctx] == 0) frame.first_cycle = cycle;
    next_beat[ctx]++;
    if (item_active && item_ctx == ctx && next_beat[ctx] == item_end) item_active = 1'b0;
    if (next_beat[ctx] == frame.beats()) begin
      current[ctx] = null;
      sb.rx_done(frame, cycle);
    end
  endfunction

  function void start_item(longint now_ps);
    int          ctx;
    int          first;
    int          total;
    int          remain;
    longint      start;
    sdr_tb_frame frame;

    ctx = -1;
    if (queue[EXP].size() > 0 && current[EXP] == null) begin
      start = queue[EXP][0].ready_ps > wire_free_ps ? queue[EXP][0].ready_ps : wire_free_ps;
      if (start <= now_ps) begin
        ctx            = EXP;
        current[EXP]   = queue[EXP].pop_front();
        next_beat[EXP] = 0;
      end
    end
    if (ctx < 0 && current[PRE] != null && wire_free_ps <= now_ps) begin
      ctx   = PRE;
      start = wire_free_ps;
    end
    if (ctx < 0 && current[PRE] == null && queue[PRE].size() > 0) begin
      start = queue[PRE][0].ready_ps > wire_free_ps ? queue[PRE][0].ready_ps : wire_free_ps;
      if (start <= now_ps) begin
        ctx            = PRE;
        current[PRE]   = queue[PRE].pop_front();
        next_beat[PRE] = 0;
      end
    end
    if (ctx < 0) return;

    // an idle wire restarts now, not at a time already past
    if (start < now_ps - TB_PERIOD_PS) start = now_ps;
    frame = current[ctx];
    first = next_beat[ctx];
    total = frame.beats();
    remain = total - first;
    item_end = total;

    // pieces of at least 64 bytes, never leaving less than 64
    if (ctx == PRE && split_preemptable && remain >= 16 && frame.abort_beats == 0) begin
      item_end = first + $urandom_range(remain - 8, 8);
    end
    item_active     = 1'b1;
    item_ctx        = ctx;
    item_start_ps   = start;
    item_first_byte = first * 8;
    item_bytes      = last_byte(frame, item_end) - item_first_byte;
    wire_free_ps    = start + longint'(item_bytes + SDR_WIRE_OVERHEAD) * ps_per_byte;
  endfunction

  function int last_byte(sdr_tb_frame frame, int end_beat);
    int bytes = end_beat * 8;
    if (frame.abort_beats == 0 && bytes > frame.len()) bytes = frame.len();
    return bytes;
  endfunction

  function longint available_ps(int beat);
    return item_start_ps +
        longint'(8 + last_byte(current[item_ctx], beat + 1) - item_first_byte) * ps_per_byte;
  endfunction

  // ===========================================================================
  // Pins
  // ===========================================================================

  function void present(int ctx, longint now_ps);
    sdr_tb_frame        frame = current[ctx];
    int                 beat = next_beat[ctx];
    bit          [63:0] data;
    bit          [ 7:0] keep;
    bit                 last;
    bit                 show;

    show = item_active && item_ctx == ctx && frame != null && now_ps >= available_ps(beat) &&
        !paused;
    presented[ctx] = show;
    data = {$urandom, $urandom};
    keep = 8'($urandom);
    last = 1'b0;
    if (show) begin
      for (int i = 0; i < 8; i++) begin
        int index = beat * 8 + i;
        keep[i] = index < last_byte(frame, beat + 1);
        data[8*i+:8] = keep[i] ? frame.data[index] : 8'h00;
      end
      last = frame.abort_beats == 0 && beat == frame.beats() - 1;
      // a MAC holds one beat, so a second beat waiting behind it is lost
      if (beat + 1 < item_end && !paused && now_ps >= available_ps(
              beat + 1
          ) + 8 * ps_per_byte && late_beat[ctx] != beat) begin
        late_beat[ctx] = beat;
        overruns++;
      end
    end

    if (is_cpu) begin
      vif.cpu_rx.tvalid         = show;
      vif.cpu_rx.tdata          = data;
      vif.cpu_rx.tkeep          = keep;
      vif.cpu_rx.tlast          = last;
      vif.cpu_rx.tuser.sof      = show && beat == 0;
      vif.cpu_rx.tuser.err      = last && frame.mac_err;
      vif.cpu_rx.tuser.directed = show && beat == 0 ? frame.directed : 1'($urandom);
      vif.cpu_rx.tuser.dst_mask = show && beat == 0 ? frame.cpu_mask : SDR_MAX_PORTS'($urandom);
      vif.cpu_rx.tuser.cls      = show && beat == 0 ? 3'(frame.cpu_class) : 3'($urandom);
      vif.cpu_rx.tuser.ts_req   = show && beat == 0 ? frame.ts_req : 1'($urandom);
      vif.cpu_rx.tuser.cookie   = show && beat == 0 ? frame.cookie : 16'($urandom);
    end else begin
      sdr_mac_beat_t pins;
      pins.tvalid    = show;
      pins.tdata     = data;
      pins.tkeep     = keep;
      pins.tlast     = last;
      pins.tuser.sof = show && beat == 0;
      pins.tuser.err = last && frame.mac_err;
      if (ctx == EXP) vif.rx_exp[port] = pins;
      else vif.rx_pre[port] = pins;
    end
  endfunction

endclass
