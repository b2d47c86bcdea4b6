// =============================================================================
// sdr_tb_tx_port.svh : MAC transmit and MAC merge model of one port
// =============================================================================

class sdr_tb_tx_port;

  localparam int EXP = 0;
  localparam int PRE = 1;
  localparam int MIN_FRAGMENT = 64;

  sdr_tb_vif        vif;
  sdr_tb_report     report;
  sdr_tb_scoreboard sb;
  int               port;
  bit               is_cpu;
  longint           ps_per_byte;

  // options set by the tests
  int               backpressure;
  bit               blocked;
  bit               pmac;
  bit               check_underrun;

  // frames in assembly
  byte unsigned     bytes          [2] [$];
  bit               open           [2];
  longint           first_cycle    [2];
  sdr_cpu_tx_user_t user;

  // wire and MAC merge
  longint           wire_busy_ps;
  bit               pre_stopped;
  bit               fragment_open;
  int               fragment_bytes;
  int               underruns;
  int               preemptions;
  int               express_behind;
  bit               underrun_seen  [2];
  longint           cycle;
  longint           frames_out;

  function new(sdr_tb_vif vif, sdr_tb_report report, sdr_tb_scoreboard sb, int port);
    this.vif         = vif;
    this.report      = report;
    this.sb          = sb;
    this.port        = port;
    this.is_cpu      = port == TB_CPU;
    this.ps_per_byte = TB_CFG.port_10g[port] ? 800 : 8000;
  endfunction

  function bit idle();
    return !open[EXP] && !open[PRE];
  endfunction

  function void core_reset();
    open          = '{1'b0, 1'b0};
    pre_stopped   = 1'b0;
    fragment_open = 1'b0;
  endfunction

  // ===========================================================================
  // Per cycle
  // ===========================================================================

  function void step(longint cycle, longint now_ps);
    this.cycle = cycle;
    if (is_cpu) begin
      if (vif.cpu_tx_fire) begin
        take(EXP, now_ps, vif.cpu_tx_seen.tdata, vif.cpu_tx_seen.tkeep, vif.cpu_tx_seen.tlast,
             vif.cpu_tx_seen.tuser.sof, vif.cpu_tx_seen.tuser.err);
      end
    end else begin
      if (vif.tx_exp_fire[port]) begin
        take(EXP, now_ps, vif.tx_exp_seen[port].tdata, vif.tx_exp_seen[port].tkeep,
             vif.tx_exp_seen[port].tlast, vif.tx_exp_seen[port].tuser.sof,
             vif.tx_exp_seen[port].tuser.err);
      end
      if (vif.tx_pre_fire[port]) begin
        take(PRE, now_ps, vif.tx_pre_seen[port].tdata, vif.tx_pre_seen[port].tkeep,
             vif.tx_pre_seen[port].tlast, vif.tx_pre_seen[port].tuser.sof,
             vif.tx_pre_seen[port].tuser.err);
      end
    end
    watch_underrun(now_ps);
    drive_ready(now_ps);
  endfunction

  function void take(int side, longint now_ps, bit [63:0] data, bit [7:0] keep, bit last, bit sof,
                     bit err);
    int count;
    if (!open[side]) begin
      if (!sof) begin
        report.fail($sformatf(
                    "port %0d %s side: first beat of a frame without sof",
                    port,
                    side == PRE ? "preemptable" : "express"
                    ));
        return;
      end
      open[side]          = 1'b1;
      underrun_seen[side] = 1'b0;
      first_cycle[side]   = cycle;
      bytes[side].delete();
      if (is_cpu) user = vif.cpu_tx_seen.tuser;
      wire_busy_ps = (wire_busy_ps > now_ps ? wire_busy_ps : now_ps) + 8 * ps_per_byte;
      if (side == PRE) begin
        fragment_open  = 1'b1;
        fragment_bytes = 0;
      end
    end else begin
      if (sof) report.fail($sformatf("port %0d: sof inside a frame", port));
      if (is_cpu && vif.cpu_tx_seen.tuser[SDR_PORT_W+3+1+SDR_HANDLE_W+SDR_TS_W-1:0] != '0) begin
        report.fail("CPU port: metadata not zero on a beat other than the first");
      end
      if (side == PRE && !fragment_open) begin
        wire_busy_ps   = (wire_busy_ps > now_ps ? wire_busy_ps : now_ps) + 8 * ps_per_byte;
        fragment_open  = 1'b1;
        fragment_bytes = 0;
      end
    end
    if (err) report.fail($sformatf("port %0d: tuser.err set on transmit", port));
    if (!last && keep != 8'hFF)
      report.fail($sformatf("port %0d: partial tkeep %02h before tlast", port, keep));
    if (last && (keep == 8'h00 || (keep & (keep + 8'h01)) != 8'h00)) begin
      report.fail($sformatf("port %0d: tkeep %02h on tlast is not contiguous from bit 0", port, keep
                  ));
    end
    count = 0;
    for (int i = 0; i < 8; i++) begin
      if (keep[i]) begin
        bytes[side].push_back(data[8*i+:8]);
        count++;
      end
    end
    wire_busy_ps += longint'(count) * ps_per_byte;
    if (side == PRE) fragment_bytes += count;
    if (last) begin
      wire_busy_ps += 16 * ps_per_byte;
      open[side] = 1'b0;
      if (side == PRE) fragment_open = 1'b0;
      frames_out++;
      sb.tx_done(port, side == PRE, bytes[side], user, first_cycle[side], cycle);
    end
  endfunction

  function void watch_underrun(longint now_ps);
    for (int side = 0; side < 2; side++) begin
      if (!open[side] || underrun_seen[side]) continue;
      if (side == PRE && !fragment_open) continue;
      if (wire_busy_ps + TB_PERIOD_PS < now_ps) begin
        underrun_seen[side] = 1'b1;
        underruns++;
        if (check_underrun && backpressure == 0 && !blocked) begin
          report.error($sformatf("port %0d: transmit underrun inside a frame", port));
        end
      end
    end
  endfunction

  function void drive_ready(longint now_ps);
    bit express_wants;
    bit hold;
    bit room;
    bit ready_exp;
    bit ready_pre;

    if (is_cpu) begin
      vif.cpu_tx_tready = !blocked && wire_busy_ps <= now_ps + 8 * ps_per_byte &&
          !(backpressure > 0 && $urandom_range(99, 0) < backpressure);
      return;
    end

    express_wants = vif.tx_exp[port].tvalid || open[EXP];
    if (vif.tx_exp[port].tvalid && open[PRE]) express_behind++;
    hold = vif.hold_req[port];
    room = wire_busy_ps <= now_ps + 8 * ps_per_byte;

    if (pmac) begin
      // stop the preemptable side at the first legal point
      if ((express_wants || hold) && open[PRE] && fragment_open && !pre_stopped &&
          fragment_bytes >= MIN_FRAGMENT) begin
        pre_stopped   = 1'b1;
        fragment_open = 1'b0;
        wire_busy_ps += 16 * ps_per_byte;
        preemptions++;
      end
      if (pre_stopped && !express_wants && !hold) pre_stopped = 1'b0;
      ready_exp = room && !(open[PRE] && !pre_stopped);
      ready_pre = room && !pre_stopped && !open[EXP] && !((express_wants || hold) && !open[PRE]);
    end else begin
      ready_exp = room && !open[PRE];
      ready_pre = room && !open[EXP] && !(express_wants && !open[PRE]);
    end
    if (blocked || (backpressure > 0 && $urandom_range(99, 0) < backpressure)) begin
      ready_exp = 1'b0;
      ready_pre = 1'b0;
    end
    vif.tx_exp_tready[port] = ready_exp;
    vif.tx_pre_tready[port] = ready_pre;
    vif.pmac_active[port]   = pmac;
  endfunction

endclass
