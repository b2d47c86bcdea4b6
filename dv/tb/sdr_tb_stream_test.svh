// =============================================================================
// sdr_tb_stream_test.svh : base of the stream tests
// =============================================================================

class sdr_tb_stream_test extends sdr_tb_test;

  localparam bit [19:0] REG_FILTER = 20'h4_8000;
  localparam bit [19:0] REG_METER = 20'h4_C000;
  localparam bit [19:0] REG_FRER_MAP = 20'h5_0000;
  localparam bit [19:0] REG_SEQGEN = 20'h5_2000;
  localparam bit [19:0] REG_RECOVERY = 20'h5_4000;
  localparam bit [19:0] REG_GATE = 20'h6_0000;
  localparam bit [19:0] REG_GATE_LIST = 20'hC_0000;
  localparam bit [19:0] REG_FRER_COUNTERS = 20'h1_4000;
  localparam bit [19:0] REG_FILTER_COUNTERS = 20'h1_8000;
  localparam bit [19:0] REG_LATENT_STATUS = 20'h0_0100;
  localparam int GATE_STATUS = 'h40;

  string filter_names[6] = '{
      "MATCHING",
      "PASSING",
      "SDU_DROPS",
      "GATE_DROPS",
      "METER_DROPS",
      "YELLOW"
  };
  string rcvy_names[8] = '{
      "PASSED",
      "DISCARDED",
      "ROGUE",
      "LOST",
      "OUT_OF_ORDER",
      "TAGLESS",
      "RESETS",
      "LATENT_ERRORS"
  };

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // ===========================================================================
  // Tables
  // ===========================================================================

  task write_entry(bit [19:0] base, int index, bit [127:0] data);
    env.write_reg(base + 20'(index) * 20'h10 + 20'h4, data[63:32]);
    env.write_reg(base + 20'(index) * 20'h10 + 20'h8, data[95:64]);
    env.write_reg(base + 20'(index) * 20'h10 + 20'hC, data[127:96]);
    env.write_reg(base + 20'(index) * 20'h10, data[31:0]);
  endtask

  // a new DA with a free FDB way, sent to the given ports by a static entry
  task static_da(bit [SDR_MAX_PORTS-1:0] mask, output bit [47:0] da, input bit [7:0] tag = 8'h5F);
    int index;
    do begin
      da    = {8'h02, tag, 32'($urandom)};
      index = env.model.free_way(da, 12'd1);
    end while (index < 0);
    env.fdb_stage(
        index, '{valid: 1'b1, is_static: 1'b1, age: 2'd0, vid: 12'd1, mac: da, mask: mask});
  endtask

  // a null stream on a DA, in way 0 of its set
  task null_stream(bit [47:0] da, int handle, int way = 0);
    sdr_tb_stream_host::sid_stage(env, sdr_tb_stream_host::set_index(da, 12'd1, 1'b0, way), 1'b1,
                                  da, 12'd1, 1'b0, handle);
  endtask

  task filter(int handle, int max_sdu = 0, bit block = 1'b0, int gate = -1, int meter = -1);
    bit [127:0] data = '0;
    data[11:0]  = 12'(max_sdu);
    data[12]    = block;
    data[16]    = gate >= 0;
    data[31:24] = 8'(gate < 0 ? 0 : gate);
    data[40:32] = 9'(meter < 0 ? 0 : meter);
    data[44]    = meter >= 0;
    data[63]    = 1'b1;
    write_entry(REG_FILTER, handle, data);
    env.model.stream.psfp_stage(0, handle, data);
  endtask

  task meter(int index, int cir, int eir, int cbs, int ebs, bit coupling = 1'b0,
             bit drop_yellow = 1'b0, bit mark_red = 1'b0);
    bit [127:0] data = '0;
    data[23:0]   = 24'(cir);
    data[24]     = coupling;
    data[25]     = drop_yellow;
    data[26]     = mark_red;
    data[31]     = 1'b1;
    data[55:32]  = 24'(eir);
    data[87:64]  = 24'(cbs);
    data[119:96] = 24'(ebs);
    write_entry(REG_METER, index, data);
    env.model.stream.psfp_stage(1, index, data);
  endtask

  task frer_entry(int tbl, int index, bit [127:0] data);
    bit [19:0] base;
    case (tbl)
      int'(SDR_TBL_FRER_MAP): base = REG_FRER_MAP;
      int'(SDR_TBL_SEQGEN):   base = REG_SEQGEN;
      default:                base = REG_RECOVERY;
    endcase
    write_entry(base, index, data);
    env.model.stream.frer.stage(tbl, index, data);
  endtask

  task frer_map(int handle, sdr_frer_tb_pkg::frer_map_t map);
    frer_entry(int'(SDR_TBL_FRER_MAP), handle, sdr_frer_tb_pkg::encode_map(map));
  endtask

  task recovery(int index, sdr_frer_tb_pkg::frer_rcvy_cfg_t cfg);
    frer_entry(int'(SDR_TBL_RECOVERY), index, sdr_frer_tb_pkg::encode_rcvy(cfg));
  endtask

  function sdr_frer_tb_pkg::frer_rcvy_cfg_t vector(int history, int timeout_us = 0);
    sdr_frer_tb_pkg::frer_rcvy_cfg_t cfg = '{default: 0};
    cfg.valid            = 1'b1;
    cfg.history          = history;
    cfg.paths            = 2;
    cfg.reset_timeout_us = timeout_us;
    return cfg;
  endfunction

  function sdr_frer_tb_pkg::frer_map_t map_rcvy(int rcvy, bit pop = 1'b0);
    sdr_frer_tb_pkg::frer_map_t map = '{default: 0};
    map.rcvy_en = rcvy >= 0;
    map.rcvy    = rcvy < 0 ? 0 : rcvy;
    map.pop     = pop;
    return map;
  endfunction

  // ===========================================================================
  // Stream gates
  // ===========================================================================

  // One admin bank written in full. Entries are {open, IPV valid, IPV,
  // interval}; an IPV of -1 leaves IPV_VALID clear.
  task gate_bank(int gate, longint base_ns, longint cycle_ns, bit open[$], int ipv[$],
                 longint interval[$], longint ext_ns = 0);
    sdr_tb_stream_gate        bank = new();
    bit                [19:0] regs = REG_GATE + 20'(gate) * 20'h80;
    bit                [19:0] list = REG_GATE_LIST + 20'(gate) * 20'h200;
    bank.enable   = 1'b1;
    bank.open     = 1'b1;
    bank.base_ns  = base_ns;
    bank.cycle_ns = cycle_ns;
    foreach (open[i]) begin
      bank.entry_open.push_back(open[i]);
      bank.entry_ipv_valid.push_back(ipv[i] >= 0);
      bank.entry_ipv.push_back(3'(ipv[i] < 0 ? 0 : ipv[i]));
      bank.entry_ns.push_back(interval[i]);
      env.write_reg(list + 20'(i) * 20'h8 + 20'h4, 32'(interval[i]));
      env.write_reg(list + 20'(i) * 20'h8, {
                    24'h0, bank.entry_ipv[i], bank.entry_ipv_valid[i], 3'b000, open[i]});
    end
    env.write_reg(regs + 'h04, 32'(open.size()));
    env.write_reg(regs + 'h08, 32'(cycle_ns));
    env.write_reg(regs + 'h0C, 32'(ext_ns));
    env.write_reg(regs + 'h10, 32'(base_ns % 1_000_000_000));
    env.write_reg(regs + 'h14, 32'(base_ns / 1_000_000_000));
    env.write_reg(regs + 'h18, 32'((base_ns / 1_000_000_000) >> 32));
    env.write_reg(regs + 'h00, 32'h1);
    env.model.stream.gate_admin(gate, bank);
  endtask

  // a commit of the bank, then a wait until the list runs
  task gate_commit(int gate, longint change_ns);
    bit [31:0] status;
    env.commit();
    env.model.stream.gate_change_at(gate, change_ns);
    while (sched_ns() < change_ns + 2_000) env.wait_cycles(64);
    env.wait_cycles(1_100);
    env.read_reg(REG_GATE + 20'(gate) * 20'h80 + GATE_STATUS, status);
    if (status[0])
      env.report.error($sformatf("gate %0d still PENDING after its change time", gate));
    env.model.stream.gate_retire(gate);
  endtask

  // ===========================================================================
  // Time and traffic
  // ===========================================================================

  // the schedule time the model holds now, the later one inside a step window
  function longint sched_ns();
    longint early;
    longint late;
    if (env.model.stream.clock == null) begin
      return longint'(real'(env.cycle - env.model.stream.zero_cycle) * TB_INCR_NS);
    end
    env.model.stream.clock.bounds(env.cycle, early, late);
    return late;
  endfunction

  // the ps of the testbench at which the schedule time reaches at_ns, when
  // no step lies between now and then
  function longint ps_at(longint at_ns);
    return env.now_ps + (at_ns - sched_ns()) * 1000;
  endfunction

  // one frame from src whose last byte lands at a schedule time
  function sdr_tb_frame frame_at(int src, bit [47:0] da, longint at_ns, int length = 100,
                                 int pcp = 0);
    sdr_tb_frame frame = env.make(src, da, length, pcp, 1'b1, 12'd1);
    frame.ready_ps = ps_at(at_ns) - longint'(length + 20) * byte_ps(src);
    env.send(frame);
    return frame;
  endfunction

  function sdr_tb_frame numbered(int src, bit [47:0] da, int seq, longint ready_ps,
                                 bit has_rtag = 1'b1, int length = 64);
    sdr_tb_frame frame = new();
    frame.src_port = src;
    frame.fill(da, env.station[src], length, 1'b1, 12'd1, 3'($urandom_range(7, 0)), 16'h88B5,
               has_rtag, SDR_RTAG_ETYPE_DEFAULT, 16'(seq));
    frame.ready_ps = ready_ps;
    env.send(frame);
    return frame;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  task read_counter64(bit [19:0] addr, output longint value);
    bit [31:0] low;
    bit [31:0] high;
    env.read_reg(addr, low);
    env.read_reg(addr + 20'h4, high);
    value = longint'({high, low});
  endtask

  // The outcome each frame took, from what left the switch.
  function sdr_tb_outcome chosen(sdr_tb_frame frame);
    foreach (frame.outcomes[i]) begin
      if (frame.outcomes[i].deliver == frame.delivered) return frame.outcomes[i];
    end
    return null;
  endfunction

  // Filter counters against the model. Frames with more than one outcome
  // add to the slack.
  task check_filter(string part, int handle, longint slack = 0);
    longint seen;
    longint expected;
    string  line = "";
    for (int id = 0; id < 6; id++) begin
      read_counter64(REG_FILTER_COUNTERS + 20'(handle) * 20'h40 + 20'(id) * 20'h8, seen);
      expected = env.model.stream.filter_cnt[handle][id];
      line     = {line, $sformatf(" %s %0d", filter_names[id], seen)};
      if (seen > expected + slack || seen < expected - slack) begin
        env.report.error($sformatf(
                         "%s: filter %0d counter %s reads %0d, expected %0d",
                         part,
                         handle,
                         filter_names[id],
                         seen,
                         expected
                         ));
      end
    end
    $display("NOTE %s: filter %0d%s", part, handle, line);
  endtask

  task check_function(string part, int r);
    longint seen;
    string  line = "";
    for (int id = 0; id < 8; id++) begin
      read_counter64(REG_FRER_COUNTERS + 20'(r) * 20'h40 + 20'(id) * 20'h8, seen);
      line = {line, $sformatf(" %s %0d", rcvy_names[id], seen)};
      if (seen != env.model.stream.frer.stat[r][id]) begin
        env.report.error($sformatf(
                         "%s: recovery function %0d counter %s reads %0d, expected %0d",
                         part,
                         r,
                         rcvy_names[id],
                         seen,
                         env.model.stream.frer.stat[r][id]
                         ));
      end
    end
    $display("NOTE %s: function %0d%s", part, r, line);
  endtask

  // RECOV_SEQ and TAKE_ANY read back against the model
  task check_recovery_state(string part, int r);
    bit [31:0] word;
    bit        take_any = env.model.stream.frer.take_any[r];
    bit [15:0] recov_seq = env.model.stream.frer.recov_seq[r];
    env.read_reg(REG_RECOVERY + 20'(r) * 20'h10 + 20'hC, word);
    if (word[16] != take_any || (!take_any && word[15:0] != recov_seq)) begin
      env.report.error($sformatf(
                       "%s: recovery function %0d reads RECOV_SEQ %0d TAKE_ANY %0b, expected %0d %0b",
                       part,
                       r,
                       word[15:0],
                       word[16],
                       recov_seq,
                       take_any
                       ));
    end
  endtask

  // Frames that one gate may have dropped as closed or as realigning can be
  // told apart only by the counters. The drop counters of the model follow
  // the switch within the number of such frames, and the check fails beyond.
  task settle_gate_drops(int port);
    int     either = 0;
    int     only_realign = 0;
    longint closed;
    longint realign;
    longint moved;
    foreach (env.sb.frames[id]) begin
      sdr_tb_frame frame = env.sb.frames[id];
      bit          has_closed = 1'b0;
      bit          has_realign = 1'b0;
      if (frame.src_port != port || frame.delivered != '0) continue;
      foreach (frame.outcomes[i]) begin
        has_closed |= frame.outcomes[i].drop == SDR_DROP_GATE_CLOSED;
        has_realign |= frame.outcomes[i].drop == SDR_DROP_GATE_REALIGN;
      end
      if (has_closed && has_realign) either++;
      else if (chosen(frame) != null && chosen(frame).drop == SDR_DROP_GATE_REALIGN) only_realign++;
    end
    env.read_counter(port, TB_CNT_DROP + int'(SDR_DROP_GATE_REALIGN), realign);
    env.read_counter(port, TB_CNT_DROP + int'(SDR_DROP_GATE_CLOSED), closed);

    // the model's first choice is the closed gate, so realign drops move over
    moved = realign - only_realign;
    if (moved < 0) moved = 0;
    if (moved > either) moved = either;
    $display("NOTE settle: port %0d counts %0d closed and %0d realigning, %0d frames may be either",
             port, closed, realign, either);
    env.model.cnt[port][TB_CNT_DROP+int'(SDR_DROP_GATE_CLOSED)] -= moved;
    env.model.cnt[port][TB_CNT_DROP+int'(SDR_DROP_GATE_REALIGN)] += moved;
  endtask

endclass
