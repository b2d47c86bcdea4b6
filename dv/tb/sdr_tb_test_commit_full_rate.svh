// =============================================================================
// sdr_tb_test_commit_full_rate.svh : full commit of every unit at line rate
// =============================================================================

class sdr_tb_test_commit_full_rate extends sdr_tb_commit_rate_test;

  localparam int ENTRIES = 64;
  localparam int FILTERS = 32;
  localparam int METERS = ENTRIES - FILTERS;
  localparam int MAPS = 22;
  localparam int GENERATORS = 21;
  localparam int FUNCTIONS = ENTRIES - MAPS - GENERATORS;
  localparam int PORT_ENTRIES = 8;
  localparam int FIRST_GATE = 200;
  localparam int STREAM_GATES = 16;
  localparam int SMALL_COMMITS = 14;
  localparam int FIRST_HANDLE = 300;

  int sid_used[$];

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // ===========================================================================
  // Staged tables
  // ===========================================================================

  task stage_identification(int count);
    for (int i = 0; i < count; i++) begin
      bit [47:0] mac;
      int        index;
      do begin
        mac   = {8'h02, 8'hB7, 32'($urandom)};
        index = sdr_tb_stream_host::set_index(mac, 12'd1, 1'b0, $urandom_range(3, 0));
      end while (listed(
          index, sid_used
      ));
      sid_used.push_back(index);
      sdr_tb_stream_host::sid_stage(env, index, 1'b1, mac, 12'd1, 1'b0, $urandom_range(511, 0));
    end
  endtask

  task stage_filter(int index);
    filter(FIRST_HANDLE + index, $urandom_range(1522, 60), 1'b0, FIRST_GATE + index % STREAM_GATES,
           index % METERS);
  endtask

  task stage_meter(int index);
    meter(index, $urandom_range(100_000, 1), $urandom_range(100_000, 0), $urandom_range(
          20_000, 2_000), $urandom_range(20_000, 2_000));
  endtask

  task stage_map(int index);
    sdr_frer_tb_pkg::frer_map_t map = '{default: 0};
    map.gen_en     = 1'b1;
    map.gen        = index % GENERATORS;
    map.rcvy_en    = 1'b1;
    map.rcvy       = index % FUNCTIONS;
    map.split_en   = $urandom_range(1, 0);
    map.split_mask = SDR_MAX_PORTS'($urandom) & TB_ALL_PORTS;
    frer_map(FIRST_HANDLE + index, map);
  endtask

  task stage_generator(int index);
    frer_entry(int'(SDR_TBL_SEQGEN), index, sdr_frer_tb_pkg::encode_gen(16'($urandom)));
  endtask

  task stage_function(int index);
    recovery(index, vector($urandom_range(32, 1)));
  endtask

  // ===========================================================================
  // Admin banks
  // ===========================================================================

  // Class 0, which every frame takes, is open in every entry.
  task port_gate_bank(int port);
    sdr_tb_gate_list        list = new();
    bit              [19:0] regs = REG_PORT_GATES + 20'(port) * 20'h4000;
    list.enable = 1'b1;
    for (int i = 0; i < PORT_ENTRIES; i++) begin
      list.add({7'($urandom), 1'b1}, $urandom_range(5_000, 1_000));
      list.cycle_time += list.interval[i];
    end
    env.gm.host_from[port].push_back(env.cycle);
    for (int i = 0; i < PORT_ENTRIES; i++) begin
      env.write_reg(regs + 20'h1000 + 20'(i) * 20'h8 + 20'h4, 32'(list.interval[i]));
      env.write_reg(regs + 20'h1000 + 20'(i) * 20'h8, {24'h0, list.gates[i]});
    end
    env.write_reg(regs + 'h004, 32'(PORT_ENTRIES));
    env.write_reg(regs + 'h008, 32'(list.cycle_time));
    env.write_reg(regs + 'h00C, 32'd0);
    env.write_reg(regs + 'h010, 32'd0);
    env.write_reg(regs + 'h014, 32'd0);
    env.write_reg(regs + 'h018, 32'd0);
    env.write_reg(regs + 'h01C, 32'd0);
    env.write_reg(regs + 'h020, 32'd0);
    env.write_reg(regs + 'h000, {16'h0, list.idle_gates, 8'h1});
    env.gm.host_to[port].push_back(env.cycle + 16);
    env.gm.admin[port] = list.copy();
    env.gm.bank_written(port);
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  task stage_full();
    stage_spare_fdb(ENTRIES);
    stage_identification(ENTRIES);
    for (int i = 0; i < FILTERS; i++) stage_filter(i);
    for (int i = 0; i < METERS; i++) stage_meter(i);
    for (int i = 0; i < MAPS; i++) stage_map(i);
    for (int i = 0; i < GENERATORS; i++) stage_generator(i);
    for (int i = 0; i < FUNCTIONS; i++) stage_function(i);
    for (int p = 0; p < TB_NMAC; p++) port_gate_bank(p);
    for (int g = 0; g < STREAM_GATES; g++) stream_gate_bank(FIRST_GATE + g);
    for (int p = 0; p < TB_NMAC; p++) env.set_preempt_map(p, 8'hFE);
  endtask

  task stage_one(int kind, int index, output string label);
    case (kind)
      0: begin
        stage_spare_fdb(1);
        label = "one FDB entry";
      end
      1: begin
        stage_identification(1);
        label = "one stream identification entry";
      end
      2: begin
        stage_filter(index);
        label = "one stream filter";
      end
      3: begin
        stage_meter(index);
        label = "one meter";
      end
      4: begin
        stage_map(index);
        label = "one FRER map entry";
      end
      5: begin
        stage_generator(index);
        label = "one sequence generator";
      end
      default: begin
        stage_function(index);
        label = "one recovery function";
      end
    endcase
  endtask

  virtual task body();
    env.watchdog = 100_000;
    env.learn_stations();
    stage_full();

    start_traffic();
    env.wait_cycles(LEAD_CYCLES);
    timed_commit("full staging FIFOs, gate banks and class maps");

    for (int i = 0; i < SMALL_COMMITS; i++) begin
      string label;
      stage_one(i % 7, i / 7, label);
      timed_commit(label);
    end
    stop_traffic();

    env.wait_drain();
    foreach (spare_fdb[i]) env.check_fdb(spare_fdb[i]);
    for (int p = 0; p < TB_NMAC; p++) begin
      env.check_reg(env.port_reg(p, TB_PORT_PREEMPT_OPER), 32'hFE, '1, "PREEMPT_MAP_OPER");
    end
  endtask

endclass
