// =============================================================================
// sdr_tb_test_speeds.svh : line rate across mixed port speeds
// =============================================================================

// a source sending to a rotation of destination addresses at a share of its
// line rate, in percent
class sdr_tb_flow;
  int        src;
  bit [47:0] dest [$];
  int        load;
endclass

class sdr_tb_test_speeds extends sdr_tb_test;

  localparam longint SPAN_NS = 60_000;
  localparam longint WARM_NS = 15_000;
  localparam int DRAIN_FRAMES = 6;

  sdr_tb_flow flows   [$];
  bit [47:0] group_low;
  bit [47:0] group_high;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  function void add_flow(int src, bit [47:0] dest[$], int load);
    sdr_tb_flow flow = new();
    flow.src  = src;
    flow.dest = dest;
    flow.load = load;
    flows.push_back(flow);
  endfunction

  function void add_unicast(int src, int dst, int load);
    bit [47:0] dest[$];
    dest.push_back(env.station[dst]);
    add_flow(src, dest, load);
  endfunction

  function void add_fanout(int src, int first, int last, int load);
    bit [47:0] dest[$];
    for (int p = first; p <= last; p++) dest.push_back(env.station[p]);
    add_flow(src, dest, load);
  endfunction

  // ===========================================================================
  // Static multicast groups
  // ===========================================================================

  task add_group(output bit [47:0] mac, input bit [SDR_MAX_PORTS-1:0] mask);
    int index;
    do begin
      mac   = {8'h01, 8'h00, 8'h5E, 8'h00, 16'($urandom)};
      index = env.model.free_way(mac, 12'd1);
    end while (index < 0);
    env.fdb_stage(
        index, '{valid: 1'b1, is_static: 1'b1, age: 2'd0, vid: 12'd1, mac: mac, mask: mask});
  endtask

  // ===========================================================================
  // One phase
  // ===========================================================================

  // Every source interleaves its flows on one timeline, so its total load is
  // the sum of its flows and each flow gets its share on average.
  task run_phase(string name, int low, int high, bit mixed_sides, bit unicast = 1'b1);
    longint rx_end;
    longint drain;
    longint bound;
    longint offered;
    longint carried;
    longint slowest_ps;
    int     overruns;
    int     turn       [$];

    slowest_ps = 800;
    foreach (flows[i]) turn.push_back(0);

    for (int src = 0; src < TB_NPORTS; src++) begin
      int     mine  [$];
      int     total;
      longint at;
      total = 0;
      foreach (flows[i]) begin
        if (flows[i].src == src) begin
          mine.push_back(i);
          total += flows[i].load;
        end
      end
      if (total == 0) continue;
      if (total > 100) env.report.fail($sformatf("%s: port %0d offered %0d%%", name, src, total));
      at = env.now_ps;
      while (at < env.now_ps + SPAN_NS * 1000) begin
        int          pick;
        int          draw;
        int          length;
        int          pcp;
        sdr_tb_frame frame;
        draw = $urandom_range(total - 1, 0);
        pick = mine[0];
        foreach (mine[k]) begin
          if (draw < flows[mine[k]].load) begin
            pick = mine[k];
            break;
          end
          draw -= flows[mine[k]].load;
        end
        length = pick_length(low, high);
        pcp = $urandom_range(7, 0);
        frame = env.make(src, flows[pick].dest[turn[pick]], length, pcp, 1'b1, 12'd1,
                         mixed_sides && pcp < 4);
        turn[pick] = (turn[pick] + 1) % flows[pick].dest.size();
        frame.ready_ps = at;
        at += longint'(length + SDR_WIRE_OVERHEAD) * byte_ps(src) * 100 / total;
        env.send(frame);
      end
    end
    foreach (flows[i]) begin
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

    // A switch that keeps up ends a few longest frames at the slowest egress
    // after the last arrival, since the egress queues follow a random walk.
    bound = longint'(DRAIN_FRAMES) * longint'(high + SDR_WIRE_OVERHEAD) * slowest_ps /
        TB_PERIOD_PS + 300;
    overruns = 0;
    for (int p = 0; p < TB_NPORTS; p++) overruns += env.rx[p].overruns;
    if (overruns != 0)
      env.report.error($sformatf("%s: receive beats held %0d times", name, overruns));
    if (drain > bound)
      env.report.error(
          $sformatf(
          "%s: last copy left %0d cycles after the last arrival (bound %0d)", name, drain, bound));
    flows.delete();
  endtask

  // ===========================================================================
  // Patterns
  // ===========================================================================

  // zone: 1 GbE ports into uplink 8 and the uplink fanned out over them, the
  // CPU port and uplink 9 at full rate in both directions
  function void zone_aggregate(int fanout_load);
    for (int p = 0; p < 8; p++) add_unicast(p, 8, 100);
    add_fanout(8, 0, 7, fanout_load);
    add_unicast(9, TB_CPU, 100);
    add_unicast(TB_CPU, 9, 100);
  endfunction

  // zone multicast: uplink 8 to every 1 GbE port, uplink 9 to {8, CPU}
  function void zone_multicast();
    bit [47:0] dest[$];
    for (int p = 0; p < 8; p++) add_unicast(p, 9, 100);
    dest.push_back(group_low);
    add_flow(8, dest, 9);
    dest[0] = group_high;
    add_flow(9, dest, 90);
    add_unicast(TB_CPU, 9, 15);
  endfunction

  // backbone: three ports into port 3 and the CPU, port 3 and the CPU
  // fanned out over them at full rate
  function void backbone_aggregate();
    for (int p = 0; p < 3; p++) begin
      add_unicast(p, 3, 30);
      add_unicast(p, TB_CPU, 30);
    end
    add_fanout(3, 0, 2, 100);
    add_fanout(TB_CPU, 0, 2, 100);
  endfunction

  // backbone multicast: port 3 to {0, 1, 2}, port 0 to {3, CPU}
  function void backbone_multicast();
    bit [47:0] dest[$];
    dest.push_back(group_low);
    add_flow(3, dest, 30);
    dest[0] = group_high;
    add_flow(0, dest, 30);
    for (int p = 1; p < 3; p++) begin
      add_unicast(p, 3, 30);
      add_unicast(p, TB_CPU, 30);
    end
    add_fanout(TB_CPU, 0, 2, 100);
  endfunction

  virtual task body();
    bit [SDR_MAX_PORTS-1:0] low_mask;
    bit [SDR_MAX_PORTS-1:0] high_mask;

    env.watchdog = 1_200_000;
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

    // unicast, mixed and minimum lengths
    if (TB_NMAC > 4) zone_aggregate(70);
    else backbone_aggregate();
    run_phase("aggregate", 60, 1518, 1'b0);
    if (TB_NMAC > 4) zone_aggregate(70);
    else backbone_aggregate();
    run_phase("minimum", 60, 60, 1'b0);

    // multicast groups
    if (TB_NMAC > 4) zone_multicast();
    else backbone_multicast();
    run_phase("multicast", 60, 1518, 1'b0, 1'b0);

    // express and preemptable frames on the same ports, with preemption
    for (int p = 0; p < TB_NMAC; p++) begin
      env.set_preempt_map(p, 8'h0F);
      env.tx[p].pmac = 1'b1;
      env.rx[p].split_preemptable = 1'b1;
    end
    env.commit();
    for (int p = 0; p < TB_NPORTS; p++) env.tx[p].check_underrun = 1'b0;
    if (TB_NMAC > 4) zone_aggregate(60);
    else backbone_aggregate();
    run_phase("express_preemptable", 60, 1518, 1'b1);
  endtask

endclass
