// =============================================================================
// sdr_tb_test_preempt_rx_limit.svh : received in pieces, then refused
// =============================================================================

// Express frames whose first beat meets a long frame of the same port near
// its ingress limit may find no cell, because when the long frame returns
// its cells is not visible at the ports. Such frames may be delivered or
// counted as NO_CELL.
class sdr_tb_rx_limit_hook extends sdr_tb_reconf_hook;

  sdr_tb_frame long_frame;
  int          port;
  int          limit;
  int          progress[longint];
  sdr_tb_frame either            [$];

  virtual function void classify(sdr_tb_frame frame);
    int            beats = 0;
    sdr_tb_outcome lost;
    if (long_frame == null || frame == long_frame || frame.src_port != port) return;
    if (frame.src_pre || frame.outcomes.size() != 1 || frame.ingress_drop != SDR_DROP_NONE) return;
    if (frame.first_cycle < long_frame.first_cycle) return;
    if (long_frame.last_cycle > 0 && frame.first_cycle > long_frame.last_cycle + 64) return;
    if (progress.exists(frame.first_cycle)) beats = progress[frame.first_cycle];
    else if (long_frame.last_cycle > 0) beats = long_frame.beats();
    if ((beats + 7) / 8 <= limit - 2) return;
    lost         = new();
    lost.dest    = '0;
    lost.deliver = '0;
    lost.cls     = frame.outcomes[0].cls;
    lost.reason  = frame.outcomes[0].reason;
    lost.drop    = SDR_DROP_NONE;
    lost.refused = frame.outcomes[0].refused;
    frame.outcomes.push_back(lost);
    either.push_back(frame);
  endfunction

endclass

class sdr_tb_test_preempt_rx_limit extends sdr_tb_test;

  localparam int LONG_BYTES = 1500;
  localparam int INGRESS_CELLS = 16;
  localparam int EXPRESS_COUNT = 12;
  localparam int LONG_PCP = 1;

  int                  src;
  int                  sink;
  sdr_tb_rx_limit_hook hook;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // beats of the long frame taken so far, by cycle
  task watch(sdr_tb_frame frame);
    while (frame.last_cycle == 0 && !env.rx[src].idle()) begin
      if (env.rx[src].current[1] == frame) hook.progress[env.cycle] = env.rx[src].next_beat[1];
      @(negedge env.vif.clk);
    end
  endtask

  // A long preemptable frame with express frames of the same port queued
  // every spacing behind its start, so that each of them preempts it.
  task pieces(sdr_tb_frame long_frame, int express_bytes, int express_pcp, bit [47:0] da,
              output int preemptions);
    longint spacing = longint'(2 * express_bytes + 2 * SDR_WIRE_OVERHEAD) * byte_ps(src);
    sdr_tb_frame express[$];
    long_frame.ready_ps = env.now_ps + 2_000_000;
    env.send(long_frame);
    for (int i = 0; i < EXPRESS_COUNT; i++) begin
      sdr_tb_frame frame = env.make(src, da, express_bytes, express_pcp, 1'b1, 12'd1, 1'b0);
      frame.ready_ps = long_frame.ready_ps + 500_000 + longint'(i) * spacing;
      env.send(frame);
      express.push_back(frame);
    end
    fork
      watch(long_frame);
    join_none
    while (!env.rx[src].idle()) env.wait_cycles(20);
    env.wait_cycles(600);
    preemptions = 0;
    foreach (express[i]) begin
      if (express[i].first_cycle > long_frame.first_cycle &&
          express[i].first_cycle < long_frame.last_cycle) begin
        preemptions++;
      end
    end
  endtask

  // The ambiguous express frames that did not leave were counted as NO_CELL.
  function void settle_either();
    int refused = 0;
    foreach (hook.either[i]) begin
      sdr_tb_frame frame = hook.either[i];
      if (frame.delivered != '0) continue;
      frame.ingress_drop = SDR_DROP_NO_CELL;
      env.model.cnt[src][TB_CNT_RX_FRAMES]--;
      env.model.cnt[src][TB_CNT_RX_BYTES] -= frame.len();
      env.model.cnt[src][TB_CNT_DROP+int'(SDR_DROP_NO_CELL)]++;
      refused++;
    end
    env.report.figure("rx_limit_either_frames", real'(hook.either.size()));
    env.report.figure("rx_limit_either_refused", real'(refused));
  endfunction

  virtual task body();
    sdr_tb_frame long_frame;
    int          preemptions;

    env.watchdog = 1_500_000;
    env.learn_stations();
    src                           = TB_NMAC > 4 ? 6 : 2;
    sink                          = TB_NMAC > 4 ? 7 : 3;
    env.rx[src].split_preemptable = 1'b1;
    hook                          = new();
    hook.port                     = src;
    hook.limit                    = INGRESS_CELLS;
    env.sb.hook                   = hook;

    // Ingress limit: the long frame needs more cells than the limit and is
    // dropped while in pieces. Express frames of one cell pass beside it.
    env.set_ingress_limit(src, INGRESS_CELLS);
    for (int round = 0; round < 3; round++) begin
      long_frame = env.make(src, env.station[sink], LONG_BYTES, LONG_PCP, 1'b1, 12'd1, 1'b1);
      hook.long_frame = long_frame;
      pieces(long_frame, 60, 6, env.station[sink], preemptions);
      env.wait_drain();
      env.report.figure($sformatf("rx_limit_preemptions_round%0d", round), real'(preemptions));
      if (long_frame.ingress_drop != SDR_DROP_NO_CELL) begin
        env.report.error($sformatf(
                         "%s is not dropped as NO_CELL by the model", long_frame.describe()));
      end
      if (preemptions < 2) begin
        env.report.error($sformatf(
                         "round %0d: the long frame was preempted %0d times", round, preemptions));
      end
    end
    hook.long_frame = null;
    env.set_ingress_limit(src, SDR_NUM_CELLS);

    // Class limit: with the sink stopped, express frames of the same class
    // received in the middle of the long frame fill its class, so the long
    // frame is refused at admission after them.
    env.tx[sink].blocked = 1'b1;
    env.model.adm_exact  = 1'b1;
    env.set_class_limit(sink, LONG_PCP, 30);
    long_frame = env.make(src, env.station[sink], LONG_BYTES, LONG_PCP, 1'b1, 12'd1, 1'b1);
    pieces(long_frame, 120, LONG_PCP, env.station[sink], preemptions);
    env.report.figure("class_limit_preemptions", real'(preemptions));
    if (long_frame.outcomes.size() == 0 || long_frame.outcomes[0].refused[sink] != SDR_DROP_CLASS_LIMIT) begin
      env.report.error($sformatf(
                       "%s is not refused at the class limit by the model", long_frame.describe()));
    end
    env.tx[sink].blocked = 1'b0;
    env.wait_drain();
    env.model.adm_exact = 1'b0;
    env.set_class_limit(sink, LONG_PCP, SDR_NUM_CELLS);
    settle_either();
  endtask

endclass
