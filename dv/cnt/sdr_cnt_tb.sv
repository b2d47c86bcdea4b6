// =============================================================================
// sdr_cnt_tb.sv : unit testbench of the counter banks
// =============================================================================

`timescale 1ps / 1ps

module sdr_cnt_tb;

  import sdr_pkg::*;

  localparam sdr_cfg_t CFG = SDR_CFG_ZONE;
  localparam int NPORT = CFG.num_ports;
  localparam int NLANES = 6 + NPORT;
  localparam int NFILTER = CFG.num_filters;
  localparam int NRCVY = CFG.num_recovery;
  localparam int DESC_CYCLES = 4;

  // limits that the counter section of the specification gives
  localparam int TRAIL = 512;
  localparam int READ_LIMIT = 64;

  // model keys of the three counter regions
  localparam int KEY_SF = 1 << 16;
  localparam int KEY_RF = 2 << 16;

  // ===========================================================================
  // Clock and design under test
  // ===========================================================================

  logic                            clk;
  logic                            rst_n;
  logic                            init_done;
  sdr_cnt_evt_t  [     NLANES-1:0] cnt;
  sdr_stat_evt_t                   sf_stat;
  sdr_stat_evt_t                   rf_stat;
  logic                            learn_fail;
  logic                            rd_req;
  logic          [           15:3] rd_addr;
  logic                            rd_rsp_valid;
  logic          [SDR_CNT_W-1:0]   rd_data;

  initial begin
    clk = 1'b0;
    forever begin
      #870 clk = 1'b1;
      #869 clk = 1'b0;
    end
  end

  sdr_regs_cnt #(
      .CFG   (CFG),
      .NLANES(NLANES)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done_o   (init_done),
      .cnt_i         (cnt),
      .sf_stat_i     (sf_stat),
      .rf_stat_i     (rf_stat),
      .learn_fail_o  (learn_fail),
      .rd_req_i      (rd_req),
      .rd_addr_i     (rd_addr),
      .rd_rsp_valid_o(rd_rsp_valid),
      .rd_data_o     (rd_data)
  );

  // ===========================================================================
  // Testbench state
  // ===========================================================================

  typedef struct {
    longint cycle;
    int     key;
    longint amount;
  } recent_t;

  string           test_name;
  int unsigned     seed;
  longint          cycle;
  bit              traffic;
  bit              carry_mode;
  bit              tx_pair;
  bit              same_row;

  // model: exact totals and the events of the last TRAIL + 64 cycles
  longint unsigned total            [int];
  recent_t         recent           [$];

  // rates of the current test, in percent per opportunity
  int              ing_pct;
  int              desc_pct;
  int              learn_pct;
  int              drop_pct;
  int              refuse_pct;
  int              sf_pct;
  int              rf_pct;
  int              tx_gap;
  int              read_gap;

  // pending events of one descriptor
  sdr_cnt_evt_t    ing_queue        [$];
  longint          ing_next         [NPORT];
  sdr_cnt_evt_t    adm_queue        [$];
  sdr_stat_evt_t   rf_queue         [$];
  longint          tx_next          [NPORT];

  int unsigned     reads_checked;
  int unsigned     events_sent;
  int              read_max_latency;
  int unsigned     learn_pulses;
  int unsigned     learn_sent;

  // ===========================================================================
  // Reporting
  // ===========================================================================

  task automatic fail(input string reason);
    $display("TEST FAILED %s cnt seed=%0d: %s", test_name, seed, reason);
    $finish;
  endtask

  task automatic pass();
    $display("FIGURE cnt %s host read latency max %0d cycles", test_name, read_max_latency);
    $display("TEST PASSED %s cnt seed=%0d", test_name, seed);
    $finish;
  endtask

  // ===========================================================================
  // Model
  // ===========================================================================

  function automatic int port_key(input int port, input int id);
    return port * 32 + id;
  endfunction

  function automatic void count(input int key, input longint amount);
    if (amount == 0) return;
    if (!total.exists(key)) total[key] = 0;
    total[key] += longint'(amount);
    recent.push_back('{cycle: cycle, key: key, amount: amount});
  endfunction

  function automatic void count_event(input sdr_cnt_evt_t evt);
    unique case (evt.kind)
      SDR_EVT_RX: begin
        count(port_key(evt.port, 0), 1);
        count(port_key(evt.port, 1), evt.bytes);
      end
      SDR_EVT_TX: begin
        count(port_key(evt.port, 2), 1);
        count(port_key(evt.port, 3), evt.bytes);
      end
      SDR_EVT_LEARN_FAIL: count(port_key(evt.port, 4), 1);
      default: count(port_key(evt.port, 8 + int'(evt.drop)), 1);
    endcase
  endfunction

  function automatic void count_stat(input int base, input sdr_stat_evt_t evt, input bit lost_wide);
    for (int k = 0; k < 8; k++) begin
      if (lost_wide && k == SDR_RF_LOST) begin
        if (evt.incr[k]) count(base + int'(evt.index) * 8 + k, evt.lost);
      end else if (evt.incr[k]) begin
        count(base + int'(evt.index) * 8 + k, 1);
      end
    end
  endfunction

  // value of a key counting only events before the given cycle
  function automatic longint unsigned total_before(input int key, input longint cutoff);
    longint unsigned value;
    value = total.exists(key) ? total[key] : 0;
    foreach (recent[i]) begin
      if (recent[i].key == key && recent[i].cycle >= cutoff) value -= longint'(recent[i].amount);
    end
    return value;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic sdr_cnt_evt_t drop_event(input int port, input int code);
    return '{valid: 1'b1, kind: SDR_EVT_DROP, drop: sdr_drop_e'(code), port: port, bytes: 60};
  endfunction

  function automatic int pick(input int low, input int high);
    return $urandom_range(high, low);
  endfunction

  task automatic drive_cycle();
    sdr_cnt_evt_t evt;
    int port;

    cnt     = '0;
    sf_stat = '0;
    rf_stat = '0;
    if (!traffic || !init_done) return;

    // Receive contexts end a frame at most every 12 cycles at 10 Gb/s and
    // every 115 at 1 Gb/s (a runt with preamble and gap), and their events
    // share one lane.
    if (carry_mode) begin
      if (cycle % 2 == 0) begin
        cnt[0] = '{valid: 1'b1, kind: SDR_EVT_RX, drop: SDR_DROP_NONE, port: 3, bytes: 12'hFFF};
      end
    end else begin
      for (int p = 0; p < NPORT; p++) begin
        if ((!same_row || p == 2) && cycle >= ing_next[p] && pick(0, 99) < ing_pct) begin
          if (pick(0, 3) != 0) begin
            evt = '{valid: 1'b1, kind: SDR_EVT_RX, drop: SDR_DROP_NONE, port: p,
                    bytes: pick(60, 2048)};
          end else begin
            evt = drop_event(p, same_row ? 2 : pick(1, 5));
          end
          ing_queue.push_back(evt);
          ing_next[p] = cycle + (CFG.port_10g[p] ? 12 : 115);
        end
      end
      if (ing_queue.size() > 0) cnt[0] = ing_queue.pop_front();
    end

    // one descriptor slot every four cycles
    if (!carry_mode && cycle % DESC_CYCLES == 0 && pick(0, 99) < desc_pct) begin
      port = same_row ? 1 : pick(0, NPORT - 1);
      if (pick(0, 99) < learn_pct) begin
        cnt[1] = '{valid: 1'b1, kind: SDR_EVT_LEARN_FAIL, drop: SDR_DROP_NONE, port: port,
                   bytes: 0};
        learn_sent++;
      end
      if (pick(0, 99) < drop_pct) begin
        unique case (pick(0, 2))
          0: cnt[2] = drop_event(port, SDR_DROP_NO_DEST);
          1: cnt[4] = drop_event(port, same_row ? 10 : pick(6, 10));
          default: cnt[5] = drop_event(port, pick(11, 12));
        endcase
      end else begin
        // Refused copies in ascending port order, one per cycle. The
        // same-row test sends two events of one row back to back, which
        // admission never does, to reach the stall of the flop banks.
        if (same_row) begin
          adm_queue.push_back(drop_event(4, SDR_DROP_CLASS_LIMIT));
          adm_queue.push_back(drop_event(4, SDR_DROP_CLASS_LIMIT));
        end else begin
          for (int p = 0; p < NPORT; p++) begin
            if (p != port && pick(0, 99) < refuse_pct && adm_queue.size() < DESC_CYCLES) begin
              adm_queue.push_back(drop_event(p, pick(14, 17)));
            end
          end
        end
      end
      if (pick(0, 99) < sf_pct) begin
        sf_stat = '{valid: 1'b1, index: same_row ? 9'd5 : 9'(pick(0, NFILTER - 1)),
                    incr: 8'(pick(1, 63)), lost: 0};
      end
      for (int r = 0; r < 2; r++) begin
        if (pick(0, 99) < rf_pct) begin
          rf_queue.push_back('{valid: 1'b1, index: same_row ? 9'd7 : 9'(pick(0, NRCVY - 1)),
                               incr: 8'(pick(1, 255)), lost: 6'(pick(0, 63))});
        end
      end
    end
    if (adm_queue.size() > 0) cnt[3] = adm_queue.pop_front();
    if (rf_queue.size() > 0) rf_stat = rf_queue.pop_front();

    // transmitted frames, at most one per port every tx_gap cycles
    for (int p = 0; p < NPORT; p++) begin
      if (carry_mode) begin
        if (p < 2 && cycle % 2 == p) begin
          cnt[6+p] = '{valid: 1'b1, kind: SDR_EVT_TX, drop: SDR_DROP_NONE, port: p,
                       bytes: 12'hFFF};
        end
      end else if (tx_pair) begin
        // an express frame and a resumed preemptable frame finish together
        // and leave the egress lane in two consecutive cycles
        if (cycle % tx_gap < 2) begin
          cnt[6+p] = '{valid: 1'b1, kind: SDR_EVT_TX, drop: SDR_DROP_NONE, port: p,
                       bytes: pick(60, 2048)};
        end
      end else if (cycle >= tx_next[p] && pick(0, 3) == 0) begin
        cnt[6+p] = '{valid: 1'b1, kind: SDR_EVT_TX, drop: SDR_DROP_NONE, port: p,
                     bytes: pick(60, 2048)};
        tx_next[p] = cycle + tx_gap;
      end
    end

    // the model counts what is driven in this cycle
    for (int l = 0; l < NLANES; l++) begin
      if (cnt[l].valid) begin
        count_event(cnt[l]);
        events_sent++;
      end
    end
    if (sf_stat.valid) count_stat(KEY_SF, sf_stat, 1'b0);
    if (rf_stat.valid) count_stat(KEY_RF, rf_stat, 1'b1);
  endtask

  // ===========================================================================
  // Host reads
  // ===========================================================================

  typedef struct {
    int key;
    logic [15:3] addr;
    bit high;
  } target_t;

  function automatic target_t random_target();
    target_t t;
    int region;
    int id;
    region = pick(0, 2);
    if (same_row) region = pick(0, 3);
    if (region == 0 || region == 3) begin
      int port;
      port = pick(0, NPORT - 1);
      do id = pick(0, 25); while (id >= 5 && id <= 8);
      t.key  = port_key(port, id);
      t.addr = 13'((16'h0000 + port * 16'h100 + id * 8) >> 3);
    end else if (region == 1) begin
      int f;
      f = pick(0, NFILTER - 1);
      id = pick(0, 5);
      t.key  = KEY_SF + f * 8 + id;
      t.addr = 13'((16'h8000 + f * 16'h40 + id * 8) >> 3);
    end else begin
      int r;
      r = pick(0, NRCVY - 1);
      id = pick(0, 7);
      t.key  = KEY_RF + r * 8 + id;
      t.addr = 13'((16'h4000 + r * 16'h40 + id * 8) >> 3);
    end
    t.high = 1'b0;
    return t;
  endfunction

  task automatic host_read(input target_t t, input bit exact);
    longint req_cycle;
    longint unsigned low;
    longint unsigned high;
    longint unsigned value;

    @(negedge clk);
    rd_req    = 1'b1;
    rd_addr   = t.addr;
    req_cycle = cycle;
    @(negedge clk);
    rd_req = 1'b0;
    while (!rd_rsp_valid) begin
      if (cycle - req_cycle > READ_LIMIT) fail($sformatf("read of key %0d not answered", t.key));
      @(negedge clk);
    end
    if (int'(cycle - req_cycle) > read_max_latency) read_max_latency = int'(cycle - req_cycle);
    value = rd_data;
    high  = total.exists(t.key) ? total[t.key] : 0;
    low   = exact ? high : total_before(t.key, req_cycle - TRAIL);
    if (value < low || value > high) begin
      fail($sformatf("key %0d read %0d, expected %0d to %0d", t.key, value, low, high));
    end
    reads_checked++;
  endtask

  task automatic read_all();
    target_t t;
    for (int p = 0; p < NPORT; p++) begin
      for (int id = 0; id < 26; id++) begin
        if (id >= 5 && id <= 8) continue;
        t.key  = port_key(p, id);
        t.addr = 13'((p * 16'h100 + id * 8) >> 3);
        host_read(t, 1'b1);
      end
    end
    for (int f = 0; f < NFILTER; f++) begin
      for (int id = 0; id < 6; id++) begin
        t.key  = KEY_SF + f * 8 + id;
        t.addr = 13'((16'h8000 + f * 16'h40 + id * 8) >> 3);
        host_read(t, 1'b1);
      end
    end
    for (int r = 0; r < NRCVY; r++) begin
      for (int id = 0; id < 8; id++) begin
        t.key  = KEY_RF + r * 8 + id;
        t.addr = 13'((16'h4000 + r * 16'h40 + id * 8) >> 3);
        host_read(t, 1'b1);
      end
    end
  endtask

  // ===========================================================================
  // Cycle process
  // ===========================================================================

  always @(negedge clk) begin
    drive_cycle();
    while (recent.size() > 0 && recent[0].cycle < cycle - TRAIL - 64) void'(recent.pop_front());
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && learn_fail) learn_pulses++;
  end

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic reset_dut(input int cycles);
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    total.delete();
    recent.delete();
    adm_queue.delete();
    ing_queue.delete();
    foreach (ing_next[p]) ing_next[p] = 0;
    rf_queue.delete();
    learn_sent   = 0;
    learn_pulses = 0;
    foreach (tx_next[p]) tx_next[p] = 0;
    while (!init_done) @(negedge clk);
  endtask

  task automatic run_traffic(input int cycles);
    longint stop;
    stop    = cycle + cycles;
    traffic = 1'b1;
    while (cycle < stop) begin
      if (read_gap > 0) begin
        repeat (pick(1, read_gap)) @(negedge clk);
        host_read(random_target(), 1'b0);
      end else begin
        @(negedge clk);
      end
    end
    traffic = 1'b0;
    repeat (TRAIL + 8) @(negedge clk);
  endtask

  task automatic set_rates(input string profile);
    ing_pct    = 20;
    desc_pct   = 60;
    learn_pct  = 20;
    drop_pct   = 30;
    refuse_pct = 20;
    sf_pct     = 50;
    rf_pct     = 40;
    tx_gap     = 38;
    read_gap   = 12;
    if (profile == "burst" || profile == "catchup") begin
      // the worst sustained rates of the banks: runts at five 10 Gb/s
      // ports, descriptors at the line rate of the backbone build, a
      // learning failure with each and every copy refused
      ing_pct    = 100;
      desc_pct   = 52;
      learn_pct  = 100;
      drop_pct   = 50;
      refuse_pct = 100;
      sf_pct     = 100;
      rf_pct     = 100;
      read_gap   = 30;
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle            = 0;
    traffic          = 1'b0;
    carry_mode       = 1'b0;
    tx_pair          = 1'b0;
    same_row         = 1'b0;
    rd_req           = 1'b0;
    rd_addr          = '0;
    read_max_latency = 0;
    reads_checked    = 0;
    events_sent      = 0;
    cnt              = '0;
    sf_stat          = '0;
    rf_stat          = '0;
    set_rates(test_name);
    reset_dut(5);

    unique case (test_name)
      "random", "burst": begin
        run_traffic(40_000);
        read_all();
      end
      "catchup": begin
        // a descriptor every four cycles for as long as a commit hold lasts
        run_traffic(2_000);
        desc_pct = 100;
        run_traffic(400);
        desc_pct = 52;
        run_traffic(2_000);
        read_all();
      end
      "rf_catchup": begin
        // the recovery statistics FIFO of sdr_frer empties its 64 entries back to back
        run_traffic(1_000);
        for (int i = 0; i < 64; i++) begin
          rf_queue.push_back('{valid: 1'b1, index: 9'(pick(0, NRCVY - 1)), incr: 8'(pick(1, 255)),
                               lost: 6'(pick(0, 63))});
        end
        run_traffic(1_000);
        read_all();
      end
      "tx_pair": begin
        tx_pair = 1'b1;
        run_traffic(20_000);
        read_all();
      end
      "row_gap": begin
        // One admission row again after 0 to 4 events of other rows, so
        // that the repeat meets every stage of the read-modify-write
        // pipeline. The idle slots keep the lane below the bank rate.
        desc_pct = 0;
        ing_pct  = 0;
        run_traffic(100);
        for (int i = 0; i < 400; i++) begin
          adm_queue.push_back(drop_event(0, 14));
          for (int j = 1; j <= i % 5; j++) adm_queue.push_back(drop_event(2 * j, 14));
          adm_queue.push_back(drop_event(0, 14));
          repeat (4) adm_queue.push_back('0);
        end
        run_traffic(3_000);
        read_all();
      end
      "same_row": begin
        same_row = 1'b1;
        read_gap = 6;
        run_traffic(20_000);
        read_all();
      end
      "reset": begin
        run_traffic(5_000);
        traffic = 1'b1;
        repeat (pick(1, 50)) @(negedge clk);
        traffic = 1'b0;
        reset_dut(pick(1, 8));
        read_all();
        run_traffic(5_000);
        read_all();
      end
      "carry": begin
        // about 2^32 bytes on one receive row and two transmit rows
        carry_mode = 1'b1;
        read_gap   = 0;
        run_traffic(2_200_000);
        carry_mode = 1'b0;
        read_all();
        if (total[port_key(3, 1)] < 64'h1_0000_0000) fail("receive bytes stayed below 2^32");
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (learn_pulses != learn_sent) begin
      fail($sformatf("%0d learn failures sent, %0d reported", learn_sent, learn_pulses));
    end
    if (read_max_latency > 40) fail($sformatf("host read took %0d cycles", read_max_latency));
    $display("cnt %s: %0d events, %0d reads checked", test_name, events_sent, reads_checked);
    pass();
  end

endmodule
