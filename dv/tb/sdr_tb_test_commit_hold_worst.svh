// =============================================================================
// sdr_tb_test_commit_hold_worst.svh : full commits against minimum frames
// =============================================================================

// Every staging FIFO is filled (FRER map entries that move both recoveries of
// a mapped handle, the costliest kind) and 250 stream gate banks are latched,
// then six commits of one more gate each follow back to back, and at least
// one of them finds no free reference slot. Every port receives minimum
// frames at exactly its line rate throughout, and tready of every express
// context is checked in every cycle.
class sdr_tb_test_commit_hold_worst extends sdr_tb_stream_test;

  localparam int ENTRIES = 64;
  localparam int BULK_GATES = 250;
  localparam int BURST = 6;
  localparam int LENGTH = 60;
  localparam longint SPAN_NS = 60_000;
  localparam int LEAD_CYCLES = 1_500;
  localparam int DONE_LIMIT = 4_096;

  bit     watching;
  longint checked_cycles;
  longint stalls        [TB_NPORTS];
  longint longest       [TB_NPORTS];
  longint run           [TB_NPORTS];
  int     sid_used      [$];
  int     fdb_used      [$];
  int     done_cycles   [$];

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // ===========================================================================
  // Staged entries, for keys and handles that no frame carries
  // ===========================================================================

  function bit taken(int index, const ref int used[$]);
    foreach (used[i]) if (used[i] == index) return 1'b1;
    return 1'b0;
  endfunction

  task stage_identification();
    for (int i = 0; i < ENTRIES; i++) begin
      bit [47:0] mac;
      int        index;
      do begin
        mac   = {8'h02, 8'hB7, 32'($urandom)};
        index = sdr_tb_stream_host::set_index(mac, 12'd1, 1'b0, $urandom_range(3, 0));
      end while (taken(
          index, sid_used
      ));
      sid_used.push_back(index);
      sdr_tb_stream_host::sid_stage(env, index, 1'b1, mac, 12'd1, 1'b0, $urandom_range(255, 0));
    end
  endtask

  task stage_forwarding();
    for (int i = 0; i < ENTRIES; i++) begin
      bit             [47:0] mac;
      int                    index;
      sdr_fdb_entry_t        entry;
      do begin
        mac   = {8'h02, 8'hB8, 32'($urandom)};
        index = env.model.free_way(mac, 12'd1);
      end while (index < 0 || taken(
          index, fdb_used
      ));
      entry = '{
          valid: 1'b1,
          is_static: 1'b1,
          age: 2'd0,
          vid: 12'd1,
          mac: mac,
          mask: SDR_MAX_PORTS'($urandom) & TB_ALL_PORTS
      };
      fdb_used.push_back(index);
      env.fdb_stage(index, entry);
    end
  endtask

  task stage_meters();
    for (int i = 0; i < ENTRIES; i++) begin
      meter(i, $urandom_range(100_000, 1), 0, $urandom_range(20_000, 2_000), 0);
    end
  endtask

  // A map entry costs most when both recoveries of the old and the new
  // entry are enabled, so the measured commit remaps handles mapped before.
  task stage_maps(int first_function);
    for (int i = 0; i < ENTRIES; i++) begin
      sdr_frer_tb_pkg::frer_map_t map = '{default: 0};
      map.ind_en  = 1'b1;
      map.ind     = first_function + i;
      map.rcvy_en = 1'b1;
      map.rcvy    = first_function + 128 + i;
      frer_map(300 + i, map);
    end
  endtask

  // A gate that no filter names, so the model needs no part of it.
  task write_gate(int gate);
    bit  [19:0] regs = REG_GATE + 20'(gate) * 20'h80;
    bit  [19:0] list = REG_GATE_LIST + 20'(gate) * 20'h200;
    longint     cycle_ns = 0;
    for (int i = 0; i < 2; i++) begin
      longint interval = longint'($urandom_range(12_000, 10_000));
      cycle_ns += interval;
      env.write_reg(list + 20'(i) * 20'h8 + 20'h4, 32'(interval));
      env.write_reg(list + 20'(i) * 20'h8, 32'(i == 0));
    end
    env.write_reg(regs + 'h04, 32'd2);
    env.write_reg(regs + 'h08, 32'(cycle_ns));
    env.write_reg(regs + 'h0C, 32'd0);
    env.write_reg(regs + 'h10, 32'd0);
    env.write_reg(regs + 'h14, 32'd0);
    env.write_reg(regs + 'h18, 32'd0);
    env.write_reg(regs + 'h00, 32'h1);
  endtask

  // ===========================================================================
  // Commits and the tready watch
  // ===========================================================================

  // The figure includes the polling of COMMIT_STATUS, so it is an upper bound.
  task timed_commit();
    longint start = env.cycle;
    env.commit_request();
    env.commit_wait();
    done_cycles.push_back(int'(env.cycle - start));
  endtask

  task watch();
    while (watching) begin
      @(negedge env.vif.clk);
      checked_cycles++;
      for (int p = 0; p < TB_NPORTS; p++) begin
        bit ready = p == TB_CPU ? env.vif.cpu_rx_ready_seen : env.vif.rx_exp_ready_seen[p];
        if (ready) begin
          run[p] = 0;
          continue;
        end
        if (run[p] == 0) stalls[p]++;
        run[p]++;
        if (run[p] > longest[p]) longest[p] = run[p];
      end
    end
  endtask

  function bit traffic_running();
    for (int p = 0; p < TB_NPORTS; p++) if (!env.rx[p].idle()) return 1'b1;
    return 1'b0;
  endfunction

  // ===========================================================================
  // Test
  // ===========================================================================

  virtual task body();
    int full_fork;
    int full_queued;
    int burst_max = 0;

    env.watchdog = 600_000;
    env.learn_stations();
    stage_maps(0);
    env.commit();
    stage_identification();
    stage_forwarding();
    stage_meters();
    stage_maps(ENTRIES);
    for (int g = 0; g < BULK_GATES; g++) write_gate(g);

    for (int p = 0; p < TB_NPORTS; p++) begin
      longint frame_ps = longint'(LENGTH + SDR_WIRE_OVERHEAD) * byte_ps(p);
      offer(p, peer(p), int'(SPAN_NS * 1000 / frame_ps), 100, LENGTH, LENGTH);
      stalls[p]  = 0;
      longest[p] = 0;
      run[p]     = 0;
    end
    checked_cycles = 0;
    watching = 1'b1;
    fork
      watch();
    join_none
    env.wait_cycles(LEAD_CYCLES);

    sdr_tb_commit_hold_log::clear();
    timed_commit();
    full_fork   = sdr_tb_commit_hold_log::fork_max;
    full_queued = sdr_tb_commit_hold_log::queued_max;
    sdr_tb_commit_hold_log::clear();
    for (int k = 0; k < BURST; k++) begin
      write_gate(BULK_GATES + k);
      timed_commit();
    end
    if (!traffic_running()) env.report.error("the traffic ended before the last commit was done");

    while (traffic_running()) env.wait_cycles(1);
    watching = 1'b0;
    env.wait_cycles(2);
    env.wait_drain();

    for (int p = 0; p < TB_NPORTS; p++) begin
      if (stalls[p] == 0) continue;
      env.report.error($sformatf(
                       "port %0d express receive: tready fell %0d times in %0d cycles at the line rate, longest %0d cycles",
                       p,
                       stalls[p],
                       checked_cycles,
                       longest[p]
                       ));
    end
    foreach (done_cycles[i]) begin
      if (i > 0 && done_cycles[i] > burst_max) burst_max = done_cycles[i];
      if (done_cycles[i] > DONE_LIMIT) begin
        env.report.error($sformatf(
                         "commit %0d was done %0d cycles after its request, limit %0d",
                         i,
                         done_cycles[i],
                         DONE_LIMIT
                         ));
      end
    end
    env.report.figure("commit_hold_worst_fork_cycles", real'(full_fork));
    env.report.figure("commit_hold_worst_queued_max", real'(full_queued));
    env.report.figure("commit_hold_worst_burst_fork_cycles",
                      real'(sdr_tb_commit_hold_log::fork_max));
    env.report.figure("commit_hold_worst_burst_queued_max",
                      real'(sdr_tb_commit_hold_log::queued_max));
    env.report.figure("commit_hold_worst_full_done_cycles", real'(done_cycles[0]));
    env.report.figure("commit_hold_worst_burst_done_cycles_max", real'(burst_max));
    env.report.figure("commit_hold_worst_burst_slot_wait_cycles",
                      real'(sdr_tb_commit_hold_log::slot_max));
    env.report.figure("commit_hold_worst_checked_cycles", real'(checked_cycles));
  endtask

endclass
