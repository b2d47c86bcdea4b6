// =============================================================================
// sdr_tb_test_mcast_threshold.svh : multicast to both sides at a full buffer
// =============================================================================

class sdr_tb_test_mcast_threshold extends sdr_tb_test;

  localparam int LENGTH = 300;
  localparam int EXPRESS_PCP = 6;
  localparam int PREEMPTABLE_PCP = 1;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // frames of 5 cells, spaced so that admission of one ends before the next
  task spaced(int src, bit [47:0] da, int count);
    for (int i = 0; i < count; i++) begin
      sdr_tb_frame frame = env.make(
          src, da, LENGTH, i % 2 ? PREEMPTABLE_PCP : EXPRESS_PCP, 1'b1, 12'd1, i % 2
      );
      frame.ready_ps = env.now_ps + longint'(i) * 600 * TB_PERIOD_PS;
      env.send(frame);
    end
    while (!env.rx[src].idle()) env.wait_cycles(50);
    env.wait_cycles(600);
  endtask

  virtual task body();
    bit [SDR_MAX_PORTS-1:0] members;
    bit [             47:0] group;
    int                     src;
    int                     index;
    int                     count;

    env.learn_stations();

    // a group of every MAC port but the source, the CPU port left out
    src     = pick_port(TB_CPU);
    members = '0;
    for (int p = 0; p < TB_NMAC; p++) if (p != src) members[p] = 1'b1;
    do begin
      group = {8'h01, 8'h00, 8'h5E, 8'h11, 16'($urandom)};
      index = env.model.free_way(group, 12'd1);
    end while (index < 0);
    env.fdb_stage(
        index,
        '{valid: 1'b1, is_static: 1'b1, age: 2'd0, vid: 12'd1, mac: group, mask: members});

    // low classes preemptable, preemption active on every other port
    for (int p = 0; p < TB_NMAC; p++) begin
      env.set_preempt_map(p, 8'h0F);
      env.tx[p].pmac = p % 2 == 0;
      env.rx[p].split_preemptable = 1'b1;
    end
    env.commit();
    env.wait_drain();

    // Members are stopped, so queued cells are known and each copy meets
    // its thresholds exactly. Ports differ in which limit is reached first.
    env.model.adm_exact = 1'b1;
    count = 0;
    for (int p = 0; p < TB_NMAC; p++) begin
      if (!members[p]) continue;
      env.tx[p].blocked = 1'b1;
      case (count % 3)
        0: env.set_egress_limit(p, 22);
        1: env.set_class_limit(p, PREEMPTABLE_PCP, 11);
        default: env.set_class_limit(p, EXPRESS_PCP, 9);
      endcase
      count++;
    end
    spaced(src, group, 8);

    for (int p = 0; p < TB_NMAC; p++) env.tx[p].blocked = 1'b0;
    env.wait_drain();

    // again from an empty buffer, after the drain returned every cell
    env.model.adm_exact = 1'b1;
    for (int p = 0; p < TB_NMAC; p++) if (members[p]) env.tx[p].blocked = 1'b1;
    spaced(src, group, 6);
    for (int p = 0; p < TB_NMAC; p++) env.tx[p].blocked = 1'b0;
    env.wait_drain();
    env.model.adm_exact = 1'b0;
  endtask

endclass
