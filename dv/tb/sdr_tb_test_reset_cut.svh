// =============================================================================
// sdr_tb_test_reset_cut.svh : core reset across held and stalled frames
// =============================================================================

class sdr_tb_test_reset_cut extends sdr_tb_test;

  localparam int EXP = 0;
  localparam int PRE = 1;
  localparam int CUT_LENGTH = 1500;
  localparam int CUT_BEAT = 12;
  localparam int WAIT_LIMIT = 20_000;
  localparam bit [7:0] TAG_PRE = 8'h5C;
  localparam bit [7:0] TAG_EXP = 8'h5E;

  int tx_port;
  int cut_pre_port;
  int cut_exp_port;
  int pre_source;
  int exp_source;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // From byte 24 on, every beat boundary starts what would read as a
  // broadcast from the unicast source 02:tag:FF:FF:FF:FF, so a remainder taken
  // as a frame would flood and learn.
  function void plant(sdr_tb_frame frame, bit [7:0] tag);
    for (int i = 24; i < frame.len(); i++) begin
      case (i % 8)
        6:       frame.data[i] = 8'h02;
        7:       frame.data[i] = tag;
        default: frame.data[i] = 8'hFF;
      endcase
    end
  endfunction

  function bit [47:0] garbage_source(bit [7:0] tag);
    return {8'h02, tag, 32'hFFFF_FFFF};
  endfunction

  function bit any_rx_ready();
    return (env.vif.rx_exp_ready_seen[TB_NMAC-1:0] | env.vif.rx_pre_ready_seen[TB_NMAC-1:0]) != '0 ||
        env.vif.cpu_rx_ready_seen;
  endfunction

  task expect_unlearned(bit [47:0] mac);
    sdr_fdb_entry_t seen;
    int             set = int'(sdr_fdb_hash(mac, 12'd1));
    for (int w = 0; w < 4; w++) begin
      env.fdb_read(set * 4 + w, seen);
      if (seen.valid && seen.mac == mac) begin
        env.report.error($sformatf(
                         "source %012h of a discarded remainder was learned in way %0d (mask %0h)",
                         mac,
                         w,
                         seen.mask
                         ));
      end
    end
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  virtual task body();
    sdr_tb_frame          pre_frame;
    sdr_tb_frame          cut_pre;
    sdr_tb_frame          cut_exp;
    sdr_tb_frame          later        [$];
    sdr_tb_axil_op        probe;
    bit                   flag;
    bit                   ready_during;
    bit            [31:0] data;
    longint               value;
    int                   others       [$];

    // ports: the stalled transmitter, two receivers to cut, and two sources
    tx_port = $urandom_range(TB_NMAC - 1, 0);
    if (TB_NMAC > 4) while (TB_CFG.port_10g[tx_port]) tx_port = $urandom_range(TB_NMAC - 1, 0);
    for (int p = 0; p < TB_NMAC; p++) if (p != tx_port && !TB_CFG.port_10g[p]) others.push_back(p);
    if (others.size() < 2) begin
      others.delete();
      for (int p = 0; p < TB_NMAC; p++) if (p != tx_port) others.push_back(p);
    end
    others.shuffle();
    cut_pre_port = others[0];
    cut_exp_port = others[1];
    exp_source   = TB_CPU;
    pre_source   = -1;
    for (int p = TB_NMAC - 1; p >= 0; p--) begin
      if (pre_source < 0 && p != tx_port && p != cut_pre_port && p != cut_exp_port) pre_source = p;
    end

    env.learn_stations();
    env.set_max_frame_len(1600);
    env.write_reg(TB_REG_ERR_STATUS, 32'h7F);

    // classes 0 to 3 preemptable on the transmit port
    env.set_preempt_map(tx_port, 8'h0F);
    env.tx[tx_port].pmac = 1'b1;
    env.commit();

    // a preemptable frame starts, an express frame preempts it, and the MAC
    // then holds both sides
    pre_frame = env.make(pre_source, env.station[tx_port], CUT_LENGTH, 1, 1'b1);
    env.send(pre_frame);
    for (int i = 0; i < WAIT_LIMIT; i++) begin
      flag = env.tx[tx_port].open[PRE] && env.tx[tx_port].fragment_bytes >= 64;
      if (flag) break;
      env.wait_cycles(1);
    end
    if (!flag) env.report.fail("the preemptable frame did not start on the transmit port");
    env.send(env.make(exp_source, env.station[tx_port], 64, 6, 1'b1));
    for (int i = 0; i < WAIT_LIMIT; i++) begin
      flag = env.tx[tx_port].pre_stopped;
      if (flag) break;
      env.wait_cycles(1);
    end
    if (!flag) env.report.fail("the express frame did not preempt the preemptable one");
    env.tx[tx_port].blocked = 1'b1;

    // two receive frames held in mid-reception by their MACs
    cut_pre = env.make(cut_pre_port, env.station[tx_port], CUT_LENGTH, 2, 1'b1, 12'd1, 1'b1);
    cut_exp = env.make(cut_exp_port, env.station[tx_port], CUT_LENGTH, 5, 1'b1);
    plant(cut_pre, TAG_PRE);
    plant(cut_exp, TAG_EXP);
    env.send(cut_pre);
    env.send(cut_exp);
    for (int i = 0; i < WAIT_LIMIT; i++) begin
      flag = env.rx[cut_pre_port].next_beat[PRE] >= CUT_BEAT &&
          env.rx[cut_exp_port].next_beat[EXP] >= CUT_BEAT && env.rx[cut_pre_port].current[PRE] == cut_pre &&
          env.rx[cut_exp_port].current[EXP] == cut_exp;
      if (flag) break;
      env.wait_cycles(1);
    end
    if (!flag) env.report.fail("the receive frames did not reach mid-reception");
    if (!env.tx[tx_port].open[PRE] || env.tx[tx_port].fragment_open) begin
      env.report.fail("the preemptable transmit frame is not stalled in mid-frame");
    end

    // core reset
    @(negedge env.vif.clk);
    env.vif.rst_core_n = 1'b0;
    env.wait_cycles(TB_RESET_ENTRY_EDGES);
    env.core_cut();
    env.core_down = 1'b1;
    env.tx[tx_port].blocked = 1'b0;
    env.wait_cycles($urandom_range(24, 4));
    env.vif.rst_core_n = 1'b1;
    env.core_up();

    // later frames on both cut contexts queue behind the remainders
    for (int i = 0; i < 3; i++) begin
      sdr_tb_frame frame;
      frame = env.make(cut_pre_port, env.station[pre_source], pick_length(60, 600), 1, 1'b1, 12'd1,
                       1'b1);
      later.push_back(frame);
      env.send(frame);
      frame = env.make(cut_exp_port, env.station[pre_source], pick_length(60, 600), 6, 1'b1);
      later.push_back(frame);
      env.send(frame);
    end

    // A write presented in the first cycle after the domain leaves reset,
    // which is 3 rising edges after the pin.
    repeat (3) @(posedge env.vif.clk);
    #1;
    probe       = new();
    probe.write = 1'b1;
    probe.addr  = TB_REG_MAX_FRAME_LEN;
    probe.data  = 32'd100;
    probe.strb  = 4'hF;
    env.host.queue.push_back(probe);
    ready_during = 1'b0;
    while (!probe.done) begin
      @(negedge env.vif.clk);
      ready_during |= any_rx_ready();
    end
    env.report.figure("reset_cut_probe_refused", real'(probe.resp == SDR_RESP_SLVERR));
    if (!ready_during && probe.resp != SDR_RESP_SLVERR) begin
      env.report.error($sformatf(
                       "write of MAX_FRAME_LEN in the first cycle after a core reset returned %0d, expected SLVERR",
                       probe.resp
                       ));
    end

    // A read as soon as the receive ports are ready sees reset values, since
    // tready rises only with READY.
    for (int i = 0; i < 8000 && !any_rx_ready(); i++) env.wait_cycles(1);
    if (!any_rx_ready()) env.report.fail("receive tready stayed low after the core reset");
    if (probe.resp == SDR_RESP_SLVERR) begin
      env.check_reg(TB_REG_MAX_FRAME_LEN, 32'd1522, '1,
                    "MAX_FRAME_LEN in the first cycle with READY");
      env.wait_ready();
      env.check_reg(TB_REG_ERR_STATUS, 32'h08, '1, "ERR_STATUS after a write before READY");
    end else begin
      env.check_reg(TB_REG_MAX_FRAME_LEN, 32'd100, '1, "MAX_FRAME_LEN after an accepted write");
      env.wait_ready();
      env.write_reg(TB_REG_MAX_FRAME_LEN, 32'd1522);
    end
    env.check_reg(TB_REG_COMMIT_STATUS, 32'h0, 32'h3,
                  "COMMIT_STATUS after a core reset with no commit");
    env.check_reg(TB_REG_CONFIG_VERSION, 32'd0, '1, "CONFIG_VERSION after a core reset");
    env.read_counter(tx_port, TB_CNT_RX_FRAMES, value);
    if (value != 0) begin
      env.report.error($sformatf(
                       "RX_FRAMES of port %0d reads %0d after a core reset", tx_port, value));
    end
    env.write_reg(TB_REG_ERR_STATUS, 32'h7F);

    // the remainders end and are counted once as cut
    for (int i = 0; i < WAIT_LIMIT; i++) begin
      flag = env.rx[cut_pre_port].current[PRE] != cut_pre && env.rx[cut_exp_port].current[EXP] != cut_exp;
      if (flag) break;
      env.wait_cycles(1);
    end
    if (!flag) env.report.fail("the remainders of the cut frames were not taken");
    if (!cut_pre.reset_cut || !cut_exp.reset_cut)
      env.report.error("a held frame was not marked as cut");
    env.wait_drain();
    foreach (later[i]) begin
      if (later[i].delivered == '0)
        env.report.error($sformatf("%s was not delivered", later[i].describe()));
    end
    env.read_counter(cut_pre_port, TB_CNT_DROP + int'(SDR_DROP_CUT), value);
    if (value != 1) begin
      env.report.error($sformatf("DROP_CUT of port %0d reads %0d, expected 1", cut_pre_port, value
                       ));
    end
    env.read_counter(cut_exp_port, TB_CNT_DROP + int'(SDR_DROP_CUT), value);
    if (value != 1) begin
      env.report.error($sformatf("DROP_CUT of port %0d reads %0d, expected 1", cut_exp_port, value
                       ));
    end
    expect_unlearned(garbage_source(TAG_PRE));
    expect_unlearned(garbage_source(TAG_EXP));

    // the transmit port starts both sides afresh once the map is back
    env.learn_stations();
    env.set_preempt_map(tx_port, 8'h0F);
    env.commit();
    later.delete();
    for (int i = 0; i < 4; i++) begin
      sdr_tb_frame frame;
      frame = env.make(pre_source, env.station[tx_port], pick_length(200, 1500), i % 4, 1'b1);
      later.push_back(frame);
      env.send(frame);
      frame = env.make(exp_source, env.station[tx_port], pick_length(60, 300), 7, 1'b1);
      later.push_back(frame);
      env.send(frame);
      frame =
          env.make(cut_pre_port, env.station[tx_port], pick_length(60, 600), 3, 1'b1, 12'd1, 1'b1);
      later.push_back(frame);
      env.send(frame);
    end
    env.wait_drain();
    foreach (later[i]) begin
      if (!later[i].delivered[tx_port]) begin
        env.report.error($sformatf("%s did not reach port %0d", later[i].describe(), tx_port));
      end
    end
    expect_unlearned(garbage_source(TAG_PRE));
    expect_unlearned(garbage_source(TAG_EXP));
  endtask

endclass
