// =============================================================================
// sdr_tb_test_speeds_full.svh : every port at full rate across speeds
// =============================================================================

// Each source sends one rotation of destinations, and every frame of one
// turn of the rotation has the same length. Each egress then gets exactly
// its share of the wire time of every source, so no egress is loaded past
// its line rate, also over short spans of mixed lengths.
class sdr_tb_test_speeds_full extends sdr_tb_test_speeds;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  function void rotation(int src, int ports[$], int load = 100);
    bit [47:0] dest[$];
    foreach (ports[i]) dest.push_back(env.station[ports[i]]);
    add_flow(src, dest, load);
  endfunction

  // zone: the 1 GbE ports into uplink 8, uplink 8 over the 1 GbE ports and
  // uplink 9, uplink 9 into the CPU port and the CPU port into both uplinks
  function void zone_full();
    for (int p = 0; p < 8; p++) add_unicast(p, 8, 100);
    rotation(8, '{0, 1, 2, 3, 4, 5, 6, 7, 9, 9});
    add_unicast(9, TB_CPU, 100);
    rotation(TB_CPU, '{9, 9, 9, 9, 8});
  endfunction

  // zone multicast: uplink 8 sends one frame in ten to every 1 GbE port,
  // and uplink 9 three in ten to uplink 8 and the CPU port
  function void zone_full_multicast();
    bit [47:0] dest[$];
    for (int p = 0; p < 8; p++) add_unicast(p, 9, 100);
    dest.push_back(group_low);
    for (int i = 0; i < 7; i++) dest.push_back(env.station[TB_CPU]);
    for (int i = 0; i < 2; i++) dest.push_back(env.station[9]);
    add_flow(8, dest, 100);
    dest.delete();
    for (int i = 0; i < 3; i++) dest.push_back(group_high);
    for (int i = 0; i < 7; i++) dest.push_back(env.station[8]);
    add_flow(9, dest, 100);
  endfunction

  // backbone: every port, the CPU port included, to the four others in turn
  function void backbone_full();
    for (int p = 0; p < TB_NPORTS; p++) begin
      int others[$];
      for (int q = 0; q < TB_NPORTS; q++) if (q != p) others.push_back(q);
      rotation(p, others);
    end
  endfunction

  // backbone multicast: port 3 to {0, 1, 2} and the CPU, port 0 to {3, CPU}
  // and port 1, port 1 to ports 2 and 3, and port 2 to port 0 at half rate
  function void backbone_full_multicast();
    bit [47:0] dest[$];
    dest = '{group_low, env.station[TB_CPU]};
    add_flow(3, dest, 100);
    dest = '{group_high, env.station[1]};
    add_flow(0, dest, 100);
    rotation(1, '{2, 3});
    add_unicast(2, 0, 50);
  endfunction

  // One phase of SPAN_NS at the loads of the flows, with one flow a source.
  // Lengths are drawn once a turn of the rotation.
  task full_phase(string name, int low, int high, bit mixed_sides, bit unicast = 1'b1);
    longint rx_end;
    longint drain;
    longint bound;
    longint offered;
    longint carried;
    longint slowest_ps = 800;

    foreach (flows[i]) begin
      longint at = env.now_ps;
      int     src = flows[i].src;
      int     length = 0;
      int     turn = 0;
      while (at < env.now_ps + SPAN_NS * 1000) begin
        int          pcp = $urandom_range(7, 0);
        sdr_tb_frame frame;
        if (turn == 0) length = pick_length(low, high);
        frame =
            env.make(src, flows[i].dest[turn], length, pcp, 1'b1, 12'd1, mixed_sides && pcp < 4);
        frame.ready_ps = at;
        at += longint'(length + SDR_WIRE_OVERHEAD) * byte_ps(src) * 100 / flows[i].load;
        turn = (turn + 1) % flows[i].dest.size();
        env.send(frame);
      end
      foreach (flows[i].dest[k]) begin
        for (int p = 0; p < TB_NPORTS; p++) begin
          if (env.station[p] == flows[i].dest[k] && byte_ps(p) > slowest_ps)
            slowest_ps = byte_ps(p);
        end
        if (flows[i].dest[k][40] && TB_NMAC > 4) slowest_ps = 8000;
      end
    end

    // rates in the steady part of the phase
    env.wait_cycles(int'(WARM_NS * 1000 / TB_PERIOD_PS));
    offered = 0;
    carried = 0;
    for (int p = 0; p < TB_NPORTS; p++) begin
      offered -= env.sb.rx_wire[p];
      carried -= env.sb.tx_wire[p];
    end
    env.wait_cycles(int'((SPAN_NS - WARM_NS) * 1000 / TB_PERIOD_PS));
    for (int p = 0; p < TB_NPORTS; p++) begin
      offered += env.sb.rx_wire[p];
      carried += env.sb.tx_wire[p];
    end
    env.report.figure({"speeds_offered_gbps_", name},
                      real'(offered) * 8.0 / real'(SPAN_NS - WARM_NS));
    env.report.figure({"speeds_carried_gbps_", name},
                      real'(carried) * 8.0 / real'(SPAN_NS - WARM_NS));
    if (unicast && carried * 100 < offered * 95) begin
      env.report.error(
          $sformatf(
          "%s: %0d bytes carried against %0d offered in the window", name, carried, offered));
    end

    while (1) begin
      bit idle = 1'b1;
      for (int p = 0; p < TB_NPORTS; p++) idle &= env.rx[p].idle();
      if (idle) break;
      env.wait_cycles(10);
    end
    rx_end = env.cycle;
    env.wait_drain();
    drain = env.sb.last_tx_cycle - rx_end;
    env.report.figure({"speeds_drain_cycles_", name}, real'(drain));

    // a switch that keeps up ends a few longest frames after the last arrival
    bound = longint'(DRAIN_FRAMES) * longint'(high + SDR_WIRE_OVERHEAD) * slowest_ps /
        TB_PERIOD_PS + 300;
    for (int p = 0; p < TB_NPORTS; p++) begin
      int overruns = env.rx[p].overruns - held[p];
      held[p] = env.rx[p].overruns;
      if (overruns != 0)
        env.report.error($sformatf("%s: port %0d held receive beats %0d times", name, p, overruns));
    end
    if (drain > bound) begin
      env.report.error(
          $sformatf(
          "%s: last copy left %0d cycles after the last arrival (bound %0d)", name, drain, bound));
    end
    flows.delete();
  endtask

  virtual task body();
    bit [SDR_MAX_PORTS-1:0] low_mask;
    bit [SDR_MAX_PORTS-1:0] high_mask;

    env.watchdog = 1_500_000;
    env.learn_stations();
    for (int p = 0; p < TB_NPORTS; p++) env.tx[p].check_underrun = 1'b1;
    if (TB_NMAC > 4) begin
      low_mask  = SDR_MAX_PORTS'(8'hFF);
      high_mask = (SDR_MAX_PORTS'(1) << 8) | (SDR_MAX_PORTS'(1) << TB_CPU);
    end else begin
      low_mask  = SDR_MAX_PORTS'(4'h7);
      high_mask = (SDR_MAX_PORTS'(1) << 3) | (SDR_MAX_PORTS'(1) << TB_CPU);
    end
    add_group(group_low, low_mask);
    add_group(group_high, high_mask);
    env.commit();

    if (TB_NMAC > 4) zone_full();
    else backbone_full();
    full_phase("full_mixed", 60, 1518, 1'b0);
    if (TB_NMAC > 4) zone_full();
    else backbone_full();
    full_phase("full_minimum", 60, 60, 1'b0);

    if (TB_NMAC > 4) zone_full_multicast();
    else backbone_full_multicast();
    full_phase("full_multicast", 60, 1518, 1'b0, 1'b0);

    for (int p = 0; p < TB_NMAC; p++) begin
      env.set_preempt_map(p, 8'h0F);
      env.tx[p].pmac = 1'b1;
      env.rx[p].split_preemptable = 1'b1;
    end
    env.commit();
    for (int p = 0; p < TB_NPORTS; p++) env.tx[p].check_underrun = 1'b0;
    if (TB_NMAC > 4) zone_full();
    else backbone_full();
    // Every preemption adds a fragment overhead to the wire, so the carried
    // share of the window is not checked in this phase.
    full_phase("full_express_preemptable", 60, 1518, 1'b1, 1'b0);
  endtask

endclass
