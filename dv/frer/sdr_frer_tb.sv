// =============================================================================
// sdr_frer_tb.sv : unit testbench of sequence generation and recovery
// =============================================================================

`timescale 1ps / 1ps

module sdr_frer_tb;

  import sdr_pkg::*;
  import sdr_frer_tb_pkg::*;

  localparam sdr_cfg_t CFG = SDR_CFG_ZONE;
  localparam longint INCR_FS = 1_739_130;
  // The monotonic time starts at 0 with the reset, as the time base does,
  // because the latent test instants count from it.
  localparam longint MONO_BASE_NS = 0;
  localparam int SCAN_CYCLES = 2_048;
  localparam int INIT_LIMIT = 20_000;
  localparam int DRAIN_LIMIT = 20_000;

  // ===========================================================================
  // Clock and design under test
  // ===========================================================================

  logic            clk;
  logic            rst_n;
  logic            init_done;
  sdr_rcfg_t       rcfg;
  sdr_now_t        now;
  logic            in_valid;
  logic            in_ready;
  sdr_cdesc_t      in_desc;
  logic            out_valid;
  logic            out_ready;
  sdr_cdesc_t      out_desc;
  logic            stage_valid;
  logic            stage_ready;
  sdr_stage_t      stage;
  logic            stage_drop;
  logic            hrd_valid;
  logic            hrd_ready;
  sdr_tbl_rd_req_t hrd;
  logic            hrd_rsp_valid;
  sdr_tbl_rd_rsp_t hrd_rsp;
  sdr_stat_evt_t   rf_stat;
  sdr_cnt_evt_t    cnt;

  initial begin
    clk = 1'b0;
    forever begin
      #870 clk = 1'b1;
      #869 clk = 1'b0;
    end
  end

  sdr_frer #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done_o    (init_done),
      .rcfg_i         (rcfg),
      .now_i          (now),
      .in_valid_i     (in_valid),
      .in_ready_o     (in_ready),
      .in_i           (in_desc),
      .out_valid_o    (out_valid),
      .out_ready_i    (out_ready),
      .out_o          (out_desc),
      .stage_valid_i  (stage_valid),
      .stage_ready_o  (stage_ready),
      .stage_i        (stage),
      .stage_drop_i   (stage_drop),
      .hrd_valid_i    (hrd_valid),
      .hrd_ready_o    (hrd_ready),
      .hrd_i          (hrd),
      .hrd_rsp_valid_o(hrd_rsp_valid),
      .hrd_rsp_o      (hrd_rsp),
      .rf_stat_o      (rf_stat),
      .cnt_o          (cnt)
  );

  // ===========================================================================
  // Testbench state
  // ===========================================================================

  string                   test_name;
  int unsigned             seed;
  int                      errors;
  longint                  cycle;
  longint                  mono_fs;
  frer_model               model;

  sdr_cdesc_t              in_queue          [            $];
  sdr_cdesc_t              sent_desc         [            $];
  frer_verdict             sent_verdict      [            $];
  sdr_stage_t              stage_queue       [            $];
  sdr_tbl_rd_req_t         read_queue        [            $];
  bit              [127:0] read_data         [            $];
  int                      reads_open;
  int                      in_gap_percent;
  int                      out_stall_percent;
  longint                  frames_checked;
  longint                  last_out_cycle;
  bit                      stat_last_valid;
  longint                  stat_adjacent;

  longint                  stat_seen         [     NUM_RCVY] [    NUM_STATS];
  longint                  drops_seen        [SDR_MAX_PORTS] [SDR_NUM_DROPS];

  // numbers passed by each sequence recovery function since its last
  // take-any, for the no-second-pass check
  bit                      passed_once       [     NUM_RCVY] [bit             [15:0]];

  function automatic void error(string text);
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  // ===========================================================================
  // Pins, once per cycle
  // ===========================================================================

  function automatic longint mono_ns();
    return MONO_BASE_NS + mono_fs / 1_000_000;
  endfunction

  always @(posedge clk) begin
    cycle++;
    mono_fs += INCR_FS;
    now.mono  <= 64'(mono_ns());
    now.sched <= 64'(mono_ns());
    now.ns    <= SDR_NS_W'(mono_ns() % 1_000_000_000);
    now.sec   <= SDR_SEC_W'(mono_ns() / 1_000_000_000);
    now.step  <= 1'b0;

    if (!rst_n) begin
      in_valid    <= 1'b0;
      stage_valid <= 1'b0;
      hrd_valid   <= 1'b0;
      out_ready   <= 1'b0;
    end else begin
      // descriptors in
      if (in_valid && in_ready) begin
        accept(in_desc);
        void'(in_queue.pop_front());
      end
      if (!(in_valid && !in_ready)) begin
        if (in_queue.size() > 0 && !($urandom_range(99, 0) < in_gap_percent)) begin
          in_valid <= 1'b1;
          in_desc  <= in_queue[0];
        end else begin
          in_valid <= 1'b0;
          in_desc <= sdr_cdesc_t'({
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom
          });
        end
      end

      // descriptors out
      if (out_valid && out_ready) check_out(out_desc);
      out_ready <= !($urandom_range(99, 0) < out_stall_percent);

      // staging
      if (stage_valid && stage_ready) void'(stage_queue.pop_front());
      if (!(stage_valid && !stage_ready)) begin
        stage_valid <= stage_queue.size() > 0;
        if (stage_queue.size() > 0) stage <= stage_queue[0];
      end

      // host reads
      if (hrd_valid && hrd_ready) begin
        void'(read_queue.pop_front());
        reads_open++;
      end
      if (!(hrd_valid && !hrd_ready)) begin
        hrd_valid <= read_queue.size() > 0;
        if (read_queue.size() > 0) hrd <= read_queue[0];
      end
      if (hrd_rsp_valid) begin
        if (reads_open == 0) error("host read response with no read outstanding");
        else reads_open--;
        read_data.push_back(hrd_rsp.data);
      end

      // counters
      if (rf_stat.valid && stat_last_valid) stat_adjacent++;
      stat_last_valid = rf_stat.valid;
      if (rf_stat.valid) begin
        if (int'(rf_stat.index) >= NUM_RCVY) begin
          error($sformatf("recovery statistic for function %0d", rf_stat.index));
        end else begin
          for (int i = 0; i < NUM_STATS; i++) begin
            if (!rf_stat.incr[i]) continue;
            if (i == SDR_RF_LOST) stat_seen[rf_stat.index][i] += longint'(rf_stat.lost);
            else stat_seen[rf_stat.index][i]++;
          end
        end
      end
      if (cnt.valid && cnt.kind == SDR_EVT_DROP) drops_seen[cnt.port][int'(cnt.drop)]++;
    end
  end

  // ===========================================================================
  // Expected results
  // ===========================================================================

  function automatic void accept(sdr_cdesc_t in);
    frer_verdict verdict;
    if (in.desc.token) model.commit();
    verdict = model.process(in);
    sent_desc.push_back(in);
    sent_verdict.push_back(verdict);
  endfunction

  function automatic void check_out(sdr_cdesc_t out);
    sdr_cdesc_t  in;
    frer_verdict verdict;
    string       what;

    last_out_cycle = cycle;
    if (sent_desc.size() == 0) begin
      error("descriptor out with none in flight");
      return;
    end
    in      = sent_desc.pop_front();
    verdict = sent_verdict.pop_front();
    frames_checked++;
    what = $sformatf(
        "descriptor (token %0b, handle %0b/%0d, seq %0d)",
        in.desc.token,
        in.stream.handle_valid,
        in.stream.handle,
        in.desc.rtag_seq
    );

    if (out.desc != in.desc) begin
      error($sformatf("%s left with its descriptor changed", what));
      return;
    end
    if (out.stream.handle_valid != in.stream.handle_valid || out.stream.handle != in.stream.handle ||
        out.stream.ipv_valid != in.stream.ipv_valid || out.stream.ipv != in.stream.ipv) begin
      error($sformatf("%s left with its handle or IPV changed", what));
    end
    // functions that take any number again start a new record of numbers
    if (in.desc.token) begin
      foreach (verdict.fresh[i]) passed_once[verdict.fresh[i]].delete();
      return;
    end
    if (in.stream.drop) begin
      if (!out.stream.drop || out.stream.drop_reason != in.stream.drop_reason)
        error($sformatf(
              "%s dropped upstream left with drop %0b %s",
              what,
              out.stream.drop,
              out.stream.drop_reason.name()
              ));
      return;
    end
    if (out.stream.drop != verdict.drop ||
        (verdict.drop && out.stream.drop_reason != verdict.reason)) begin
      error($sformatf(
            "%s: drop %0b %s, expected %0b %s",
            what,
            out.stream.drop,
            out.stream.drop_reason.name(),
            verdict.drop,
            verdict.reason.name()
            ));
      return;
    end
    if (verdict.drop) return;
    if (out.stream.rtag_push != verdict.push || out.stream.rtag_pop != verdict.pop ||
        out.stream.rtag_rewrite != verdict.rewrite) begin
      error($sformatf(
            "%s: push %0b pop %0b rewrite %0b, expected %0b %0b %0b",
            what,
            out.stream.rtag_push,
            out.stream.rtag_pop,
            out.stream.rtag_rewrite,
            verdict.push,
            verdict.pop,
            verdict.rewrite
            ));
    end
    if ((verdict.push || verdict.rewrite) && out.stream.seq != verdict.seq) begin
      error($sformatf("%s: generated number %0d, expected %0d", what, out.stream.seq, verdict.seq));
    end
    if (out.stream.split_valid != verdict.split ||
        (verdict.split && out.stream.split_mask != verdict.split_mask)) begin
      error($sformatf(
            "%s: split %0b mask %03h, expected %0b %03h",
            what,
            out.stream.split_valid,
            out.stream.split_mask,
            verdict.split,
            verdict.split_mask
            ));
    end

    // no number passes one sequence recovery function twice
    if (in.desc.rtag && verdict.rcvy >= 0) begin
      int r = verdict.rcvy;
      if (verdict.restart) passed_once[r].delete();
      if (passed_once[r].exists(in.desc.rtag_seq)) begin
        error($sformatf("number %0d passed recovery function %0d twice", in.desc.rtag_seq, r));
      end
      passed_once[r][in.desc.rtag_seq] = 1'b1;
    end
  endfunction

  // Helpers and tests live in a class, because Verilator inlines every module
  // task into the initial block and the C++ then takes minutes to compile.
  class frer_tests;

    // ===========================================================================
    // Stimulus helpers
    // ===========================================================================

    task wait_cycles(int count);
      repeat (count) @(posedge clk);
    endtask

    function sdr_cdesc_t frame(int handle, bit has_tag, int seq, int port = 0,
                               bit has_handle = 1'b1);
      sdr_cdesc_t item;
      item = sdr_cdesc_t'({
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      });
      item.desc.token = 1'b0;
      item.desc.src_port = SDR_PORT_W'(port);
      item.desc.rtag = has_tag;
      item.desc.rtag_seq = 16'(seq);
      item.desc.rx_mono = 64'(mono_ns());
      item.desc.cpu_directed = 1'b0;
      item.stream = '0;
      item.stream.handle_valid = has_handle;
      item.stream.handle = SDR_HANDLE_W'(handle);
      return item;
    endfunction

    function void send(int handle, int seq, bit has_tag = 1'b1, int port = 0);
      in_queue.push_back(frame(handle, has_tag, seq, port));
    endfunction

    function void send_seqs(int handle, int seqs[$], int port = 0);
      foreach (seqs[i]) send(handle, seqs[i], 1'b1, port);
    endfunction

    // a numbered frame whose last beat was at a given monotonic time
    function void send_at(int handle, int seq, longint mono);
      sdr_cdesc_t item = frame(handle, 1'b1, seq);
      item.desc.rx_mono = 64'(mono);
      in_queue.push_back(item);
    endfunction

    function void stage_entry(int tbl, int index, bit [127:0] data);
      sdr_stage_t entry;
      entry.marker = 1'b0;
      entry.tbl    = SDR_TBL_SEL_W'(tbl);
      entry.index  = SDR_TBL_INDEX_W'(index);
      entry.data   = data;
      stage_queue.push_back(entry);
      model.stage(tbl, index, data);
    endfunction

    function void set_map(int handle, frer_map_t map);
      stage_entry(int'(SDR_TBL_FRER_MAP), handle, encode_map(map));
    endfunction

    function void set_rcvy(int index, frer_rcvy_cfg_t cfg);
      stage_entry(int'(SDR_TBL_RECOVERY), index, encode_rcvy(cfg));
    endfunction

    function void set_gen(int index, int next);
      stage_entry(int'(SDR_TBL_SEQGEN), index, encode_gen(16'(next)));
    endfunction

    function frer_map_t map_rcvy(int rcvy, int ind = -1);
      frer_map_t map = '{default: 0};
      map.rcvy_en = rcvy >= 0;
      map.rcvy    = rcvy < 0 ? 0 : rcvy;
      map.ind_en  = ind >= 0;
      map.ind     = ind < 0 ? 0 : ind;
      return map;
    endfunction

    function frer_rcvy_cfg_t vector(int history, int timeout_us = 0);
      frer_rcvy_cfg_t cfg = '{default: 0};
      cfg.valid            = 1'b1;
      cfg.history          = history;
      cfg.paths            = 2;
      cfg.reset_timeout_us = timeout_us;
      return cfg;
    endfunction

    function frer_rcvy_cfg_t match(int timeout_us = 0);
      frer_rcvy_cfg_t cfg = vector(1, timeout_us);
      cfg.match = 1'b1;
      return cfg;
    endfunction

    // the marker, then the token behind every frame already queued
    task commit();
      sdr_stage_t marker = '0;
      sdr_cdesc_t token;
      marker.marker = 1'b1;
      stage_queue.push_back(marker);
      model.mark();
      while (stage_queue.size() > 0) @(posedge clk);
      token = frame(0, 1'b0, 0, 0, 1'b0);
      token.desc.token = 1'b1;
      in_queue.push_back(token);
    endtask

    task drain();
      int quiet = 0;
      for (int i = 0; i < DRAIN_LIMIT; i++) begin
        @(posedge clk);
        quiet = (in_queue.size() == 0 && sent_desc.size() == 0 && stage_queue.size() == 0 &&
                 read_queue.size() == 0 && reads_open == 0) ? quiet + 1 : 0;
        if (quiet >= 16) return;
      end
      error($sformatf("no progress: %0d queued, %0d in flight", in_queue.size(), sent_desc.size()));
      finish();
    endtask

    task read_entry(int tbl, int index, output bit [127:0] data);
      sdr_tbl_rd_req_t request;
      request.tbl   = SDR_TBL_SEL_W'(tbl);
      request.index = SDR_TBL_INDEX_W'(index);
      read_queue.push_back(request);
      for (int i = 0; i < 200; i++) begin
        @(posedge clk);
        if (read_data.size() > 0) begin
          data = read_data.pop_front();
          return;
        end
      end
      error($sformatf("no response to the read of table %0d entry %0d", tbl, index));
      data = '0;
    endtask

    // RECOV_SEQ and TAKE_ANY as read back against the model
    task check_state(int r);
      bit [127:0] data;
      drain();
      read_entry(int'(SDR_TBL_RECOVERY), r, data);
      if (data[112] != model.take_any[r] || (!model.take_any[r] && data[111:96] != model.recov_seq[r])) begin
        error($sformatf(
              "function %0d reads RECOV_SEQ %0d TAKE_ANY %0b, expected %0d %0b",
              r,
              data[111:96],
              data[112],
              model.recov_seq[r],
              model.take_any[r]
              ));
      end
    endtask

    task check_gen(int g);
      bit [127:0] data;
      drain();
      read_entry(int'(SDR_TBL_SEQGEN), g, data);
      if (data[15:0] != model.next_seq[g]) begin
        error($sformatf(
              "generator %0d reads NEXT_SEQ %0d, expected %0d", g, data[15:0], model.next_seq[g]));
      end
    endtask

    // Counters of one function as worked out by hand from 6.6, against the
    // model and the unit. A value of -1 is not checked.
    task expect_counts(string part, int r, longint expected[NUM_STATS]);
      drain();
      wait_cycles(32);
      for (int i = 0; i < NUM_STATS; i++) begin
        if (expected[i] < 0) continue;
        if (model.stat[r][i] != expected[i] || stat_seen[r][i] != expected[i]) begin
          error($sformatf(
                "%s: function %0d counter %0d counts %0d (model %0d), expected %0d",
                part,
                r,
                i,
                stat_seen[r][i],
                model.stat[r][i],
                expected[i]
                ));
        end
      end
    endtask

    // RECOV_SEQ and TAKE_ANY read back against values worked out by hand
    task expect_state(string part, int r, bit take_any, int recov_seq);
      bit [127:0] data;
      check_state(r);
      read_entry(int'(SDR_TBL_RECOVERY), r, data);
      if (data[112] != take_any || (!take_any && data[111:96] != 16'(recov_seq))) begin
        error($sformatf(
              "%s: function %0d reads RECOV_SEQ %0d TAKE_ANY %0b, expected %0d %0b",
              part,
              r,
              data[111:96],
              data[112],
              recov_seq,
              take_any
              ));
      end
    endtask

    // every counter of every function and every FRER drop counter
    task check_counters();
      drain();
      wait_cycles(32);
      for (int r = 0; r < NUM_RCVY; r++) begin
        for (int i = 0; i < NUM_STATS; i++) begin
          if (stat_seen[r][i] != model.stat[r][i]) begin
            error($sformatf(
                  "function %0d counter %0d counts %0d, expected %0d",
                  r,
                  i,
                  stat_seen[r][i],
                  model.stat[r][i]
                  ));
          end
        end
      end
      for (int p = 0; p < SDR_MAX_PORTS; p++) begin
        for (int d = 0; d < SDR_NUM_DROPS; d++) begin
          if (drops_seen[p][d] != model.drops[p][d]) begin
            error($sformatf(
                  "port %0d drop %s counts %0d, expected %0d",
                  p,
                  sdr_drop_e'(d),
                  drops_seen[p][d],
                  model.drops[p][d]
                  ));
          end
        end
      end
    endtask

    // advances the time base by real cycles, so the background scan runs
    task idle_us(int us);
      wait_cycles(int'((longint'(us) * 1_000_000_000) / INCR_FS) + 1);
    endtask

    // ===========================================================================
    // Tests
    // ===========================================================================

    task test_vector();
      set_rcvy(0, vector(8));
      set_map(1, map_rcvy(0));
      commit();
      send_seqs(1, '{100, 101, 101, 103, 102, 102, 90, 200, 104, 111, 104, 105, 96, 97, 120, 112});
      check_state(0);
      for (int i = 0; i < 200; i++) send(1, 112 + $urandom_range(12, 0) - 4);
      check_state(0);
    endtask

    task test_match();
      set_rcvy(1, match());
      set_map(2, map_rcvy(1));
      commit();
      send_seqs(2, '{5, 5, 6, 8, 7, 7, 7, 9, 1000, 1000, 999, 65535, 0, 0});
      check_state(1);
      for (int i = 0; i < 200; i++) send(2, $urandom_range(20, 0));
      check_state(1);
    endtask

    task test_history();
      set_rcvy(2, vector(1));
      set_rcvy(3, vector(32));
      set_map(3, map_rcvy(2));
      set_map(4, map_rcvy(3));
      commit();
      send_seqs(3, '{40, 40, 41, 39, 40});
      send_seqs(4, '{1000, 1031, 1000, 1001, 1032, 1000, 1001, 1063, 1031, 1032, 1033, 1064});
      check_state(2);
      check_state(3);
      for (int i = 0; i < 300; i++) send(4, 1064 + i / 2 + $urandom_range(40, 0) - 33);
      check_state(3);
    endtask

    task test_wrap();
      set_rcvy(4, vector(16));
      set_map(5, map_rcvy(4));
      commit();
      send_seqs(5,
                '{
                    65530,
                    65532,
                    65531,
                    65535,
                    0,
                    65534,
                    65533,
                    65535,
                    2,
                    1,
                    0,
                    3,
                    65525,
                    65520,
                    10,
                    65531,
                    17
                });
      check_state(4);
      for (int i = 0; i < 300; i++) send(5, (65500 + i / 2 + $urandom_range(20, 0) - 15) % 65536);
      check_state(4);
    endtask

    task test_take_any();
      bit [127:0] data;
      read_entry(int'(SDR_TBL_RECOVERY), 5, data);
      if (!data[112]) error("function 5 does not take any number after reset");
      set_rcvy(5, vector(4));
      set_map(6, map_rcvy(5));
      commit();
      check_state(5);
      send_seqs(6, '{30000, 30001, 30001, 2});
      check_state(5);

      // unmapped in one commit, mapped again in a later one: take any number
      set_map(6, map_rcvy(-1));
      commit();
      send_seqs(6, '{12, 12});
      check_state(5);
      set_map(6, map_rcvy(5));
      commit();
      send_seqs(6, '{9, 10, 10, 30002});
      check_state(5);
    endtask

    task test_timeout();
      set_rcvy(6, vector(8, 10));
      set_map(7, map_rcvy(6));
      commit();
      send_seqs(7, '{1000, 1001});
      drain();
      idle_us(5);
      send(7, 5000);
      check_state(6);

      // a frame past the timeout finds the function reset
      idle_us(6);
      send_seqs(7, '{5000, 5001, 5001});
      check_state(6);
      check_counters();
    endtask

    task test_scan();
      set_rcvy(7, vector(8, 10));
      set_rcvy(8, match(12));
      set_map(8, map_rcvy(7));
      set_map(9, map_rcvy(8));
      commit();
      send_seqs(8, '{700, 701});
      send_seqs(9, '{300, 301});
      drain();

      // the background scan resets both and counts each expiry once
      idle_us(17);
      wait_cycles(SCAN_CYCLES);
      model.scan(mono_ns());
      check_state(7);
      check_state(8);
      check_counters();
      send_seqs(8, '{9000, 9001});
      send_seqs(9, '{20, 20});
      check_counters();
    endtask

    task test_latent();
      frer_rcvy_cfg_t single;
      frer_rcvy_cfg_t both;
      longint         seen;

      single                  = vector(16);
      single.latent_en        = 1'b1;
      single.latent_diff      = 4;
      single.latent_period_ms = 1;
      both                    = single;
      both.paths              = 3;
      set_rcvy(9, single);
      set_rcvy(10, both);
      set_map(10, map_rcvy(9));
      set_map(11, map_rcvy(10));
      set_map(12, map_rcvy(10));
      commit();
      drain();

      // one path only on function 9, every number on two of three paths of
      // function 10, which the test sees as a balanced split
      for (int s = 0; s < 30; s++) begin
        send(10, s);
        send(11, s);
        send(12, s);
        send(12, s);
      end
      drain();
      idle_us(2_200);

      // The test instant is free, so a burst may be split over two tests.
      seen = stat_seen[9][SDR_RF_LATENT_ERRORS];
      if (seen < 1 || seen > 2)
        error($sformatf("function 9 counts %0d latent errors, expected 1 or 2", seen));
      model.stat[9][SDR_RF_LATENT_ERRORS] = seen;
      check_counters();
    endtask

    task test_individual();
      set_rcvy(11, match());
      set_rcvy(12, match());
      set_rcvy(13, vector(16));
      set_map(13, map_rcvy(13, 11));
      set_map(14, map_rcvy(13, 12));
      commit();
      for (int s = 0; s < 100; s++) begin
        int path = $urandom_range(1, 0);
        send(13 + path, s);
        if ($urandom_range(3, 0) == 0) send(13 + path, s);
        send(14 - path, s);
        if ($urandom_range(5, 0) == 0) send(14 - path, s - $urandom_range(3, 0));
      end
      check_state(11);
      check_state(12);
      check_state(13);
      check_counters();
    endtask

    task test_generate();
      frer_map_t map;
      set_gen(0, 65533);
      set_gen(1, 77);
      map        = '{default: 0};
      map.gen_en = 1'b1;
      map.gen    = 0;
      set_map(15, map);
      set_map(16, map);
      map.pop = 1'b1;
      set_map(17, map);
      map     = '{default: 0};
      map.pop = 1'b1;
      set_map(18, map);
      map        = map_rcvy(14);
      map.gen_en = 1'b1;
      map.gen    = 1;
      map.pop    = 1'b1;
      set_map(19, map);
      set_rcvy(14, vector(8));
      commit();
      for (int i = 0; i < 12; i++) begin
        send(15 + i % 4, 500 + i, i % 3 != 0);
      end
      send_seqs(19, '{3, 4, 4, 5, 3, 6});
      check_gen(0);
      check_gen(1);

      // a generator written by a commit restarts at the written number
      set_gen(0, 10);
      commit();
      for (int i = 0; i < 6; i++) send(16, 0, i % 2);
      check_gen(0);
    endtask

    task test_split();
      frer_map_t map;
      map            = '{default: 0};
      map.split_en   = 1'b1;
      map.split_mask = 11'h305;
      set_map(20, map);
      map            = map_rcvy(15);
      map.split_en   = 1'b1;
      map.split_mask = 11'h0F0;
      set_map(21, map);
      set_rcvy(15, vector(4));
      commit();
      for (int i = 0; i < 20; i++) begin
        send(20, i);
        send(21, i / 2, i % 5 != 0, i % 11);
      end
      in_queue.push_back(frame(0, 1'b1, 3, 2, 1'b0));
      check_counters();
    endtask

    task test_back_to_back();
      set_rcvy(16, vector(8));
      set_rcvy(17, match());
      set_map(22, map_rcvy(16));
      set_map(23, map_rcvy(17));
      commit();
      drain();
      in_gap_percent    = 0;
      out_stall_percent = 0;
      for (int i = 0; i < 400; i++) begin
        int s = i / 2 + $urandom_range(2, 0);
        send(22 + (i / 8) % 2, s, 1'b1, i % 11);
        if (i % 3 == 0) send(22 + (i / 8) % 2, s, 1'b1, i % 11);
      end
      drain();
      check_counters();
      in_gap_percent    = 20;
      out_stall_percent = 20;
    endtask

    // rewrites of a mapped function keep its history, whatever changes
    task test_commit();
      frer_rcvy_cfg_t cfg;
      set_rcvy(18, vector(8));
      set_map(24, map_rcvy(18));
      set_map(25, map_rcvy(18));
      commit();
      send_seqs(24, '{100, 101, 102, 103, 104, 105, 106, 107});
      drain();

      // shorter history: the newest numbers stay seen
      cfg = vector(4);
      set_rcvy(18, cfg);
      commit();
      send_seqs(25, '{107, 106, 105, 104, 103, 108});
      check_state(18);

      // longer history: the new positions count as seen
      set_rcvy(18, vector(16));
      commit();
      send_seqs(25, '{108, 107, 104, 100, 95, 109});
      check_state(18);

      // a third path mapped to it, with frames on both sides of the token
      send_seqs(24, '{110, 111});
      set_map(26, map_rcvy(18));
      commit();
      send_seqs(26, '{110, 111, 112});
      send_seqs(25, '{112, 113});
      check_state(18);

      // moved to another function that was never mapped: that one takes any
      set_rcvy(19, vector(8));
      set_map(26, map_rcvy(19));
      commit();
      send_seqs(26, '{4000, 4000, 4001});
      check_state(18);
      check_state(19);

      // parameters and handles rewritten in one commit
      cfg = vector(12, 500);
      set_rcvy(18, cfg);
      set_map(25, map_rcvy(-1));
      set_map(27, map_rcvy(18));
      commit();
      send_seqs(27, '{113, 112, 114, 102});
      check_state(18);
      check_counters();
    endtask

    // entries behind the last marker are dropped by a host reset
    task test_stage_drop();
      set_rcvy(20, vector(8));
      set_map(28, map_rcvy(20));
      commit();
      drain();
      set_map(28, map_rcvy(-1));
      set_gen(2, 999);
      while (stage_queue.size() > 0) @(posedge clk);
      @(posedge clk);
      stage_drop <= 1'b1;
      @(posedge clk);
      stage_drop <= 1'b0;
      model.drop_staged();
      set_gen(3, 55);
      commit();
      send_seqs(28, '{1, 2, 2});
      check_gen(2);
      check_gen(3);
      check_state(20);
    endtask

    // A drop held for a whole host reset meets a commit of a full staging
    // FIFO. The entries ahead of the marker land, the one behind it is
    // dropped, a write offered meanwhile waits for the drop to end, and the
    // frames behind the token pass while the drop is still held.
    task test_stage_drop_commit();
      sdr_stage_t marker = '0;
      sdr_cdesc_t token;
      set_rcvy(20, vector(8));
      set_map(28, map_rcvy(20));
      for (int g = 0; g < 61; g++) set_gen(g, 1000 + g);
      marker.marker = 1'b1;
      stage_queue.push_back(marker);
      model.mark();
      set_gen(100, 4321);
      while (stage_queue.size() > 0) @(posedge clk);
      @(posedge clk);
      stage_drop <= 1'b1;
      model.drop_staged();
      token = frame(0, 1'b0, 0, 0, 1'b0);
      token.desc.token = 1'b1;
      in_queue.push_back(token);
      send_seqs(28, '{1, 2, 2, 3});
      set_gen(101, 77);
      repeat (600) @(posedge clk);
      if (stage_queue.size() != 1) error("staged write taken while the drop was held");
      if (in_queue.size() != 0 || sent_desc.size() != 0) begin
        error($sformatf(
              "%0d frames queued and %0d in flight after 600 cycles of drop",
              in_queue.size(),
              sent_desc.size()
              ));
      end
      stage_drop <= 1'b0;
      commit();
      for (int g = 0; g < 61; g++) check_gen(g);
      check_gen(100);
      check_gen(101);
      check_state(20);
    endtask

    // Mixed runs switch functions between vector and match recovery and add
    // individual recovery by a neighbouring function.
    function frer_rcvy_cfg_t pick_config(int f, bit mixed);
      if (mixed) return $urandom_range(2, 0) == 0 ? match() : vector($urandom_range(32, 1));
      return f % 3 == 2 ? match() : vector($urandom_range(32, 2));
    endfunction

    function frer_map_t pick_map(int f, int functions[4], bit mixed);
      if (mixed && $urandom_range(1, 0)) return map_rcvy(functions[f], functions[(f+1)%4]);
      return map_rcvy(functions[f]);
    endfunction

    // Numbered frames on up to four paths, with delays, duplicates and losses,
    // while commits rewrite the functions and the map.
    task test_random(bit mixed = 1'b0);
      int functions[4] = '{21, 22, 23, 24};
      int next[4];
      out_stall_percent = 30;
      for (int f = 0; f < 4; f++) begin
        set_rcvy(functions[f], f % 3 == 2 ? match() : vector($urandom_range(32, 2)));
        for (int path = 0; path < 3; path++) set_map(32 + 3 * f + path, map_rcvy(functions[f]));
        next[f] = $urandom_range(65535, 0);
      end
      commit();
      for (int round = 0; round < 30; round++) begin
        for (int i = 0; i < 40; i++) begin
          int f = $urandom_range(3, 0);
          int paths = 2 + f % 2;
          int base = next[f];
          for (int path = 0; path < paths; path++) begin
            int s = base;
            if ($urandom_range(9, 0) == 0) continue;
            if ($urandom_range(7, 0) == 0) s = base - $urandom_range(6, 1);
            send(32 + 3 * f + path, s & 16'hFFFF, $urandom_range(19, 0) != 0, path);
          end
          next[f] = (base + ($urandom_range(9, 0) == 0 ? 2 : 1)) & 16'hFFFF;

          // a frame the stream filter already dropped passes untouched
          if ($urandom_range(15, 0) == 0) begin
            sdr_cdesc_t item;
            item                    = frame(32 + 3 * f, 1'b1, base);
            item.stream.drop        = 1'b1;
            item.stream.drop_reason = SDR_DROP_METER;
            in_queue.push_back(item);
          end
        end
        if ($urandom_range(2, 0) == 0) begin
          int f = $urandom_range(3, 0);
          case ($urandom_range(
              2, 0
          ))
            0: set_rcvy(functions[f], pick_config(f, mixed));
            1: set_map(32 + 3 * f + $urandom_range(2, 0), pick_map(f, functions, mixed));
            default: set_map(32 + 3 * f + 2, map_rcvy($urandom_range(1, 0) ? functions[f] : -1));
          endcase
          commit();
        end
        wait_cycles($urandom_range(200, 0));
      end
      for (int f = 0; f < 4; f++) check_state(functions[f]);
      check_counters();
    endtask


    // Every table reads its reset value after a reset from random state, and
    // every function takes any number when it is first mapped.
    task test_init();
      bit [127:0] data;
      for (int h = 0; h < NUM_HANDLES; h++) begin
        read_entry(int'(SDR_TBL_FRER_MAP), h, data);
        if (data != '0) error($sformatf("map entry %0d reads %032h after reset", h, data));
      end
      for (int g = 0; g < NUM_GEN; g++) begin
        read_entry(int'(SDR_TBL_SEQGEN), g, data);
        if (data[15:0] != '0)
          error($sformatf("generator %0d reads %0d after reset", g, data[15:0]));
      end
      for (int r = 0; r < NUM_RCVY; r++) begin
        read_entry(int'(SDR_TBL_RECOVERY), r, data);
        if (data[95:0] != '0 || !data[112]) begin
          error($sformatf("recovery function %0d reads %032h after reset", r, data));
        end
      end

      // every function mapped once, 32 functions a commit
      for (int r = 0; r < NUM_RCVY; r++) begin
        set_rcvy(r, vector(4, 20));
        set_map(r, map_rcvy(r));
        if (r % 32 == 31) commit();
      end
      for (int r = 0; r < NUM_RCVY; r++) send_seqs(r, '{r * 7, r * 7, r * 7 + 1});
      drain();
      for (int r = 0; r < NUM_RCVY; r += 17) check_state(r);
    endtask

    // A reset in mid-traffic leaves every table and function as after the
    // first reset, whatever state the functions had.
    task test_reset_mid();
      for (int r = 0; r < 32; r++) begin
        set_rcvy(r, vector(8, 50));
        set_map(r, map_rcvy(r));
      end
      commit();
      for (int r = 0; r < 32; r++) set_gen(r, 1000 + r);
      for (int r = 0; r < 32; r++) set_map(100 + r, map_rcvy(r, r));
      commit();
      for (int i = 0; i < 300; i++) send(i % 32 + 100 * (i % 2), 500 + i / 4);
      wait_cycles(400);

      rst_n <= 1'b0;
      in_queue.delete();
      stage_queue.delete();
      read_queue.delete();
      wait_cycles(4);
      sent_desc.delete();
      sent_verdict.delete();
      read_data.delete();
      reads_open = 0;
      model.reset();
      foreach (stat_seen[r, i]) stat_seen[r][i] = 0;
      foreach (drops_seen[p, d]) drops_seen[p][d] = 0;
      foreach (passed_once[r]) passed_once[r].delete();
      rst_n <= 1'b1;
      wait_cycles(2);
      for (int i = 0; i < INIT_LIMIT && init_done !== 1'b1; i++) @(posedge clk);
      if (init_done !== 1'b1) error("init_done did not rise after the second reset");
      test_init();
    endtask

    // Recovery events of back-to-back frames on two functions meet, at one
    // millisecond boundary, the reset and latent test of every other function.
    // Every counter must still match, with no two events in adjacent cycles.
    task test_stat_catchup();
      frer_rcvy_cfg_t cfg;
      longint         boundary_ns;
      int             seq = 0;

      cfg                  = vector(8, 20);
      cfg.latent_en        = 1'b1;
      cfg.latent_diff      = 0;
      cfg.latent_period_ms = 1;
      set_rcvy(0, vector(8));
      set_rcvy(1, vector(16));
      set_map(300, map_rcvy(1, 0));
      for (int r = 2; r < NUM_RCVY; r++) begin
        set_rcvy(r, cfg);
        set_map(r, map_rcvy(r));
        if (r % 32 == 31) commit();
      end
      commit();
      drain();
      boundary_ns = (mono_ns() / 1_000_000 + 1) * 1_000_000;

      // one frame on every other function, so each times out at the boundary
      while (mono_ns() < boundary_ns - 20_000 - 2_000) @(posedge clk);
      in_gap_percent    = 0;
      out_stall_percent = 0;
      for (int r = 2; r < NUM_RCVY; r++) send(r, 9000 + r);
      drain();
      while (mono_ns() < boundary_ns - 10_000) @(posedge clk);
      stat_adjacent = 0;

      // frames on functions 0 and 1 across the boundary, one every 4 cycles
      while (mono_ns() < boundary_ns + 30_000) begin
        if (in_queue.size() < 4) begin
          send(300, seq);
          seq++;
        end
        @(posedge clk);
      end
      drain();
      idle_us(20);
      model.scan(mono_ns());
      for (int r = 2; r < NUM_RCVY; r++) model.latent_test(r);
      check_counters();
      if (stat_adjacent != 0) begin
        error($sformatf("rf_stat carried events in adjacent cycles %0d times", stat_adjacent));
      end
      in_gap_percent    = 20;
      out_stall_percent = 20;
    endtask

    // The first latent test falls on the LATENT_PERIOD-th millisecond
    // boundary after the commit, and later tests every period after that.
    task test_latent_first();
      frer_rcvy_cfg_t cfg;
      longint         boundary_ns;

      cfg                  = vector(8);
      cfg.latent_en        = 1'b1;
      cfg.latent_diff      = 0;
      cfg.latent_period_ms = 1;
      set_rcvy(40, cfg);
      set_map(40, map_rcvy(40));
      cfg.latent_period_ms = 2;
      set_rcvy(41, cfg);
      set_map(41, map_rcvy(41));
      commit();
      drain();
      boundary_ns = (mono_ns() / 1_000_000 + 1) * 1_000_000;

      // one frame each before the first boundary: D = 1 at the first test
      while (mono_ns() < boundary_ns - 50_000) @(posedge clk);
      send(40, 7);
      send(41, 7);
      while (mono_ns() < boundary_ns + 10_000) @(posedge clk);
      model.latent_test(40);
      check_counters();

      // function 41 has its first test one period later, and function 40
      // finds nothing new at its second
      while (mono_ns() < boundary_ns + 1_010_000) @(posedge clk);
      model.latent_test(40);
      model.latent_test(41);
      check_counters();
    endtask

    // ===========================================================================
    // Cases found by the recovery models
    // ===========================================================================

    // Vector to match: a number vector recovery passed out of order passes
    // again under match recovery, and the way back marks the history seen.
    task test_match_switch();
      frer_rcvy_cfg_t cfg = vector(3);
      set_rcvy(30, cfg);
      set_map(40, map_rcvy(30));
      set_map(41, map_rcvy(30));
      commit();
      send_seqs(40, '{1, 0});
      expect_counts("before the switch", 30, '{2, 0, 0, 0, 1, 0, 0, 0});

      cfg.match   = 1'b1;
      cfg.history = 1;
      set_rcvy(30, cfg);
      commit();
      send_seqs(41, '{0});
      expect_state("after the switch to match", 30, 1'b0, 0);
      expect_counts("after the switch to match", 30, '{3, 0, 0, 0, 2, 0, 0, 0});
      send_seqs(41, '{0});
      expect_counts("same number under match", 30, '{3, 1, 0, 0, 2, 0, 0, 0});

      set_rcvy(30, vector(3));
      commit();
      send_seqs(40, '{0, 65535, 65534, 1});
      expect_state("after the switch to vector", 30, 1'b0, 1);
      expect_counts("after the switch to vector", 30, '{4, 4, 0, 0, 2, 0, 0, 0});
    endtask

    // Match to vector: every position counts as seen after the switch.
    task test_vector_switch();
      frer_rcvy_cfg_t cfg = match();
      cfg.history = 4;
      set_rcvy(31, cfg);
      set_map(42, map_rcvy(31));
      commit();
      send_seqs(42, '{10, 12});
      expect_state("match", 31, 1'b0, 12);
      set_rcvy(31, vector(4));
      commit();
      send_seqs(42, '{11, 9, 12, 13});
      expect_state("after the switch", 31, 1'b0, 13);
      expect_counts("after the switch", 31, '{3, 3, 0, 0, 1, 0, 0, 0});
    endtask

    // A function that takes any number after a commit is not reset by its
    // timeout, from the scan or from a frame.
    task test_idle_take_any();
      set_rcvy(32, vector(8, 5));
      set_map(43, map_rcvy(32));
      commit();
      send_seqs(43, '{1});
      drain();
      set_map(43, map_rcvy(-1));
      commit();
      drain();
      set_map(43, map_rcvy(32));
      commit();
      expect_state("mapped again", 32, 1'b1, 0);
      idle_us(20);
      send_seqs(43, '{7});
      expect_state("after the idle time", 32, 1'b0, 7);
      expect_counts("after the idle time", 32, '{2, 0, 0, 0, 0, 0, 0, 0});

      // the timeout runs again once a frame has passed
      idle_us(6);
      wait_cycles(SCAN_CYCLES);
      model.scan(mono_ns());
      expect_state("after the timeout", 32, 1'b1, 0);
      expect_counts("after the timeout", 32, '{2, 0, 0, 0, 0, 0, 1, 0});
    endtask

    // One handle moved between two functions and back, and left unmapped
    // for one commit. Each function it lands on had no mapped handle before
    // the commit, so every run far from the last one passes whole.
    task test_remap();
      int first = 100;
      set_rcvy(34, vector(8));
      set_rcvy(35, vector(8));
      set_map(46, map_rcvy(34));
      commit();
      for (int step = 0; step < 5; step++) begin
        for (int n = 0; n < 8; n++) send_seqs(46, '{first + n, first + n});
        drain();
        case (step)
          0:       set_map(46, map_rcvy(35));
          1:       set_map(46, map_rcvy(34));
          2:       set_map(46, map_rcvy(-1));
          3:       set_map(46, map_rcvy(35));
          default: set_map(46, map_rcvy(34));
        endcase
        commit();
        first += 3000;
      end
      for (int n = 0; n < 8; n++) send_seqs(46, '{first + n, first + n});
      drain();
      expect_state("after the last move", 34, 1'b0, first + 7);
    endtask

    // Individual recovery on one handle and sequence recovery on another,
    // both on one function, back to back.
    task test_lanes();
      set_rcvy(33, vector(8));
      set_map(44, map_rcvy(-1, 33));
      set_map(45, map_rcvy(33));
      commit();
      drain();
      in_gap_percent    = 0;
      out_stall_percent = 0;
      send(44, 5);
      send(45, 5);
      send(44, 6);
      send(45, 6);
      send(45, 6);
      expect_counts("lanes", 33, '{2, 3, 0, 1, 0, 0, 0, 0});
      if (model.drops[0][int'(SDR_DROP_FRER_DUP)] != 3) begin
        error($sformatf(
              "lanes: model counts %0d duplicates at port 0, expected 3",
              model.drops[0][int'(SDR_DROP_FRER_DUP)]
              ));
      end
      in_gap_percent    = 20;
      out_stall_percent = 20;
    endtask

    // IND and RCVY on one function: a frame passed by the first finds its
    // own number in the second.
    task test_same_function();
      set_rcvy(34, vector(8));
      set_map(46, map_rcvy(34, 34));
      commit();
      drain();
      in_gap_percent    = 0;
      out_stall_percent = 0;
      send_seqs(46, '{3, 4});
      send(46, 5, 1'b0);
      expect_counts("same function", 34, '{2, 2, 0, 1, 0, 2, 0, 0});
      in_gap_percent    = 20;
      out_stall_percent = 20;
    endtask

    // Rogue frames behind other traffic reach a function just as its
    // timeout runs out, while the scan may visit it. Either the first frame
    // or the scan resets it, and the reset is counted once.
    task test_scan_race();
      longint passed_ns;
      set_rcvy(35, vector(8, 2));
      set_map(47, map_rcvy(35));
      set_map(48, map_rcvy(-1));
      commit();
      drain();
      in_gap_percent    = 0;
      out_stall_percent = 0;
      passed_ns         = mono_ns();
      send_at(47, 100, passed_ns);
      drain();
      while (mono_ns() < passed_ns + 2_003) @(posedge clk);
      for (int k = 0; k < 130; k++) begin
        send(47, 150 + 50 * k);
        for (int i = 0; i < 3; i++) send(48, k);
        wait_cycles(8);
      end
      expect_counts("scan race", 35, '{2, 0, 129, 0, 0, 0, 1, 0});
      in_gap_percent    = 20;
      out_stall_percent = 20;
    endtask

  endclass

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic finish();
    if (errors == 0) $display("TEST PASSED %s frer seed=%0d", test_name, seed);
    else $display("TEST FAILED %s frer seed=%0d (%0d errors)", test_name, seed, errors);
    $display("FIGURE frer_descriptors_checked_%s frer %0d.00", test_name, frames_checked);
    $finish;
  endtask

  initial begin
    frer_tests tests;
    if (!$value$plusargs("test=%s", test_name)) test_name = "vector";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    model             = new();
    in_gap_percent    = 20;
    out_stall_percent = 20;
    rcfg              = '0;
    rcfg.rtag_etype   = SDR_RTAG_ETYPE_DEFAULT;
    stage_drop        = 1'b0;
    rst_n             = 1'b0;
    #1;
    repeat (10) @(posedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < INIT_LIMIT && init_done !== 1'b1; i++) @(posedge clk);
    if (init_done !== 1'b1) begin
      error("init_done did not rise after reset");
      finish();
    end

    tests = new();
    case (test_name)
      "vector":            tests.test_vector();
      "match":             tests.test_match();
      "history":           tests.test_history();
      "wrap":              tests.test_wrap();
      "take_any":          tests.test_take_any();
      "timeout":           tests.test_timeout();
      "scan":              tests.test_scan();
      "latent":            tests.test_latent();
      "individual":        tests.test_individual();
      "generate":          tests.test_generate();
      "split":             tests.test_split();
      "back_to_back":      tests.test_back_to_back();
      "commit":            tests.test_commit();
      "stage_drop":        tests.test_stage_drop();
      "stage_drop_commit": tests.test_stage_drop_commit();
      "random":            tests.test_random();
      "random_mixed":      tests.test_random(1'b1);
      "match_switch":      tests.test_match_switch();
      "vector_switch":     tests.test_vector_switch();
      "idle_take_any":     tests.test_idle_take_any();
      "remap":             tests.test_remap();
      "lanes":             tests.test_lanes();
      "same_function":     tests.test_same_function();
      "scan_race":         tests.test_scan_race();
      "init":              tests.test_init();
      "reset_mid":         tests.test_reset_mid();
      "stat_catchup":      tests.test_stat_catchup();
      "latent_first":      tests.test_latent_first();
      default:             error($sformatf("unknown test %s", test_name));
    endcase
    tests.check_counters();
    finish();
  end

endmodule
