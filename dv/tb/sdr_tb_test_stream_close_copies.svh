// =============================================================================
// sdr_tb_test_stream_close_copies.svh : copies of one number cycles apart
// =============================================================================

// Two copies of one number whose last beats are a few cycles apart on two
// ports reach recovery in either order. The copy received first by the
// model passes there, so each copy of such a pair also gets the outcome of
// the other.
class sdr_tb_close_pairs extends sdr_tb_reconf_hook;

  sdr_tb_scoreboard sb;
  int unsigned      partner[int unsigned];
  bit               swapped[int unsigned];

  function new(sdr_tb_scoreboard sb);
    this.sb = sb;
  endfunction

  function void pair(sdr_tb_frame first, sdr_tb_frame second);
    partner[first.id]  = second.id;
    partner[second.id] = first.id;
  endfunction

  function sdr_tb_outcome clone(sdr_tb_outcome from);
    sdr_tb_outcome to = new();
    to.dest         = from.dest;
    to.deliver      = from.deliver;
    to.cls          = from.cls;
    to.reason       = from.reason;
    to.drop         = from.drop;
    to.refused      = from.refused;
    to.handle_valid = from.handle_valid;
    to.handle       = from.handle;
    to.rtag_push    = from.rtag_push;
    to.rtag_pop     = from.rtag_pop;
    to.rtag_rewrite = from.rtag_rewrite;
    to.seq          = from.seq;
    to.split        = from.split;
    return to;
  endfunction

  // the pass of one copy offered to the other, and the duplicate drop back
  virtual function void classify(sdr_tb_frame frame);
    sdr_tb_frame   other;
    sdr_tb_frame   passed;
    sdr_tb_frame   dropped;
    sdr_tb_outcome outcome;
    if (!partner.exists(frame.id) || swapped.exists(frame.id)) return;
    if (!sb.frames.exists(partner[frame.id])) return;
    other = sb.frames[partner[frame.id]];
    swapped[frame.id] = 1'b1;
    swapped[other.id] = 1'b1;
    if (frame.outcomes.size() == 0 || other.outcomes.size() == 0) return;
    if (frame.outcomes[0].drop == SDR_DROP_NONE && other.outcomes[0].drop == SDR_DROP_FRER_DUP) begin
      passed  = frame;
      dropped = other;
    end else if (other.outcomes[0].drop == SDR_DROP_NONE &&
                 frame.outcomes[0].drop == SDR_DROP_FRER_DUP) begin
      passed  = other;
      dropped = frame;
    end else begin
      return;
    end
    outcome = clone(passed.outcomes[0]);
    outcome.cls = dropped.outcomes[0].cls;
    dropped.outcomes.push_back(outcome);
    outcome = clone(passed.outcomes[0]);
    outcome.drop    = SDR_DROP_FRER_DUP;
    outcome.dest    = '0;
    outcome.deliver = '0;
    passed.outcomes.push_back(outcome);
    sb.update(passed);
    sb.update(dropped);
  endfunction

endclass

class sdr_tb_test_stream_close_copies extends sdr_tb_stream_test;

  localparam int VECTOR = 20;
  localparam int MATCH = 21;
  localparam int SHORT = 22;
  localparam int WRAP = 23;
  localparam int HANDLE_BASE = 120;
  localparam int SPACING_CYCLES = 1200;
  localparam int NUMBERS = 36;
  localparam int FIRST_NUMBER = 65516;
  localparam int TIMEOUT_US = 30;

  sdr_tb_close_pairs        pairs;
  int                       path_a  [$];
  int                       path_b  [$];
  int                       sink;
  bit                [47:0] da[int];
  longint                   next_ps;
  sdr_tb_frame              first   [$];
  sdr_tb_frame              second  [$];

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function sdr_tb_frame copy(int src, int handle, int seq, int length, int pcp, longint last_ps);
    sdr_tb_frame frame = new();
    frame.src_port = src;
    frame.fill(da[handle], env.station[src], length, 1'b1, 12'd1, 3'(pcp), 16'h88B5, 1'b1,
               SDR_RTAG_ETYPE_DEFAULT, 16'(seq));
    frame.ready_ps = last_ps - longint'(length + 8) * byte_ps(src);
    env.send(frame);
    return frame;
  endfunction

  function longint next_slot();
    longint at;
    if (next_ps < env.now_ps + 3_000_000) next_ps = env.now_ps + 3_000_000;
    at = next_ps;
    next_ps += longint'(SPACING_CYCLES) * TB_PERIOD_PS;
    return at;
  endfunction

  // Numbers from FIRST_NUMBER across the 16-bit wrap, each on one pair of
  // ports with its copies 0 to 5 cycles apart. Some numbers lose one copy
  // and a few lose both.
  task numbers(int handle_a, int handle_b);
    for (int k = 0; k < NUMBERS; k++) begin
      int          seq = (FIRST_NUMBER + k) & 16'hFFFF;
      int          route = k % path_a.size();
      int          length = $urandom_range(120, 64);
      int          pcp = $urandom_range(7, 0);
      int          draw = $urandom_range(15, 0);
      longint      at = next_slot();
      longint      lag = longint'($urandom_range(5, 0)) * TB_PERIOD_PS;
      bit          a_late = $urandom_range(1, 0);
      sdr_tb_frame frame_a;
      sdr_tb_frame frame_b;
      if (draw == 0) continue;
      if (draw != 1)
        frame_a = copy(path_a[route], handle_a, seq, length, pcp, at + (a_late ? lag : 0));
      if (draw != 2)
        frame_b = copy(path_b[route], handle_b, seq, length, pcp, at + (a_late ? 0 : lag));
      if (frame_a != null && frame_b != null) begin
        pairs.pair(frame_a, frame_b);
        first.push_back(frame_a);
        second.push_back(frame_b);
      end
    end
    env.wait_drain();
  endtask

  // Serial numbers across the wrap on a history of 4: duplicates and rogue
  // numbers just behind the wrap, a loss, and the reset timeout met by a
  // frame just before it and one just after it.
  task wrap_and_timeout();
    int     serial          [] = '{65533, 65534, 65535, 0, 1, 65535, 65532, 65533, 65534, 3, 2, 4};
    int     src = path_a[0];
    longint at;
    foreach (serial[i]) void'(copy(src, HANDLE_BASE + 4, serial[i], 80, 3, next_slot()));
    env.wait_drain();

    // a far number before the timeout is rogue, after it the function takes it
    at = env.now_ps + longint'(TIMEOUT_US - 8) * 1_000_000;
    void'(copy(src, HANDLE_BASE + 4, 30_000, 80, 3, at));
    env.wait_drain();
    at = env.now_ps + longint'(TIMEOUT_US + 6) * 1_000_000;
    void'(copy(src, HANDLE_BASE + 4, 30_000, 80, 3, at));
    next_ps = at + 1_000_000;
    void'(copy(path_b[0], HANDLE_BASE + 4, 30_000, 80, 3, next_slot()));
    void'(copy(src, HANDLE_BASE + 4, 29_999, 80, 3, next_slot()));
    void'(copy(src, HANDLE_BASE + 4, 30_001, 80, 3, next_slot()));
    env.wait_drain();
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Where the model passes one copy of a pair, exactly one must leave.
  task check_pairs();
    int close = 0;
    int single = 0;
    foreach (first[i]) begin
      longint apart = first[i].last_cycle - second[i].last_cycle;
      int     passes = 0;
      int     left = 0;
      if (apart < 0) apart = -apart;
      if (apart <= 4) close++;
      if (first[i].outcomes[0].drop == SDR_DROP_NONE) passes++;
      if (second[i].outcomes[0].drop == SDR_DROP_NONE) passes++;
      if (first[i].delivered != '0) left++;
      if (second[i].delivered != '0) left++;
      if (passes == 1) single++;
      if (left != passes) begin
        env.report.error($sformatf(
                         "frames %0d and %0d, one number %0d cycles apart: %0d copies left, expected %0d",
                         first[i].id,
                         second[i].id,
                         apart,
                         left,
                         passes
                         ));
      end
    end
    env.report.figure("close_copies_pairs", real'(first.size()));
    env.report.figure("close_copies_within_4_cycles", real'(close));
    if (close * 2 < first.size() || single * 2 < first.size()) begin
      env.report.error($sformatf(
                       "only %0d of %0d pairs came within 4 cycles and %0d had one pass",
                       close,
                       first.size(),
                       single
                       ));
    end
  endtask

  // ===========================================================================
  // Body
  // ===========================================================================

  virtual task body();
    sdr_frer_tb_pkg::frer_rcvy_cfg_t cfg;
    env.watchdog = 2_000_000;
    env.model.stream.zero_cycle = env.sb.time_zero_cycle;
    pairs = new(env.sb);
    env.sb.hook = pairs;
    env.learn_stations();

    // pairs of ports of one speed, and one pair of mixed speeds
    if (TB_NMAC > 4) begin
      path_a = '{0, 8, 2};
      path_b = '{1, 9, TB_CPU};
      sink   = 7;
    end else begin
      path_a = '{0, 2};
      path_b = '{1, TB_CPU};
      sink   = 3;
    end

    for (int h = HANDLE_BASE; h <= HANDLE_BASE + 4; h++) begin
      bit [47:0] mac;
      static_da(SDR_MAX_PORTS'(1) << sink, mac, 8'h5C);
      da[h] = mac;
      null_stream(mac, h);
    end
    frer_map(HANDLE_BASE, map_rcvy(VECTOR));
    frer_map(HANDLE_BASE + 1, map_rcvy(MATCH));
    frer_map(HANDLE_BASE + 2, map_rcvy(SHORT));
    frer_map(HANDLE_BASE + 3, map_rcvy(SHORT));
    frer_map(HANDLE_BASE + 4, map_rcvy(WRAP));
    recovery(VECTOR, vector(8));
    cfg       = vector(1);
    cfg.match = 1'b1;
    recovery(MATCH, cfg);
    recovery(SHORT, vector(4));
    recovery(WRAP, vector(4, TIMEOUT_US));
    env.commit();

    $display("NOTE stream_close_copies: vector recovery, one handle on both paths");
    numbers(HANDLE_BASE, HANDLE_BASE);
    $display("NOTE stream_close_copies: match recovery");
    numbers(HANDLE_BASE + 1, HANDLE_BASE + 1);
    $display("NOTE stream_close_copies: history of 4, one handle per path");
    numbers(HANDLE_BASE + 2, HANDLE_BASE + 3);
    $display("NOTE stream_close_copies: wrap and reset timeout");
    wrap_and_timeout();

    // before the scan can reset the idle function again
    check_recovery_state("close_copies", WRAP);
    check_function("close_copies", WRAP);
    check_pairs();
    for (int r = VECTOR; r < WRAP; r++) begin
      check_function("close_copies", r);
      check_recovery_state("close_copies", r);
    end
  endtask

endclass
