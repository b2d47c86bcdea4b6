// =============================================================================
// sdr_tb_env.svh : testbench environment and shared test steps
// =============================================================================

class sdr_tb_env;

  localparam int NP = TB_NPORTS;

  sdr_tb_vif               vif;
  sdr_tb_report            report;
  sdr_tb_model             model;
  sdr_tb_scoreboard        sb;
  sdr_tb_gate_model        gm;
  sdr_tb_host              host;
  sdr_tb_rx_port           rx          [NP];
  sdr_tb_tx_port           tx          [NP];
  sdr_tb_cover             cover_points;

  longint                  cycle;
  longint                  now_ps;
  longint                  watchdog;
  bit               [47:0] station     [NP];
  int                      core_resets;
  bit                      core_down;
  bit                      host_down;

  function new(sdr_tb_vif vif, sdr_tb_report report);
    this.vif    = vif;
    this.report = report;
    model       = new(report);
    sb          = new(report, model);
    gm          = new(report, sb);
    host        = new(vif, report);
    cover_points = new();
    for (int p = 0; p < NP; p++) begin
      rx[p]      = new(vif, report, sb, p);
      tx[p]      = new(vif, report, sb, p);
      tx[p].gm   = gm;
      station[p] = {8'h02, 8'($urandom), 8'($urandom), 8'($urandom), 8'(p), 8'h01};
    end
    watchdog = 200_000;
  endfunction

  // ===========================================================================
  // Clocking
  // ===========================================================================

  // The pins fall just after time 0, so the asynchronous resets see an edge
  // before the first clock edge, as a power-on reset would.
  task start();
    vif.rst_core_n    = 1'b1;
    vif.rst_host_n    = 1'b1;
    #1;
    vif.rst_core_n    = 1'b0;
    vif.rst_host_n    = 1'b0;
    vif.rx_exp        = '0;
    vif.rx_pre        = '0;
    vif.tx_exp_tready = '0;
    vif.tx_pre_tready = '0;
    vif.pmac_active   = '0;
    vif.cpu_rx        = '0;
    vif.cpu_tx_tready = 1'b0;
    vif.axil_req      = '0;
    fork
      forever begin
        @(negedge vif.clk);
        step();
      end
    join_none
  endtask

  function void step();
    cycle++;
    now_ps       = longint'(real'(cycle) * TB_MONO_PS);
    report.cycle = cycle;
    if (cycle > watchdog) report.fail($sformatf("watchdog expired after %0d cycles", watchdog));

    // nothing may pass a port whose logic is in reset
    if (core_down && (vif.rx_exp_fire != 0 || vif.rx_pre_fire != 0 || vif.cpu_rx_fire ||
                                 vif.tx_exp_fire != 0 || vif.tx_pre_fire != 0 || vif.cpu_tx_fire)) begin
      report.fail("a MAC or CPU port transferred a beat while the core domain was in reset");
    end
    if (host_down && (vif.aw_fire || vif.w_fire || vif.ar_fire || vif.b_fire || vif.r_fire)) begin
      report.fail("the AXI4-Lite port transferred while the host domain was in reset");
    end

    sample_ports();
    host.step(cycle);
    gm.step(cycle, vif.hold_req);
    for (int p = 0; p < NP; p++) begin
      rx[p].step(cycle, now_ps);
      tx[p].step(cycle, now_ps);
    end
  endfunction

  // the receive beats are still driven here, before the port models step
  function void sample_ports();
    for (int p = 0; p < NP - 1; p++) begin
      if (vif.rx_exp_fire[p]) begin
        cover_points.rx_beat(p, 0, vif.rx_exp[p].tdata, vif.rx_exp[p].tkeep, vif.rx_exp[p].tlast,
                             vif.rx_exp[p].tuser.sof, vif.rx_exp[p].tuser.err);
      end
      if (vif.rx_pre_fire[p]) begin
        cover_points.rx_beat(p, 1, vif.rx_pre[p].tdata, vif.rx_pre[p].tkeep, vif.rx_pre[p].tlast,
                             vif.rx_pre[p].tuser.sof, vif.rx_pre[p].tuser.err);
      end
    end
    if (vif.cpu_rx_fire) begin
      cover_points.rx_beat(TB_CPU, 0, vif.cpu_rx.tdata, vif.cpu_rx.tkeep, vif.cpu_rx.tlast,
                           vif.cpu_rx.tuser.sof, vif.cpu_rx.tuser.err);
    end
    cover_points.tx_ends(vif);
    cover_points.fdb_poll(cycle, model, core_resets);
  endfunction

  task wait_cycles(int count);
    repeat (count) @(negedge vif.clk);
  endtask

  // ===========================================================================
  // Resets
  // ===========================================================================

  // A domain enters reset up to 4 edges after its pin falls, so transfers in
  // that window are legal and complete normally. Frames are written off and
  // the pins are checked only once the window has passed.
  task reset_all();
    @(negedge vif.clk);
    vif.rst_core_n = 1'b0;
    vif.rst_host_n = 1'b0;
    wait_cycles(TB_RESET_ENTRY_EDGES);
    core_cut();
    host.host_reset();
    model.reset_host();
    core_down = 1'b1;
    host_down = 1'b1;
    wait_cycles(20);
    vif.rst_core_n = 1'b1;
    vif.rst_host_n = 1'b1;
    core_up();
    host_down = 1'b0;
    wait_ready();
  endtask

  function void core_cut();
    for (int p = 0; p < NP; p++) tx[p].core_reset();
    sb.core_reset();
    core_resets++;
  endfunction

  function void core_up();
    core_down = 1'b0;
    for (int p = 0; p < NP; p++) rx[p].core_reset();
    sb.time_known      = 1'b1;
    // the times hold 0 until the eighth edge after the pin rises (9.1)
    // The pin rises at a falling edge, where this task can run before step()
    // counts the cycle, so the cycle is taken from the simulation time.
    sb.time_zero_cycle = longint'($time / TB_PERIOD_PS) + 7;
    gm.reset_core(sb.time_zero_cycle);
  endfunction

  task core_reset(int cycles);
    @(negedge vif.clk);
    cover_points.reset_during_commit(1'b1, model.commit_open);
    vif.rst_core_n = 1'b0;
    wait_cycles(TB_RESET_ENTRY_EDGES);
    core_cut();
    core_down = 1'b1;
    wait_cycles(cycles);
    vif.rst_core_n = 1'b1;
    core_up();
  endtask

  task host_reset(int cycles);
    @(negedge vif.clk);
    cover_points.reset_during_commit(1'b0, model.commit_open);
    vif.rst_host_n = 1'b0;
    wait_cycles(TB_RESET_ENTRY_EDGES);
    host.host_reset();
    model.reset_host();
    host_down = 1'b1;
    wait_cycles(cycles);
    vif.rst_host_n = 1'b1;
    host_down = 1'b0;
  endtask

  task wait_ready(int limit = 50_000);
    bit [31:0] status;
    bit [ 1:0] resp;
    for (int i = 0; i < limit; i += 16) begin
      host.read(TB_REG_STATUS, status, resp);
      if (resp != SDR_RESP_OKAY) report.fail("STATUS read returned an error response");
      if (status[0]) return;
      wait_cycles(16);
    end
    report.fail("STATUS.ready did not rise after reset");
  endtask

  // ===========================================================================
  // Register access
  // ===========================================================================

  task write_reg(bit [19:0] addr, bit [31:0] data);
    bit [1:0] resp;
    host.write(addr, data, resp);
    if (resp != SDR_RESP_OKAY) begin
      report.fail($sformatf("write of 0x%08h to 0x%05h returned response %0d", data, addr, resp));
    end
  endtask

  task read_reg(bit [19:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    host.read(addr, data, resp);
    if (resp != SDR_RESP_OKAY) begin
      report.fail($sformatf("read of 0x%05h returned response %0d", addr, resp));
    end
  endtask

  task expect_write(bit [19:0] addr, bit [31:0] data, bit [1:0] expected, bit [3:0] strb = 4'hF);
    bit [1:0] resp;
    host.write(addr, data, resp, strb);
    if (resp != expected) begin
      report.error($sformatf(
                   "write to 0x%05h (strobe %h) returned response %0d, expected %0d",
                   addr,
                   strb,
                   resp,
                   expected
                   ));
    end
  endtask

  task expect_read(bit [19:0] addr, bit [1:0] expected, output bit [31:0] data);
    bit [1:0] resp;
    host.read(addr, data, resp);
    if (resp != expected) begin
      report.error($sformatf(
                   "read of 0x%05h returned response %0d, expected %0d", addr, resp, expected));
    end
  endtask

  task check_reg(bit [19:0] addr, bit [31:0] expected, bit [31:0] mask = '1, string name = "");
    bit [31:0] data;
    bit [ 1:0] resp;
    host.read(addr, data, resp);
    if (resp != SDR_RESP_OKAY) begin
      report.error($sformatf("register %s at 0x%05h returned response %0d", name, addr, resp));
    end else if ((data & mask) != (expected & mask)) begin
      report.error($sformatf(
                   "register %s at 0x%05h reads 0x%08h, expected 0x%08h (mask %08h)",
                   name,
                   addr,
                   data,
                   expected,
                   mask
                   ));
    end
  endtask

  task read_counter(int port, int id, output longint value);
    bit [31:0] low;
    bit [31:0] high;
    read_reg(TB_REG_COUNTERS + 20'(port) * 20'h100 + 20'(id) * 20'h8, low);
    read_reg(TB_REG_COUNTERS + 20'(port) * 20'h100 + 20'(id) * 20'h8 + 20'h4, high);
    value = {high, low};
  endtask

  // ===========================================================================
  // Configuration
  // ===========================================================================

  function bit [19:0] port_reg(int port, int offset);
    return TB_REG_PORTS + 20'(port) * 20'h40 + 20'(offset);
  endfunction

  task set_port_ctrl(int port, bit [11:0] pvid, bit [2:0] pcp, bit learn, bit strip);
    write_reg(port_reg(port, TB_PORT_CTRL), {14'h0, strip, learn, 1'b0, pcp, pvid});
    model.pvid[port]       = pvid;
    model.def_pcp[port]    = pcp;
    model.learn_en[port]   = learn;
    model.vlan_strip[port] = strip;
  endtask

  task set_ingress_limit(int port, int cells);
    write_reg(port_reg(port, TB_PORT_INGRESS_LIMIT), 32'(cells));
    model.ingress_limit[port] = cells;
  endtask

  task set_egress_limit(int port, int cells);
    write_reg(port_reg(port, TB_PORT_EGRESS_LIMIT), 32'(cells));
    model.egress_limit[port] = cells;
  endtask

  task set_class_limit(int port, int cls, int cells);
    write_reg(port_reg(port, TB_PORT_CLASS_LIMIT + 4 * cls), 32'(cells));
    model.class_limit[port][cls] = cells;
  endtask

  task set_preempt_map(int port, bit [7:0] map);
    write_reg(port_reg(port, TB_PORT_PREEMPT_MAP), 32'(map));
    model.preempt_staged[port] = map;
  endtask

  task set_max_frame_len(int bytes);
    write_reg(TB_REG_MAX_FRAME_LEN, 32'(bytes));
    model.max_frame_len = bytes > SDR_MAX_FRAME ? SDR_MAX_FRAME : bytes;
  endtask

  task set_pool_limit(int cells);
    write_reg(TB_REG_POOL_LIMIT, 32'(cells));
    model.pool_limit = cells;
  endtask

  task set_aging_period(int cycles);
    write_reg(TB_REG_AGING_PERIOD, 32'(cycles));
    model.aging_period = cycles;
  endtask

  task set_pcp_class(bit [2:0] map[8]);
    bit [31:0] word = '0;
    for (int c = 0; c < 8; c++) word[3*c+:3] = map[c];
    write_reg(TB_REG_PCP_CLASS, word);
    model.pcp_class = map;
  endtask

  // ===========================================================================
  // Forwarding table and commits
  // ===========================================================================

  function int fdb_index(bit [47:0] mac, bit [11:0] vid, int way);
    return int'(sdr_fdb_hash(mac, vid)) * 4 + way;
  endfunction

  task fdb_stage(int index, sdr_fdb_entry_t entry);
    bit [127:0] data = 128'(entry);
    write_reg(TB_REG_FDB + 20'(index) * 20'h10 + 20'h4, data[63:32]);
    write_reg(TB_REG_FDB + 20'(index) * 20'h10 + 20'h8, data[95:64]);
    write_reg(TB_REG_FDB + 20'(index) * 20'h10 + 20'hC, data[127:96]);
    write_reg(TB_REG_FDB + 20'(index) * 20'h10, data[31:0]);
    model.stage(index, entry);
  endtask

  task fdb_read(int index, output sdr_fdb_entry_t entry);
    bit [ 31:0] word;
    bit [127:0] data;
    for (int w = 0; w < 3; w++) begin
      read_reg(TB_REG_FDB + 20'(index) * 20'h10 + 20'(4 * w), word);
      data[32*w+:32] = word;
    end
    entry = sdr_fdb_entry_t'(data[74:0]);
  endtask

  // compares valid entries without the age field, which depends on the sweep phase
  task check_fdb(int index);
    sdr_fdb_entry_t seen;
    sdr_fdb_entry_t want;
    if (index < 0) begin
      report.error("FDB check of a key the model does not hold");
      return;
    end
    fdb_read(index, seen);
    want = model.fdb[index];
    if (seen.valid != want.valid ||
        (want.valid && {seen.is_static, seen.vid, seen.mac, seen.mask} !=
                       {want.is_static, want.vid, want.mac, want.mask})) begin
      report.error($sformatf("FDB entry %0d reads %0h, expected %0h", index, seen, want));
    end
  endtask

  task check_set(bit [47:0] mac, bit [11:0] vid = 12'd1);
    int set = int'(sdr_fdb_hash(mac, vid));
    for (int w = 0; w < 4; w++) check_fdb(set * 4 + w);
  endtask

  task commit_request();
    cover_points.commit(sb.pending());
    write_reg(TB_REG_COMMIT_CTRL, 32'h1);
    sb.commit_request(cycle);
  endtask

  task commit_wait(int limit = 20_000);
    bit [31:0] status;
    for (int i = 0; i < limit; i++) begin
      read_reg(TB_REG_COMMIT_STATUS, status);
      if (status[0]) begin
        bit [31:0] irq;
        read_reg(TB_REG_IRQ_STATUS, irq);
        if (!irq[0]) report.error("IRQ_STATUS.COMMIT_DONE is clear after a commit completed");
        write_reg(TB_REG_IRQ_STATUS, 32'h1);
        write_reg(TB_REG_COMMIT_STATUS, 32'h1);
        model.commit_done();
        return;
      end
    end
    report.fail("commit did not complete");
  endtask

  task commit();
    commit_request();
    commit_wait();
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================

  function sdr_tb_frame make(int src, bit [47:0] da, int length, int pcp = 0, bit has_tag = 1'b0,
                             bit [11:0] vid = 12'd1, bit preemptable = 1'b0);
    sdr_tb_frame frame = new();
    bit [15:0] etype;
    case ($urandom_range(
        2, 0
    ))
      0:       etype = 16'h0800;
      1:       etype = 16'h86DD;
      default: etype = 16'h88B5;
    endcase
    frame.src_port = src;
    frame.src_pre  = preemptable && src != TB_CPU;
    frame.fill(da, station[src], length, has_tag, vid, 3'(pcp), etype);
    return frame;
  endfunction

  function sdr_tb_frame make_from(int src, bit [47:0] sa, bit [47:0] da, int length);
    sdr_tb_frame frame = new();
    frame.src_port = src;
    frame.fill(da, sa, length, 1'b0, 12'd1, 3'd0, 16'h0800);
    return frame;
  endfunction

  function void send(sdr_tb_frame frame);
    rx[frame.src_port].send(frame);
  endfunction

  // one broadcast from every station, then a wait until all copies are out
  task learn_stations();
    for (int p = 0; p < NP; p++) send(make(p, 48'hFFFF_FFFF_FFFF, 64));
    wait_drain();
  endtask

  function bit traffic_idle();
    for (int p = 0; p < NP; p++) begin
      if (!rx[p].idle() || !tx[p].idle()) return 1'b0;
    end
    return sb.pending() == 0;
  endfunction

  // The limit counts from the time every receive model has sent its last
  // frame, so long offered schedules are bounded by the watchdog alone.
  task wait_drain(int limit = 100_000);
    int quiet = 0;
    while (1) begin
      bit idle = 1'b1;
      for (int p = 0; p < NP; p++) idle &= rx[p].idle();
      if (idle) break;
      @(negedge vif.clk);
    end
    for (int i = 0; i < limit; i++) begin
      @(negedge vif.clk);
      quiet = traffic_idle() ? quiet + 1 : 0;
      if (quiet >= 300) begin
        for (int p = 0; p < NP; p++) model.preempt_changing[p] = 1'b0;
        return;
      end
    end
    for (int p = 0; p < NP; p++) begin
      if (!tx[p].idle()) $display("%s", tx[p].state_text());
    end
    report.fail($sformatf(
                "traffic did not drain: %0d frames open, first %s", sb.pending(), sb.pending_text()
                ));
  endtask

  // ===========================================================================
  // End of test
  // ===========================================================================

  task check_counters();
    int     ids   [$];
    longint value;
    longint seen  [NP] [32];
    ids = '{
        TB_CNT_RX_FRAMES,
        TB_CNT_RX_BYTES,
        TB_CNT_TX_FRAMES,
        TB_CNT_TX_BYTES,
        TB_CNT_LEARN_FAIL
    };
    for (int d = 1; d < SDR_NUM_DROPS; d++) ids.push_back(TB_CNT_DROP + d);
    for (int p = 0; p < NP; p++) begin
      foreach (ids[i]) begin
        read_counter(p, ids[i], value);
        seen[p][ids[i]] = value;
        cover_points.counter(ids[i], value);
        if (value < model.cnt[p][ids[i]] ||
            value > model.cnt[p][ids[i]] + model.cnt_either[p][ids[i]]) begin
          report.error($sformatf(
                       "counter %s of port %0d reads %0d, expected %0d",
                       counter_name(
                           ids[i]
                       ),
                       p,
                       value,
                       model.cnt[p][ids[i]]
                       ));
        end
      end
    end
    sdr_tb_stream_balance::check(report, sb, seen);
  endtask

  // Cells still allocated when the switch is idle may only be spares held by
  // receive contexts and the allocation cache.
  task check_idle_cells();
    bit [31:0] free;
    int        spare;
    spare = TB_CFG.num_ctx + TB_CFG.alloc_cache;
    read_reg(TB_REG_FREE_CELLS, free);
    if (SDR_NUM_CELLS - int'(free[13:0]) > spare) begin
      report.error($sformatf(
                   "FREE_CELLS reads %0d when idle, so %0d cells are held (at most %0d)",
                   free[13:0],
                   SDR_NUM_CELLS - int'(free[13:0]),
                   spare
                   ));
    end
  endtask

  task finish();
    wait_drain();
    sb.final_check();
    check_counters();
    check_idle_cells();
    for (int p = 0; p < NP - 1; p++) cover_points.resumed(p, tx[p].preemptions);
    report.close();
  endtask

endclass
