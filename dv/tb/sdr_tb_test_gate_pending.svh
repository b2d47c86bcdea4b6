// =============================================================================
// sdr_tb_test_gate_pending.svh : a change 1 s ahead, locked bank, cancel
// =============================================================================

class sdr_tb_test_gate_pending extends sdr_tb_test_sched;

  localparam bit [31:0] ERR_BANK_LATCHED = 32'h4;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  function sdr_tb_gate_list plain_list(int port, bit [7:0] first, longint base);
    sdr_tb_gate_list list = new();
    list.enable = 1'b1;
    list.add(first, guard_ns(port));
    list.add(8'hFF, guard_ns(port));
    list.cycle_time = 2 * guard_ns(port);
    list.set_base(base);
    return list;
  endfunction

  task expect_locked(int port, bit locked);
    bit [ 1:0] resp;
    bit [31:0] status;
    resp = locked ? SDR_RESP_SLVERR : SDR_RESP_OKAY;
    env.write_reg(TB_REG_ERR_STATUS, 32'h7F);
    write_entry(port, 1, 8'hFF, 0, 5_000, resp);
    env.expect_write(gate_reg(port, GATE_ADMIN_CYCLE_TIME), 32'(env.gm.admin[port].cycle_time),
                     resp);
    if (!locked) begin
      env.gm.admin[port].gates[1]    = 8'hFF;
      env.gm.admin[port].op[1]       = 0;
      env.gm.admin[port].interval[1] = 5_000;
      env.gm.bank_written(port);
    end
    env.read_reg(TB_REG_ERR_STATUS, status);
    if ((status & ERR_BANK_LATCHED) != (locked ? ERR_BANK_LATCHED : 32'h0)) begin
      env.report.error($sformatf("port %0d: ERR_STATUS reads %02h after writes to a%s bank", port,
                                 status, locked ? " latched" : "n unlatched"));
    end
    env.read_reg(gate_reg(port, GATE_STATUS), status);
    if (status[STATUS_PENDING] != locked) begin
      env.report.error($sformatf("port %0d: GATE_STATUS.PENDING reads %0b, expected %0b", port,
                                 status[STATUS_PENDING], locked));
    end
  endtask

  // A word 1 write refused by a latched bank, or for an interval below 32 ns,
  // leaves the shared holding register alone, so the next word 0 write to a
  // free bank still takes the interval written before them.
  task check_holding(int free_port, int latched_port);
    bit [19:0] entry = gate_reg(free_port, GATE_ADMIN_LIST) + 20'h8;
    bit [19:0] locked = gate_reg(latched_port, GATE_ADMIN_LIST);
    bit [31:0] data;
    env.expect_write(entry + 20'h4, 32'd7_000, SDR_RESP_OKAY);
    env.expect_write(locked + 20'h4, 32'd5_000, SDR_RESP_SLVERR);
    env.expect_write(locked + 20'h8 * 20'd255 + 20'h4, 32'd6_000, SDR_RESP_SLVERR);
    env.expect_write(entry + 20'h4, 32'd31, SDR_RESP_SLVERR);
    env.expect_write(entry, 32'h0000_00FF, SDR_RESP_OKAY);
    env.gm.admin[free_port].gates[1]    = 8'hFF;
    env.gm.admin[free_port].op[1]       = 0;
    env.gm.admin[free_port].interval[1] = 7_000;
    env.gm.bank_written(free_port);
    env.read_reg(entry + 20'h4, data);
    if (data != 32'd7_000) begin
      env.report.error($sformatf("port %0d: admin entry 1 holds INTERVAL %0d ns, expected 7000 ns",
                                 free_port, data));
    end
    env.read_reg(entry, data);
    if (data[9:0] != 10'h0FF) begin
      env.report.error($sformatf("port %0d: admin entry 1 word 0 reads %08h, expected 000000ff",
                                 free_port, data));
    end
  endtask

  virtual task body();
    int far_port = 0;
    int near_port = TB_NMAC - 1;
    env.watchdog = 2_000_000;
    env.learn_stations();
    start_gate_checks();
    for (int p = 0; p < TB_NPORTS; p++) begin
      offer_classes(p, peer(p), TB_CFG.port_10g[p] ? 300 : 30, 25, 60, 1000, 8'hFF);
    end

    // a list 1 s ahead; writes to its bank fail from the commit request on
    write_bank(far_port, plain_list(far_port, 8'h0F, now_sched() + 64'd1_000_000_000));
    write_bank(near_port, plain_list(near_port, 8'hF0, 0));
    env.commit_request();
    env.gm.commit_request();
    write_entry(far_port, 0, 8'h01, 0, 5_000, SDR_RESP_SLVERR);
    env.commit_wait();
    env.wait_cycles(CHANGE_TIME_CYCLES);
    begin
      bit     [31:0] low;
      bit     [31:0] high;
      longint        seen;
      env.read_reg(REG_COMMIT_TIME_LO, low);
      env.read_reg(REG_COMMIT_TIME_HI, high);
      for (int p = 0; p < TB_NMAC; p++) begin
        longint want = env.gm.commit_done(p, longint'({high, low}));
        if (want < 0) continue;
        read_change_time(p, seen);
        if (seen != want) begin
          env.report.error($sformatf("port %0d: CHANGE_TIME reads %0d ns, expected %0d ns", p,
                                     seen, want));
        end
      end
    end
    expect_locked(far_port, 1'b1);
    expect_locked(near_port, 1'b1);

    // the near list takes over, the far one stays latched until cancelled
    wait_takeover_port(near_port);
    expect_locked(near_port, 1'b0);
    expect_locked(far_port, 1'b1);
    check_holding(near_port, far_port);
    env.wait_cycles(5_000);
    cancel(far_port);
    expect_locked(far_port, 1'b0);
    cancel(far_port);

    // a new change on the cancelled port lands as usual
    write_bank(far_port, plain_list(far_port, 8'h3C, 0));
    commit_gates();
    wait_takeover();
    expect_locked(far_port, 1'b0);
    env.wait_drain();
    finish_gate_checks();
  endtask

  task wait_takeover_port(int port);
    while (now_sched() < env.gm.change_time(port) + 1_000) env.wait_cycles(64);
    env.wait_cycles(1024);
    env.gm.settle(port, now_sched());
  endtask

endclass
