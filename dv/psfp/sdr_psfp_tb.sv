// =============================================================================
// sdr_psfp_tb.sv : sdr_psfp unit testbench with filter and meter model
// =============================================================================

module sdr_psfp_tb;
  import sdr_pkg::*;

  localparam sdr_cfg_t CFG = SDR_CFG_ZONE;
  localparam int unsigned FILTERS = 8;
  localparam int unsigned METERS = 6;
  int unsigned ns_per_cycle = 100;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic init_done;
  sdr_now_t now;
  logic in_valid;
  logic in_ready;
  sdr_cdesc_t in_desc;
  logic out_valid;
  logic out_ready;
  sdr_cdesc_t out_desc;
  logic stage_valid;
  logic stage_ready;
  sdr_stage_t stage;
  logic hrd_valid;
  logic hrd_ready;
  sdr_tbl_rd_req_t hrd;
  logic hrd_rsp_valid;
  sdr_tbl_rd_rsp_t hrd_rsp;
  sdr_commit_evt_t commit;
  logic ureg_valid;
  logic ureg_ready;
  sdr_ureg_req_t ureg;
  logic ureg_rsp_valid;
  sdr_ureg_rsp_t ureg_rsp;
  sdr_bank_stat_t bank_stat;
  logic blocked;
  sdr_stat_evt_t sf_stat;
  sdr_cnt_evt_t cnt;

  sdr_psfp #(
      .CFG(CFG)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done_o     (init_done),
      .rcfg_i          ('0),
      .now_i           (now),
      .in_valid_i      (in_valid),
      .in_ready_o      (in_ready),
      .in_i            (in_desc),
      .out_valid_o     (out_valid),
      .out_ready_i     (out_ready),
      .out_o           (out_desc),
      .stage_valid_i   (stage_valid),
      .stage_ready_o   (stage_ready),
      .stage_i         (stage),
      .stage_drop_i    (1'b0),
      .hrd_valid_i     (hrd_valid),
      .hrd_ready_o     (hrd_ready),
      .hrd_i           (hrd),
      .hrd_rsp_valid_o (hrd_rsp_valid),
      .hrd_rsp_o       (hrd_rsp),
      .commit_i        (commit),
      .host_fence_i    (1'b0),
      .ureg_valid_i    (ureg_valid),
      .ureg_ready_o    (ureg_ready),
      .ureg_i          (ureg),
      .ureg_rsp_valid_o(ureg_rsp_valid),
      .ureg_rsp_o      (ureg_rsp),
      .stat_o          (bank_stat),
      .blocked_o       (blocked),
      .sf_stat_o       (sf_stat),
      .cnt_o           (cnt)
  );

  // time base: schedule and monotonic time advance together, and a step
  // moves the schedule time only
  bit step_req = 1'b0;
  logic [63:0] step_ns = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now.sched <= now.sched + 64'(ns_per_cycle) + (step_req ? step_ns : '0);
      now.mono  <= now.mono + 64'(ns_per_cycle);
      now.step  <= step_req;
      step_req = 1'b0;
    end
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    bit valid;
    int unsigned max_sdu;
    bit block_oversize;
    bit gate_en;
    int unsigned gate;
    bit meter_en;
    int unsigned meter;
    bit blocked;
  } filter_m;

  typedef struct {
    bit valid;
    bit coupling;
    bit drop_yellow;
    bit mark_red_en;
    longint unsigned cir;
    longint unsigned eir;
    longint unsigned cbs;
    longint unsigned ebs;
    logic [127:0] tc;
    logic [127:0] te;
    logic [63:0] last;
    bit red;
  } meter_m;

  filter_m flt[FILTERS];
  meter_m mtr[METERS];
  // A meter made valid takes the monotonic time at which the unit applies its
  // write, which the ports do not show. The time is taken from the meter's
  // state write and checked to lie between the token's entry and exit. Until
  // a frame has updated the meter, no later commit rewrites it.
  bit fresh_unused[METERS];
  logic [63:0] fresh_mono[METERS];
  logic [63:0] token_in_mono;
  logic [63:0] token_out_mono;
  int unsigned tokens_out = 0;

  typedef struct {
    sdr_cdesc_t desc;
    bit drop;
    sdr_drop_e reason;
    bit check;
    bit yellow;
    bit free;
    bit ipv_valid;
    int unsigned ipv;
  } expect_t;

  // a frame that may meet a realigning gate has a second accepted outcome
  typedef struct {
    sdr_stat_evt_t evt;
    bit has_alt;
    sdr_stat_evt_t alt;
  } stat_x;

  typedef struct {
    sdr_cnt_evt_t evt;
    bit optional;
  } cnt_x;

  expect_t expect_q[$];
  stat_x stat_q[$];
  cnt_x cnt_q[$];
  int errors = 0;
  int realign_seen = 0;
  int ipv_seen = 0;
  int steps_seen = 0;
  always @(posedge clk) if (now.step) steps_seen++;
  int frames_checked = 0;
  int colour_seen[3];
  int reason_seen[SDR_NUM_DROPS];

  function automatic logic [127:0] filter_data(input filter_m f);
    logic [127:0] d;
    d = '0;
    d[11:0] = 12'(f.max_sdu);
    d[12] = f.block_oversize;
    d[16] = f.gate_en;
    d[31:24] = 8'(f.gate);
    d[40:32] = 9'(f.meter);
    d[44] = f.meter_en;
    d[63] = f.valid;
    return d;
  endfunction

  function automatic logic [127:0] meter_data(input meter_m m);
    logic [127:0] d;
    d = '0;
    d[23:0] = 24'(m.cir);
    d[24] = m.coupling;
    d[25] = m.drop_yellow;
    d[26] = m.mark_red_en;
    d[31] = m.valid;
    d[55:32] = 24'(m.eir);
    d[87:64] = 24'(m.cbs);
    d[119:96] = 24'(m.ebs);
    return d;
  endfunction

  // 6.4: one frame of L bytes at monotonic time t; returns 0 green, 1 yellow, 2 red
  function automatic int meter_frame(int unsigned index, logic [63:0] t, int unsigned len);
    logic [127:0] dt;
    logic [127:0] c;
    logic [127:0] o;
    logic [127:0] e;
    logic [127:0] cap_c;
    logic [127:0] cap_e;
    logic [127:0] n;
    int colour;
    fresh_unused[index] = 1'b0;
    dt = (t > mtr[index].last) ? 128'(t - mtr[index].last) : '0;
    if (t > mtr[index].last) mtr[index].last = t;
    cap_c = 128'(mtr[index].cbs) * 8 * 1_000_000;
    cap_e = 128'(mtr[index].ebs) * 8 * 1_000_000;
    c = mtr[index].tc + 128'(mtr[index].cir) * dt;
    o = '0;
    if (c > cap_c) begin
      o = c - cap_c;
      c = cap_c;
    end
    mtr[index].tc = c;
    e = mtr[index].te + 128'(mtr[index].eir) * dt + (mtr[index].coupling ? o : '0);
    mtr[index].te = (e > cap_e) ? cap_e : e;
    n = 128'(len) * 8 * 1_000_000;
    if (mtr[index].red) begin
      colour = 2;
    end else if (n <= mtr[index].tc) begin
      mtr[index].tc -= n;
      colour = 0;
    end else if (n <= mtr[index].te) begin
      mtr[index].te -= n;
      colour = 1;
    end else begin
      colour = 2;
    end
    if (colour == 2 && mtr[index].mark_red_en) mtr[index].red = 1'b1;
    return colour;
  endfunction

  // stream gate model: one gate runs a list from its change time, every other
  // gate stays at the reset state (disabled, open)
  typedef struct {
    bit open;
    bit ipv_valid;
    int unsigned ipv;
    int unsigned interval;
  } gentry_m;

  int unsigned model_gate = 3;
  bit gate_on = 1'b0;
  logic [63:0] gate_tc;
  logic [63:0] gate_cycle;
  gentry_m gate_list[$];
  // a second list takes over at gate_tc2, after the first one is stretched
  // or cut there by the cycle-time extension rule of 8.7
  bit gate2_on = 1'b0;
  logic [63:0] gate_ext;
  logic [63:0] gate_tc2;
  logic [63:0] gate_done2;
  logic [63:0] gate_cycle2;
  gentry_m gate_list2[$];
  // frames with rx_sched in this window may meet a realigning gate
  logic [63:0] free_from = '1;
  logic [63:0] free_to = '0;

  function automatic void list_state(input gentry_m list[$], input logic [63:0] cycle,
                                     input logic [63:0] pos, output bit open, output bit ipv_valid,
                                     output int unsigned ipv);
    logic [63:0] start;
    start = 0;
    foreach (list[i]) begin
      if (pos >= start && (pos < start + list[i].interval || i == list.size() - 1)) begin
        open = list[i].open;
        ipv_valid = list[i].ipv_valid;
        ipv = list[i].ipv;
        return;
      end
      start += list[i].interval;
    end
  endfunction

  function automatic void gate_state(input int unsigned gate, input logic [63:0] t, output bit open,
                                     output bit ipv_valid, output int unsigned ipv);
    logic [63:0] last_start;
    open = 1'b1;
    ipv_valid = 1'b0;
    ipv = 0;
    if (gate != model_gate || !gate_on || t < gate_tc) return;
    if (gate2_on && t >= gate_tc2) begin
      list_state(gate_list2, gate_cycle2, (t - gate_tc2) % gate_cycle2, open, ipv_valid, ipv);
      return;
    end
    last_start = gate_tc + ((gate2_on ? gate_tc2 : t) - gate_tc) / gate_cycle * gate_cycle;
    if (gate2_on && t >= last_start && gate_tc2 - last_start < gate_ext && last_start > gate_tc &&
        last_start > gate_done2) begin
      // stretched: the entry in force before the last boundary holds
      list_state(gate_list, gate_cycle, gate_cycle - 1, open, ipv_valid, ipv);
      return;
    end
    list_state(gate_list, gate_cycle, (t - gate_tc) % gate_cycle, open, ipv_valid, ipv);
  endfunction

  // 6.2 in order
  function automatic expect_t model_frame(input sdr_cdesc_t d);
    expect_t x;
    int colour;
    x.desc   = d;
    x.drop   = 1'b0;
    x.reason = SDR_DROP_NONE;
    x.yellow = 1'b0;
    x.check  = d.stream.handle_valid && !d.desc.cpu_directed && !d.stream.drop;
    if (!x.check || !flt[d.stream.handle].valid) return x;
    if (flt[d.stream.handle].blocked) begin
      x.drop   = 1'b1;
      x.reason = SDR_DROP_BLOCKED;
      return x;
    end
    if (flt[d.stream.handle].max_sdu != 0 && d.desc.len > flt[d.stream.handle].max_sdu) begin
      x.drop   = 1'b1;
      x.reason = SDR_DROP_MAX_SDU;
      if (flt[d.stream.handle].block_oversize) flt[d.stream.handle].blocked = 1'b1;
      return x;
    end
    if (flt[d.stream.handle].gate_en) begin
      bit open;
      bit ipv_valid;
      int unsigned ipv;
      gate_state(flt[d.stream.handle].gate, d.desc.rx_sched, open, ipv_valid, ipv);
      x.free = (d.desc.rx_sched >= free_from && d.desc.rx_sched < free_to);
      if (!open) begin
        x.drop   = 1'b1;
        x.reason = SDR_DROP_GATE_CLOSED;
        return x;
      end
      x.ipv_valid = ipv_valid;
      x.ipv = ipv;
    end
    if (flt[d.stream.handle].meter_en && mtr[flt[d.stream.handle].meter].valid) begin
      colour = meter_frame(flt[d.stream.handle].meter, d.desc.rx_mono, d.desc.len);
      colour_seen[colour]++;
      if (colour == 2 || (colour == 1 && mtr[flt[d.stream.handle].meter].drop_yellow)) begin
        x.drop   = 1'b1;
        x.reason = SDR_DROP_METER;
      end else if (colour == 1) begin
        x.yellow = 1'b1;
      end
    end
    return x;
  endfunction

  // 10.3: a commit write of a filter or meter
  function automatic void model_write_filter(int unsigned index, filter_m f);
    flt[index] = f;
    flt[index].blocked = 1'b0;
  endfunction

  // the meters as they were before the commit being applied
  meter_m mtr_before[METERS];

  function automatic void model_write_meter(int unsigned index, meter_m m, logic [63:0] mono);
    logic [127:0] cap_c;
    logic [127:0] cap_e;
    cap_c = 128'(m.cbs) * 8 * 1_000_000;
    cap_e = 128'(m.ebs) * 8 * 1_000_000;
    // several writes to one index in a commit act as the last one alone
    if (m.valid && !mtr_before[index].valid) begin
      m.tc = cap_c;
      m.te = cap_e;
      m.last = mono;
      fresh_unused[index] = 1'b1;
    end else begin
      m.tc   = (mtr_before[index].tc > cap_c) ? cap_c : mtr_before[index].tc;
      m.te   = (mtr_before[index].te > cap_e) ? cap_e : mtr_before[index].te;
      m.last = mtr_before[index].last;
    end
    m.red = 1'b0;
    mtr[index] = m;
  endfunction

  // ===========================================================================
  // Drivers
  // ===========================================================================

  // drivers keep their own queues, so back-to-back transfers hold valid high
  sdr_stage_t stage_pend[$];
  sdr_cdesc_t desc_pend [$];

  always @(posedge clk) begin
    if (!stage_valid || stage_ready) begin
      if (stage_pend.size() != 0) begin
        stage <= stage_pend.pop_front();
        stage_valid <= 1'b1;
      end else begin
        stage_valid <= 1'b0;
      end
    end
    if (!in_valid || in_ready) begin
      if (desc_pend.size() != 0) begin
        in_desc  <= desc_pend.pop_front();
        in_valid <= 1'b1;
      end else begin
        in_valid <= 1'b0;
      end
    end
  end

  task automatic stage_put(input logic marker, input logic [1:0] tbl, input int unsigned index,
                           input logic [127:0] data);
    stage_pend.push_back('{marker: marker, tbl: tbl, index: 16'(index), data: data});
  endtask

  int unsigned seq = 0;

  task automatic send_desc(input sdr_cdesc_t d);
    desc_pend.push_back(d);
    while (desc_pend.size() > 2) @(posedge clk);
  endtask

  function automatic sdr_cdesc_t random_frame(input int unsigned handles);
    sdr_cdesc_t d;
    d = '0;
    d.desc.src_port = 4'($urandom_range(0, 10));
    d.desc.len = 12'($urandom_range(60, 1522));
    d.desc.head = 13'(seq);
    d.desc.da = {$urandom, $urandom};
    d.desc.rx_sched = now.sched - 64'($urandom_range(0, 300));
    d.desc.rx_mono = now.mono - 64'($urandom_range(0, 600));
    d.desc.cpu_directed = ($urandom_range(0, 30) == 0);
    d.stream.handle_valid = ($urandom_range(0, 10) != 0);
    d.stream.handle = 9'($urandom_range(0, handles - 1));
    if ($urandom_range(0, 40) == 0) begin
      d.stream.drop = 1'b1;
      d.stream.drop_reason = SDR_DROP_NO_DEST;
    end
    seq++;
    return d;
  endfunction

  task automatic send_frame(input sdr_cdesc_t d);
    expect_t x;
    x = model_frame(d);
    expect_q.push_back(x);
    if (x.check) begin
      sdr_stat_evt_t s;
      sdr_stat_evt_t alt;
      s = '0;
      s.valid = 1'b1;
      s.index = d.stream.handle;
      s.incr[SDR_SF_MATCHING] = 1'b1;
      s.incr[SDR_SF_PASSING] = !x.drop;
      s.incr[SDR_SF_SDU_DROPS] = x.drop &&
          (x.reason == SDR_DROP_MAX_SDU || x.reason == SDR_DROP_BLOCKED);
      s.incr[SDR_SF_GATE_DROPS] = x.drop &&
          (x.reason == SDR_DROP_GATE_CLOSED || x.reason == SDR_DROP_GATE_REALIGN);
      s.incr[SDR_SF_METER_DROPS] = x.drop && x.reason == SDR_DROP_METER;
      s.incr[SDR_SF_YELLOW] = x.yellow;
      alt = '0;
      alt.valid = 1'b1;
      alt.index = d.stream.handle;
      alt.incr[SDR_SF_MATCHING] = 1'b1;
      alt.incr[SDR_SF_GATE_DROPS] = 1'b1;
      stat_q.push_back('{evt: s, has_alt: x.free, alt: alt});
    end
    if (x.free && !x.drop) begin
      cnt_q.push_back('{
                      evt: '{
                          valid: 1'b1,
                          kind: SDR_EVT_DROP,
                          drop: SDR_DROP_GATE_REALIGN,
                          port: d.desc.src_port,
                          bytes: d.desc.len
                      },
                      optional: 1'b1});
    end
    if (x.drop) begin
      cnt_q.push_back('{
                      evt: '{
                          valid: 1'b1,
                          kind: SDR_EVT_DROP,
                          drop: x.reason,
                          port: d.desc.src_port,
                          bytes: d.desc.len
                      },
                      optional: 1'b0});
      if (x.free) begin
        cnt_q[$].optional = 1'b1;
        cnt_q.push_back('{
                        evt: '{
                            valid: 1'b1,
                            kind: SDR_EVT_DROP,
                            drop: SDR_DROP_GATE_REALIGN,
                            port: d.desc.src_port,
                            bytes: d.desc.len
                        },
                        optional: 1'b1});
      end
      reason_seen[x.reason]++;
    end
    send_desc(d);
  endtask

  // a commit: token in, staged entries applied before any frame behind it
  task automatic send_token();
    sdr_cdesc_t d;
    expect_t x;
    d = '0;
    d.desc.token = 1'b1;
    x.desc = d;
    x.drop = 1'b0;
    x.reason = SDR_DROP_NONE;
    x.check = 1'b0;
    x.yellow = 1'b0;
    x.free = 1'b0;
    x.ipv_valid = 1'b0;
    x.ipv = 0;
    expect_q.push_back(x);
    send_desc(d);
  endtask

  // ===========================================================================
  // Monitors
  // ===========================================================================

  // commit window and the apply time of every meter made valid
  always @(posedge clk) begin
    if (rst_n && in_valid && in_ready && in_desc.desc.token) begin
      token_in_mono <= now.mono;
    end
    if (rst_n && out_valid && out_ready && out_desc.desc.token) begin
      token_out_mono <= now.mono;
      tokens_out <= tokens_out + 1;
    end
    if (rst_n && u_dut.u_meter.cw_fresh) begin
      fresh_mono[u_dut.u_meter.cw_index_q] <= now.mono;
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      if (expect_q.size() == 0) begin
        $error("unexpected output descriptor");
        errors++;
      end else begin
        expect_t x;
        sdr_cdesc_t want;
        x = expect_q.pop_front();
        want = x.desc;
        if (x.drop) begin
          want.stream.drop = 1'b1;
          want.stream.drop_reason = x.reason;
        end else if (x.ipv_valid) begin
          want.stream.ipv_valid = 1'b1;
          want.stream.ipv = 3'(x.ipv);
          ipv_seen++;
        end
        if (x.free && out_desc.stream.drop && out_desc.stream.drop_reason == SDR_DROP_GATE_REALIGN) begin
          want = out_desc;
          realign_seen++;
        end
        if (out_desc !== want) begin
          $error(
              "frame %0d: drop %0b reason %0d, expected drop %0b reason %0d (rx_sched %0d, now %0d)",
              x.desc.desc.head, out_desc.stream.drop, out_desc.stream.drop_reason,
              want.stream.drop, want.stream.drop_reason, x.desc.desc.rx_sched, now.sched);
          errors++;
        end
        frames_checked++;
      end
    end
    if (rst_n && sf_stat.valid) begin
      if (stat_q.size() == 0 ||
          !(sf_stat === stat_q[0].evt || (stat_q[0].has_alt && sf_stat === stat_q[0].alt))) begin
        $error("filter statistic %p, expected %p", sf_stat, stat_q.size() ? stat_q[0].evt : '0);
        errors++;
      end
      if (stat_q.size()) void'(stat_q.pop_front());
    end
    if (rst_n && cnt.valid) begin
      while (cnt_q.size() != 0 && cnt_q[0].optional && cnt !== cnt_q[0].evt) begin
        void'(cnt_q.pop_front());
      end
      if (cnt_q.size() == 0 || cnt !== cnt_q[0].evt) begin
        $error("drop count %p, expected %p", cnt, cnt_q.size() ? cnt_q[0].evt : '0);
        errors++;
      end
      if (cnt_q.size()) void'(cnt_q.pop_front());
      // a drop of a frame with two outcomes stands for both of its entries
      while (cnt_q.size() != 0 && cnt_q[0].optional && cnt_q[0].evt.drop == SDR_DROP_GATE_REALIGN &&
             cnt_q[0].evt.port == cnt.port && cnt_q[0].evt.bytes == cnt.bytes) begin
        void'(cnt_q.pop_front());
      end
    end
  end

  // output backpressure
  bit ready_always = 1'b0;
  always @(posedge clk) out_ready <= ready_always || ($urandom_range(0, 3) != 0);

  // ===========================================================================
  // Latency monitor
  // ===========================================================================

  // cycles from the first cycle a descriptor is offered to the first cycle
  // it is offered at the output, in order
  longint unsigned cycle = 0;
  longint unsigned arrive_q[$];
  bit in_held = 1'b0;
  bit out_held = 1'b0;
  bit lat_on = 1'b0;
  int lat_min = 1_000_000;
  int lat_max = 0;
  int lat_count = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n && in_valid && !in_held) arrive_q.push_back(cycle);
    in_held = in_valid && !in_ready;
    if (rst_n && out_valid && !out_held && arrive_q.size() != 0) begin
      int lat;
      lat = int'(cycle - arrive_q.pop_front());
      if (lat_on) begin
        if (lat < lat_min) lat_min = lat;
        if (lat > lat_max) lat_max = lat;
        lat_count++;
      end
    end
    out_held = out_valid && !out_ready;
  end

  // ===========================================================================
  // Host reads
  // ===========================================================================

  task automatic host_read(input logic [1:0] tbl, input int unsigned index,
                           output logic [127:0] data);
    hrd_valid <= 1'b1;
    hrd <= '{tbl: tbl, index: 16'(index)};
    @(posedge clk);
    while (!hrd_ready) @(posedge clk);
    hrd_valid <= 1'b0;
    while (!hrd_rsp_valid) @(posedge clk);
    data = hrd_rsp.data;
  endtask

  task automatic check_tables();
    logic [127:0] data;
    logic [127:0] want;
    for (int i = 0; i < FILTERS; i++) begin
      host_read(SDR_TBL_FILTER, i, data);
      want = filter_data(flt[i]);
      want[96] = flt[i].blocked;
      if (data !== want) begin
        $error("filter %0d reads %h, expected %h", i, data, want);
        errors++;
      end
    end
    for (int i = 0; i < METERS; i++) begin
      host_read(SDR_TBL_METER, i, data);
      want = meter_data(mtr[i]);
      want[127] = mtr[i].red;
      if (data !== want) begin
        $error("meter %0d reads %h, expected %h", i, data, want);
        errors++;
      end
    end
  endtask

  // ===========================================================================
  // Unit registers
  // ===========================================================================

  task automatic ureg_access(input logic write, input logic [19:0] addr, input logic [31:0] wdata,
                             output sdr_ureg_rsp_t rsp);
    ureg_valid <= 1'b1;
    ureg <= '{write: write, addr: addr, wdata: wdata};
    @(posedge clk);
    while (!ureg_ready) @(posedge clk);
    ureg_valid <= 1'b0;
    while (!ureg_rsp_valid) @(posedge clk);
    rsp = ureg_rsp;
    @(posedge clk);
  endtask

  task automatic ureg_expect(input logic write, input logic [19:0] addr, input logic [31:0] wdata,
                             input sdr_ureg_err_e err, input logic bad_write,
                             input logic check_data, input logic [31:0] rdata);
    sdr_ureg_rsp_t rsp;
    ureg_access(write, addr, wdata, rsp);
    if (rsp.err !== err || rsp.bad_write !== bad_write || (check_data && rsp.rdata !== rdata)) begin
      $error(
          "unit register %s %h: err %0d bad_write %0b data %h, expected err %0d bad_write %0b data %h",
          write ? "write" : "read", addr, rsp.err, rsp.bad_write, rsp.rdata, err, bad_write, rdata);
      errors++;
    end
  endtask

  function automatic logic [19:0] gate_reg(input int unsigned gate, input int unsigned offset);
    return 20'h60000 + 20'(gate * 'h80 + offset);
  endfunction

  function automatic logic [19:0] list_reg(input bit oper, input int unsigned gate,
                                           input int unsigned entry, input int unsigned word);
    return (oper ? 20'hE0000 : 20'hC0000) + 20'(gate * 'h200 + entry * 8 + word * 4);
  endfunction

  task automatic gate_status_expect(input int unsigned gate, input logic [31:0] mask,
                                    input logic [31:0] value);
    sdr_ureg_rsp_t rsp;
    ureg_access(1'b0, gate_reg(gate, 'h40), '0, rsp);
    if ((rsp.rdata & mask) !== value) begin
      $error("gate %0d GATE_STATUS %h, expected %h under mask %h", gate, rsp.rdata, value, mask);
      errors++;
    end
  endtask

  // ===========================================================================
  // Configuration
  // ===========================================================================

  function automatic filter_m random_filter();
    filter_m f;
    f.valid = ($urandom_range(0, 7) != 0);
    f.max_sdu = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(100, 1600);
    f.block_oversize = ($urandom_range(0, 5) == 0);
    f.gate_en = ($urandom_range(0, 1) == 0);
    f.gate = $urandom_range(0, 255);
    f.meter_en = ($urandom_range(0, 4) != 0);
    f.meter = $urandom_range(0, METERS - 1);
    f.blocked = 1'b0;
    return f;
  endfunction

  function automatic meter_m random_meter();
    meter_m m;
    m = '{default: '0};
    m.valid = ($urandom_range(0, 5) != 0);
    m.coupling = $urandom_range(0, 1);
    m.drop_yellow = ($urandom_range(0, 3) == 0);
    m.mark_red_en = ($urandom_range(0, 7) == 0);
    m.cir = $urandom_range(1000, 8_000_000);
    m.eir = $urandom_range(0, 8_000_000);
    m.cbs = $urandom_range(1500, 12000);
    m.ebs = $urandom_range(0, 12000);
    if ($urandom_range(0, 9) == 0) m.cbs = $urandom_range(0, 16_777_215);
    if ($urandom_range(0, 9) == 0) m.cir = $urandom_range(0, 16_777_215);
    return m;
  endfunction

  // stage a random set of writes, with repeats of one index, then commit
  task automatic commit_random(input int unsigned writes, input bit fresh_meters_allowed);
    filter_m f[$];
    meter_m m[$];
    int unsigned fi[$];
    int unsigned mi[$];
    bit is_meter[$];
    int unsigned fresh[$];
    int unsigned tokens_before;
    for (int w = 0; w < writes; w++) begin
      if ($urandom_range(0, 1)) begin
        filter_m nf;
        int unsigned idx;
        nf  = random_filter();
        idx = $urandom_range(0, FILTERS - 1);
        stage_put(1'b0, SDR_TBL_FILTER, idx, filter_data(nf));
        f.push_back(nf);
        fi.push_back(idx);
        is_meter.push_back(1'b0);
      end else begin
        meter_m nm;
        int unsigned idx;
        nm  = random_meter();
        idx = $urandom_range(0, METERS - 1);
        if (!fresh_meters_allowed && nm.valid && !mtr[idx].valid) nm.valid = 1'b0;
        if (fresh_unused[idx]) continue;
        stage_put(1'b0, SDR_TBL_METER, idx, meter_data(nm));
        m.push_back(nm);
        mi.push_back(idx);
        is_meter.push_back(1'b1);
      end
    end
    stage_put(1'b1, '0, 0, '0);
    tokens_before = tokens_out;
    send_token();
    // the model applies the writes in order when the token passes
    mtr_before = mtr;
    fresh.delete();
    foreach (is_meter[k]) begin
      if (is_meter[k]) begin
        int unsigned idx;
        idx = mi.pop_front();
        model_write_meter(idx, m.pop_front(), now.mono);
        if (fresh_unused[idx]) fresh.push_back(idx);
      end else begin
        model_write_filter(fi.pop_front(), f.pop_front());
      end
    end
    if (fresh.size() == 0) return;

    // a fresh meter's last update time is known once the token has left
    while (tokens_out == tokens_before) @(posedge clk);
    foreach (fresh[k]) begin
      if (fresh_mono[fresh[k]] < token_in_mono || fresh_mono[fresh[k]] > token_out_mono) begin
        $error("meter %0d made valid at %0d, outside the commit from %0d to %0d", fresh[k],
               fresh_mono[fresh[k]], token_in_mono, token_out_mono);
        errors++;
      end
      mtr[fresh[k]].last = fresh_mono[fresh[k]];
    end
  endtask

  task automatic wait_idle();
    while (expect_q.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // ===========================================================================
  // Stream gate test
  // ===========================================================================

  task automatic gate_frames(input int unsigned count, input int unsigned gap);
    for (int f = 0; f < count; f++) begin
      sdr_cdesc_t d;
      d = random_frame(1);
      d.stream.handle_valid = 1'b1;
      d.stream.drop = 1'b0;
      d.desc.cpu_directed = 1'b0;
      send_frame(d);
      repeat ($urandom_range(gap / 2, gap)) @(posedge clk);
    end
  endtask

  task automatic gate_test();
    filter_m f;
    gentry_m e;
    logic [63:0] done_time;
    logic [63:0] ref_time;
    int unsigned list_len;
    sdr_ureg_rsp_t rsp;

    wait_idle();
    ns_per_cycle = 2;

    // filter 0 uses gate 3 and nothing else
    f = '{default: '0};
    f.valid = 1'b1;
    f.gate_en = 1'b1;
    f.gate = model_gate;
    stage_put(1'b0, SDR_TBL_FILTER, 0, filter_data(f));
    stage_put(1'b1, '0, 0, '0);
    send_token();
    mtr_before = mtr;
    model_write_filter(0, f);
    wait_idle();

    gate_status_expect(model_gate, 32'h0000_0107, 32'h0000_0100);

    // value checks and RO registers
    ureg_expect(1'b1, gate_reg(model_gate, 'h04), 65, SDR_UREG_BAD_VALUE, 1'b0, 1'b0, '0);
    ureg_expect(1'b1, gate_reg(model_gate, 'h10), 1_000_000_000, SDR_UREG_BAD_VALUE, 1'b0, 1'b0,
                '0);
    ureg_expect(1'b1, gate_reg(model_gate, 'h20), 1, SDR_UREG_OK, 1'b1, 1'b0, '0);
    ureg_expect(1'b1, gate_reg(model_gate, 'h1C), 1, SDR_UREG_UNMAPPED, 1'b0, 1'b0, '0);
    ureg_expect(1'b1, list_reg(0, model_gate, 0, 1), 9_999, SDR_UREG_OK, 1'b0, 1'b0, '0);
    ureg_expect(1'b1, list_reg(0, model_gate, 0, 0), 1, SDR_UREG_BAD_VALUE, 1'b0, 1'b0, '0);

    // admin bank: a random list of 2 to 5 entries
    list_len = $urandom_range(2, 5);
    gate_list.delete();
    gate_cycle = 0;
    for (int i = 0; i < list_len; i++) begin
      e.open = (i % 2 == 0) ? 1'b1 : $urandom_range(0, 1);
      e.ipv_valid = $urandom_range(0, 1);
      e.ipv = $urandom_range(0, 7);
      e.interval = $urandom_range(10_000, 40_000);
      gate_list.push_back(e);
      gate_cycle += e.interval;
      ureg_expect(1'b1, list_reg(0, model_gate, i, 1), e.interval, SDR_UREG_OK, 1'b0, 1'b0, '0);
      ureg_expect(1'b1, list_reg(0, model_gate, i, 0), {e.ipv[2:0], e.ipv_valid, 3'b000, e.open},
                  SDR_UREG_OK, 1'b0, 1'b0, '0);
    end
    // the cycle cuts the last entry short
    gate_cycle -= gate_list[$].interval / 2;
    ureg_expect(1'b1, gate_reg(model_gate, 'h04), list_len, SDR_UREG_OK, 1'b0, 1'b0, '0);
    gate_ext = 0;
    ureg_expect(1'b1, gate_reg(model_gate, 'h08), 5_000, SDR_UREG_OK, 1'b0, 1'b0, '0);
    ureg_expect(1'b1, gate_reg(model_gate, 'h00), 32'h3, SDR_UREG_OK, 1'b0, 1'b0, '0);
    repeat (2) @(posedge clk);
    if (bank_stat.bad_bank !== 1'b1) begin
      $error("bad_bank low for a cycle time of 5,000 ns");
      errors++;
    end
    ureg_expect(1'b1, gate_reg(model_gate, 'h08), gate_cycle, SDR_UREG_OK, 1'b0, 1'b0, '0);
    unique case ($urandom_range(
        0, 2
    ))
      0: gate_ext = 0;
      1: gate_ext = gate_cycle / 2;
      default: gate_ext = gate_cycle;
    endcase
    ureg_expect(1'b1, gate_reg(model_gate, 'h0C), gate_ext, SDR_UREG_OK, 1'b0, 1'b0, '0);
    repeat (2) @(posedge clk);
    if (bank_stat.bad_bank !== 1'b0) begin
      $error("bad_bank high for a good bank");
      errors++;
    end
    ureg_expect(1'b0, gate_reg(model_gate, 'h08), '0, SDR_UREG_OK, 1'b0, 1'b1, gate_cycle);
    ureg_expect(1'b0, list_reg(0, model_gate, 1, 1), '0, SDR_UREG_OK, 1'b0, 1'b1,
                gate_list[1].interval);
    gate_status_expect(model_gate, 32'h0000_0007, 32'h0000_0004);

    // commit: latch, then done
    gate_frames(20, 40);
    @(posedge clk);
    commit <= '{latch: 1'b1, done: 1'b0, done_time: '0};
    @(posedge clk);
    commit <= '0;
    repeat (3) @(posedge clk);
    gate_status_expect(model_gate, 32'h0000_0007, 32'h0000_0001);
    ureg_expect(1'b1, gate_reg(model_gate, 'h0C), 7, SDR_UREG_LATCHED, 1'b0, 1'b0, '0);
    ureg_expect(1'b1, list_reg(0, model_gate, 0, 0), 1, SDR_UREG_LATCHED, 1'b0, 1'b0, '0);
    ureg_expect(1'b1, list_reg(0, model_gate, 0, 1), 20_000, SDR_UREG_LATCHED, 1'b0, 1'b0, '0);
    gate_frames(20, 40);
    done_time = now.sched;
    commit <= '{latch: 1'b0, done: 1'b1, done_time: done_time};
    ref_time = done_time + 64'(CFG.config_change_lead_ns);
    gate_tc  = ((ref_time + gate_cycle - 1) / gate_cycle) * gate_cycle;
    gate_on  = 1'b1;
    @(posedge clk);
    commit <= '0;
    $display("gate %0d: %0d entries, cycle %0d ns, change at %0d", model_gate, list_len,
             gate_cycle, gate_tc);

    // old state until Tc, then three cycles of the new list
    while (now.sched < gate_tc + 3 * gate_cycle) gate_frames(1, 200);
    ureg_expect(1'b0, gate_reg(model_gate, 'h44), '0, SDR_UREG_OK, 1'b0, 1'b1, gate_tc[31:0]);
    gate_status_expect(model_gate, 32'h0000_0007, 32'h0000_0000);
    ureg_expect(1'b0, gate_reg(model_gate, 'h28), '0, SDR_UREG_OK, 1'b0, 1'b1, gate_cycle);
    ureg_expect(1'b0, gate_reg(model_gate, 'h20), '0, SDR_UREG_OK, 1'b0, 1'b1, 32'h3);
    for (int i = 0; i < list_len; i++) begin
      ureg_expect(1'b0, list_reg(1, model_gate, i, 1), '0, SDR_UREG_OK, 1'b0, 1'b1,
                  gate_list[i].interval);
      ureg_expect(1'b0, list_reg(0, model_gate, i, 1), '0, SDR_UREG_OK, 1'b0, 1'b1,
                  gate_list[i].interval);
    end

    // a step back keeps the gate in its list, which realigns meanwhile
    free_from = '0;
    free_to   = '1;
    step_ns   = -64'(gate_cycle / 3);
    step_req  = 1'b1;
    @(posedge clk);
    gate_frames(40, 200);
    if (bank_stat.realign !== 1'b0) begin
      $error("stream gates still realigning 8,000 cycles after a step");
      errors++;
    end
    wait_idle();
    free_from = '1;
    free_to   = '0;
    while (now.sched < gate_tc + 5 * gate_cycle) gate_frames(1, 200);
    wait_idle();

    // a cancelled change leaves the running list alone
    ureg_expect(1'b1, gate_reg(model_gate, 'h00), 32'h2, SDR_UREG_OK, 1'b0, 1'b0, '0);
    commit <= '{latch: 1'b1, done: 1'b0, done_time: '0};
    @(posedge clk);
    commit <= '0;
    repeat (3) @(posedge clk);
    ureg_expect(1'b1, gate_reg(model_gate, 'h4C), 1, SDR_UREG_OK, 1'b0, 1'b0, '0);
    gate_status_expect(model_gate, 32'h0000_0007, 32'h0000_0000);
    commit <= '{latch: 1'b0, done: 1'b1, done_time: now.sched};
    @(posedge clk);
    commit <= '0;
    while (now.sched < gate_tc + 7 * gate_cycle) gate_frames(1, 200);
    wait_idle();

    // a second list replaces the first under its extension
    list_len = $urandom_range(1, 4);
    gate_list2.delete();
    gate_cycle2 = 0;
    for (int i = 0; i < list_len; i++) begin
      e.open = $urandom_range(0, 1);
      e.ipv_valid = $urandom_range(0, 1);
      e.ipv = $urandom_range(0, 7);
      e.interval = $urandom_range(10_000, 30_000);
      gate_list2.push_back(e);
      gate_cycle2 += e.interval;
      ureg_expect(1'b1, list_reg(0, model_gate, i, 1), e.interval, SDR_UREG_OK, 1'b0, 1'b0, '0);
      ureg_expect(1'b1, list_reg(0, model_gate, i, 0), {e.ipv[2:0], e.ipv_valid, 3'b000, e.open},
                  SDR_UREG_OK, 1'b0, 1'b0, '0);
    end
    ureg_expect(1'b1, gate_reg(model_gate, 'h04), list_len, SDR_UREG_OK, 1'b0, 1'b0, '0);
    ureg_expect(1'b1, gate_reg(model_gate, 'h08), gate_cycle2, SDR_UREG_OK, 1'b0, 1'b0, '0);
    ureg_expect(1'b1, gate_reg(model_gate, 'h00), 32'h3, SDR_UREG_OK, 1'b0, 1'b0, '0);
    commit <= '{latch: 1'b1, done: 1'b0, done_time: '0};
    @(posedge clk);
    commit <= '0;
    repeat (3) @(posedge clk);
    // The walker knows Tc at most 2,048 cycles after the commit, so a cycle
    // of the old list that starts before then may be stretched or not. The
    // commit is placed so that no such boundary occurs.
    forever begin
      logic [63:0] last_start;
      done_time  = now.sched + 64'(ns_per_cycle);
      ref_time   = done_time + 64'(CFG.config_change_lead_ns);
      gate_tc2   = ((ref_time + gate_cycle2 - 1) / gate_cycle2) * gate_cycle2;
      last_start = gate_tc + (gate_tc2 - gate_tc) / gate_cycle * gate_cycle;
      if (!(last_start > done_time - 64'(2 * ns_per_cycle) &&
            last_start <= done_time + 64'(2048 * ns_per_cycle)))
        break;
      @(posedge clk);
    end
    commit <= '{latch: 1'b0, done: 1'b1, done_time: now.sched};
    done_time  = now.sched;
    ref_time   = done_time + 64'(CFG.config_change_lead_ns);
    gate_tc2   = ((ref_time + gate_cycle2 - 1) / gate_cycle2) * gate_cycle2;
    gate_done2 = done_time;
    gate2_on   = 1'b1;
    @(posedge clk);
    commit <= '0;
    $display("gate %0d: second list of %0d entries, cycle %0d ns, change at %0d, extension %0d",
             model_gate, list_len, gate_cycle2, gate_tc2, gate_ext);
    while (now.sched < gate_tc2 + 3 * gate_cycle2) gate_frames(1, 150);
    wait_idle();
    gate_status_expect(model_gate, 32'h0000_0007, 32'h0000_0000);
    ureg_expect(1'b0, gate_reg(model_gate, 'h28), '0, SDR_UREG_OK, 1'b0, 1'b1, gate_cycle2);
    $display("gate test: %0d steps, %0d frames met a realigning gate after the step", steps_seen,
             realign_seen);
  endtask

  // ===========================================================================
  // Two lists back to back, with the second change placed on a given edge
  // ===========================================================================

  task automatic write_list(input gentry_m list[$], input logic [63:0] cycle,
                            input logic [63:0] ext, input logic [63:0] base);
    foreach (list[i]) begin
      ureg_expect(1'b1, list_reg(0, model_gate, i, 1), list[i].interval, SDR_UREG_OK, 1'b0, 1'b0,
                  '0);
      ureg_expect(1'b1, list_reg(0, model_gate, i, 0), {
                  list[i].ipv[2:0], list[i].ipv_valid, 3'b000, list[i].open}, SDR_UREG_OK, 1'b0,
                  1'b0, '0);
    end
    ureg_expect(1'b1, gate_reg(model_gate, 'h04), list.size(), SDR_UREG_OK, 1'b0, 1'b0, '0);
    ureg_expect(1'b1, gate_reg(model_gate, 'h08), 32'(cycle), SDR_UREG_OK, 1'b0, 1'b0, '0);
    ureg_expect(1'b1, gate_reg(model_gate, 'h0C), 32'(ext), SDR_UREG_OK, 1'b0, 1'b0, '0);
    ureg_expect(1'b1, gate_reg(model_gate, 'h10), 32'(base), SDR_UREG_OK, 1'b0, 1'b0, '0);
    ureg_expect(1'b1, gate_reg(model_gate, 'h00), 32'h3, SDR_UREG_OK, 1'b0, 1'b0, '0);
  endtask

  task automatic commit_gate(input logic [63:0] done_time);
    @(posedge clk);
    commit <= '{latch: 1'b1, done: 1'b0, done_time: '0};
    @(posedge clk);
    commit <= '0;
    repeat (3) @(posedge clk);
    while (now.sched < done_time || bank_stat.ref_wait) @(posedge clk);
    commit <= '{latch: 1'b0, done: 1'b1, done_time: now.sched};
    @(posedge clk);
    commit <= '0;
  endtask

  // The first list runs from its first cycle boundary after the lead. The
  // second is committed edge_lead ns before a boundary B of the first and
  // takes over at B + tc_offset, with the first list's extension ext.
  task automatic two_list_test(input gentry_m list1[$], input logic [63:0] cycle1,
                               input logic [63:0] ext, input gentry_m list2[$],
                               input logic [63:0] cycle2, input logic [63:0] edge_lead,
                               input logic [63:0] tc_offset);
    filter_m f;
    logic [63:0] done_time;
    logic [63:0] edge_time;
    sdr_ureg_rsp_t rsp;

    f = '{default: '0};
    f.valid = 1'b1;
    f.gate_en = 1'b1;
    f.gate = model_gate;
    stage_put(1'b0, SDR_TBL_FILTER, 0, filter_data(f));
    stage_put(1'b1, '0, 0, '0);
    send_token();
    mtr_before = mtr;
    model_write_filter(0, f);
    wait_idle();

    // first list from base 0
    gate_list  = list1;
    gate_cycle = cycle1;
    gate_ext   = ext;
    write_list(list1, cycle1, ext, 0);
    done_time = now.sched + 64'(ns_per_cycle);
    commit_gate(done_time);
    done_time = now.sched - 64'(ns_per_cycle);
    gate_tc   = ((done_time + 64'(CFG.config_change_lead_ns) + cycle1 - 1) / cycle1) * cycle1;
    gate_on   = 1'b1;
    while (now.sched < gate_tc + cycle1) gate_frames(1, 60);
    wait_idle();
    // the admin bank is refilled before it takes the second list
    do begin
      ureg_access(1'b0, gate_reg(model_gate, 'h40), '0, rsp);
    end while (rsp.rdata[0]);

    // second list, its change time set by its base
    edge_time = gate_tc + ((now.sched + edge_lead + 64'(CFG.config_change_lead_ns) - gate_tc +
                            cycle1 - 1) / cycle1) * cycle1;
    gate_list2 = list2;
    gate_cycle2 = cycle2;
    gate_tc2 = edge_time + tc_offset;
    write_list(list2, cycle2, 0, gate_tc2);
    done_time = edge_time - edge_lead;
    commit_gate(done_time);
    gate_done2 = now.sched - 64'(ns_per_cycle);
    gate2_on   = 1'b1;
    if (gate_tc2 < gate_done2 + 64'(CFG.config_change_lead_ns)) begin
      $error("test setup: change time %0d before the lead after %0d", gate_tc2, gate_done2);
      errors++;
    end
    $display("two lists: first from %0d, boundary %0d, commit %0d, change at %0d", gate_tc,
             edge_time, gate_done2, gate_tc2);
    while (now.sched < gate_tc2 + 2 * cycle2) gate_frames(1, 60);
    wait_idle();
  endtask

  // a change time exactly OPER_CYCLE_EXT after the boundary cuts the cycle
  // that starts there, and the walker learns it with that boundary in the
  // record
  task automatic ext_edge_test();
    gentry_m l1[$];
    gentry_m l2[$];
    ns_per_cycle = 2;
    l1.push_back('{open: 1'b1, ipv_valid: 1'b1, ipv: 2, interval: 10_000});
    l1.push_back('{open: 1'b0, ipv_valid: 1'b0, ipv: 0, interval: 10_000});
    l2.push_back('{open: 1'b1, ipv_valid: 1'b1, ipv: 6, interval: 30_000});
    two_list_test(l1, 50_000, 20_000, l2, 30_000, 30_000, 20_000);
  endtask

  // two intervals of 3,000 ns in a row, one cut by the cycle and one by the
  // change time, are both shown
  task automatic short_pair_test();
    gentry_m l1[$];
    gentry_m l2[$];
    ns_per_cycle = 1;
    l1.push_back('{open: 1'b1, ipv_valid: 1'b1, ipv: 1, interval: 10_000});
    l1.push_back('{open: 1'b0, ipv_valid: 1'b0, ipv: 0, interval: 10_000});
    l1.push_back('{open: 1'b1, ipv_valid: 1'b1, ipv: 5, interval: 10_000});
    l2.push_back('{open: 1'b0, ipv_valid: 1'b0, ipv: 0, interval: 10_000});
    l2.push_back('{open: 1'b1, ipv_valid: 1'b1, ipv: 3, interval: 10_000});
    two_list_test(l1, 23_000, 0, l2, 20_000, 60_000, 3_000);
  endtask

  // ===========================================================================
  // Pending changes of several gates across commits and a time step
  // ===========================================================================

  localparam int unsigned PEND_GATES = 3;
  localparam int unsigned REFILL_CYCLES = 1_024;

  logic [63:0] pend_cycle[PEND_GATES] = '{64'd10_000, 64'd12_000, 64'd15_000};
  logic [63:0] pend_tc[PEND_GATES];

  function automatic logic [63:0] next_boundary(input logic [63:0] t, input logic [63:0] cycle);
    return ((t + cycle - 1) / cycle) * cycle;
  endfunction

  task automatic write_still(input int unsigned gate, input logic [63:0] cycle, input bit open);
    gentry_m list[$];
    list.push_back('{open: open, ipv_valid: 1'b0, ipv: 0, interval: 32'(cycle)});
    model_gate = gate;
    write_list(list, cycle, 0, 0);
  endtask

  // Every gate must read PENDING until its change time and clear it within
  // the refill time after it. A read takes a few cycles, which the upper
  // bound allows for.
  task automatic pending_watch(input int unsigned first_gate);
    sdr_ureg_rsp_t rsp;
    bit done[PEND_GATES];
    int unsigned left;
    logic [63:0] limit;
    foreach (done[i]) done[i] = 1'b0;
    left = PEND_GATES;
    while (left != 0) begin
      for (int i = 0; i < PEND_GATES; i++) begin
        if (done[i]) continue;
        ureg_access(1'b0, gate_reg(first_gate + i, 'h40), '0, rsp);
        limit = pend_tc[i] + 64'((REFILL_CYCLES + 16) * ns_per_cycle);
        if (!rsp.rdata[0]) begin
          if (now.sched < pend_tc[i]) begin
            $error("gate %0d leaves PENDING at %0d, before its change time %0d", first_gate + i,
                   now.sched, pend_tc[i]);
            errors++;
          end
          $display("gate %0d leaves PENDING %0d ns after its change time", first_gate + i,
                   now.sched - pend_tc[i]);
          done[i] = 1'b1;
          left--;
        end else if (now.sched > limit) begin
          ureg_access(1'b0, gate_reg(first_gate + i, 'h44), '0, rsp);
          $error("gate %0d still PENDING at %0d, change time %0d, CHANGE_TIME low %0d",
                 first_gate + i, now.sched, pend_tc[i], rsp.rdata);
          errors++;
          done[i] = 1'b1;
          left--;
        end
      end
    end
  endtask

  task automatic pending_commits_test();
    logic [63:0] done_time;
    int unsigned first_gate;
    ns_per_cycle = 2;
    first_gate = 4;

    commit_random(24, 1'b1);
    wait_idle();
    for (int f = 0; f < 200; f++) begin
      send_frame(random_frame(FILTERS));
      repeat ($urandom_range(0, 6)) @(posedge clk);
    end
    wait_idle();

    // two gates by one commit, the third by a later commit before their change
    for (int i = 0; i < 2; i++) write_still(first_gate + i, pend_cycle[i], 1'b1);
    commit_gate(now.sched + 64'(ns_per_cycle));
    done_time = now.sched - 64'(ns_per_cycle);
    for (int i = 0; i < 2; i++) begin
      pend_tc[i] = next_boundary(done_time + 64'(CFG.config_change_lead_ns), pend_cycle[i]);
    end
    write_still(first_gate + 2, pend_cycle[2], 1'b1);
    commit_gate(done_time + 64'(CFG.config_change_lead_ns) - 64'd15_000);
    done_time = now.sched - 64'(ns_per_cycle);
    pend_tc[2] = next_boundary(done_time + 64'(CFG.config_change_lead_ns), pend_cycle[2]);
    $display("pending: change times %0d %0d %0d", pend_tc[0], pend_tc[1], pend_tc[2]);
    pending_watch(first_gate);
  endtask

  // a forward step while the changes of all three gates are pending
  task automatic pending_step_test();
    logic [63:0] done_time;
    logic [63:0] stepped;
    int unsigned first_gate;
    pending_commits_test();
    first_gate = 4;
    for (int i = 0; i < 2; i++) write_still(first_gate + i, pend_cycle[i], 1'b0);
    commit_gate(now.sched + 64'(ns_per_cycle));
    done_time = now.sched - 64'(ns_per_cycle);
    write_still(first_gate + 2, pend_cycle[2], 1'b0);
    commit_gate(done_time + 64'd10_000);
    repeat (3_000) @(posedge clk);
    step_ns  = 64'd25_000;
    step_req = 1'b1;
    while (now.step !== 1'b1) @(posedge clk);
    stepped = now.sched;
    for (int i = 0; i < PEND_GATES; i++) begin
      pend_tc[i] = next_boundary(stepped + 64'(CFG.config_change_lead_ns), pend_cycle[i]);
    end
    $display("step to %0d: change times %0d %0d %0d", stepped, pend_tc[0], pend_tc[1],
             pend_tc[2]);
    pending_watch(first_gate);
  endtask

  // A step places the schedule time early in a 100 us interval of the old
  // lists, so every recomputed change time falls inside the interval that the
  // realigned record holds.
  localparam logic [63:0] LONG_CYCLE = 64'd100_000;

  task automatic long_step_test();
    logic [63:0] done_time;
    logic [63:0] stepped;
    int unsigned first_gate;
    ns_per_cycle = 2;
    first_gate = 8;
    pend_cycle = '{64'd10_000, 64'd12_000, 64'd15_000};

    commit_random(24, 1'b1);
    wait_idle();
    for (int f = 0; f < 200; f++) begin
      send_frame(random_frame(FILTERS));
      repeat ($urandom_range(0, 6)) @(posedge clk);
    end
    wait_idle();

    // old lists of one 100 us interval, taken over first
    for (int i = 0; i < PEND_GATES; i++) write_still(first_gate + i, LONG_CYCLE, 1'b1);
    commit_gate(now.sched + 64'(ns_per_cycle));
    done_time = now.sched - 64'(ns_per_cycle);
    for (int i = 0; i < PEND_GATES; i++) begin
      pend_tc[i] = next_boundary(done_time + 64'(CFG.config_change_lead_ns), LONG_CYCLE);
    end
    pending_watch(first_gate);

    // new lists, then a step to 20 us into an old interval
    for (int i = 0; i < PEND_GATES; i++) write_still(first_gate + i, pend_cycle[i], 1'b0);
    commit_gate(now.sched + 64'(ns_per_cycle));
    repeat (500) @(posedge clk);
    step_ns  = LONG_CYCLE + 64'd20_000 - (now.sched % LONG_CYCLE);
    step_req = 1'b1;
    while (now.step !== 1'b1) @(posedge clk);
    stepped = now.sched;
    for (int i = 0; i < PEND_GATES; i++) begin
      pend_tc[i] = next_boundary(stepped + 64'(CFG.config_change_lead_ns), pend_cycle[i]);
      if (pend_tc[i] >= next_boundary(stepped, LONG_CYCLE)) begin
        $error("test setup: change time %0d not inside the old interval", pend_tc[i]);
        errors++;
      end
    end
    $display("step to %0d: change times %0d %0d %0d", stepped, pend_tc[0], pend_tc[1],
             pend_tc[2]);
    pending_watch(first_gate);
  endtask

  task automatic write_bank(input int unsigned gate, input logic [63:0] cycle, input bit enable);
    gentry_m list[$];
    for (int i = 0; i < 3; i++) begin
      list.push_back('{open: i[0], ipv_valid: 1'b0, ipv: 0, interval: 32'(cycle / 3)});
    end
    model_gate = gate;
    write_list(list, cycle, 0, 0);
    ureg_expect(1'b1, gate_reg(gate, 'h00), {30'd0, 1'b1, enable}, SDR_UREG_OK, 1'b0, 1'b0, '0);
  endtask

  // advance with a takeover under way in each walk lane, and its gate
  localparam int unsigned LANES = sdr_psfp_gate_pkg::SG_LANES;
  logic [LANES-1:0] lane_take;
  logic [LANES-1:0][7:0] lane_gate;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_probe
    assign lane_take[lane] = u_dut.u_gate.u_walk.g_lane[lane].u_engine.u_step.take_q;
    assign lane_gate[lane] = u_dut.u_gate.u_walk.g_lane[lane].u_engine.gate_o;
  end

  // A step that lands while the walker takes a bank over. The takeover stands,
  // PENDING clears after the refill, and the gate is not taken over again.
  task automatic take_step_test();
    sdr_ureg_rsp_t rsp;
    int unsigned gate;
    int unsigned changes;
    ns_per_cycle = 2;
    gate = 20;
    pend_cycle = '{64'd30_000, 64'd30_000, 64'd30_000};

    commit_random(24, 1'b1);
    wait_idle();
    for (int f = 0; f < 200; f++) begin
      send_frame(random_frame(FILTERS));
      repeat ($urandom_range(0, 6)) @(posedge clk);
    end
    wait_idle();

    write_bank(gate, pend_cycle[0], 1'b1);
    commit_gate(now.sched + 64'(ns_per_cycle));
    for (int c = 0; c < 100; c++) begin
      repeat (1_000) @(posedge clk);
      ureg_access(1'b0, gate_reg(gate, 'h40), '0, rsp);
      if (!rsp.rdata[0]) break;
    end

    // one round per step delay after the decision, which moves the step across
    // the takeover write
    for (int delay = 0; delay < 12; delay++) begin
      write_bank(gate, (delay % 2 == 0) ? 64'd36_000 : 64'd30_000, 1'b1);
      commit_gate(now.sched + 64'(ns_per_cycle));
      while (lane_take[gate%LANES]) @(posedge clk);
      for (int c = 0; !(lane_take[gate%LANES] && lane_gate[gate%LANES] == 8'(gate)); c++) begin
        if (c == 200_000) begin
          $error("gate %0d: no takeover within %0d cycles of the commit", gate, c);
          errors++;
          return;
        end
        @(posedge clk);
      end
      repeat (delay) @(posedge clk);
      step_ns  = 64'd40_481;
      step_req = 1'b1;
      changes  = 0;
      for (int c = 0; c < 60_000; c++) begin
        @(posedge clk);
        if (u_dut.u_gate.takeover[gate]) changes++;
      end
      ureg_access(1'b0, gate_reg(gate, 'h40), '0, rsp);
      if (rsp.rdata[0] || changes != 1) begin
        $error("gate %0d: PENDING %0d and %0d takeovers after a step %0d cycles into the takeover",
               gate, rsp.rdata[0], changes, delay);
        errors++;
      end
    end
    ureg_expect(1'b0, gate_reg(gate, 'h20), '0, SDR_UREG_OK, 1'b0, 1'b1, 32'h0000_0003);
  endtask

  // ===========================================================================
  // Latency and issue rate test
  // ===========================================================================

  localparam int unsigned LATENCY_TARGET = 8;

  // filter 0 with its gate and a meter, so every frame takes the longest path
  task automatic setup_full_path();
    filter_m f;
    meter_m  m;
    f = '{default: '0};
    f.valid = 1'b1;
    f.gate_en = 1'b1;
    f.gate = model_gate;
    f.meter_en = 1'b1;
    f.meter = 0;
    m = '{default: '0};
    m.valid = 1'b1;
    m.coupling = 1'b1;
    m.cir = 2_000_000;
    m.eir = 1_000_000;
    m.cbs = 3000;
    m.ebs = 3000;
    stage_put(1'b0, SDR_TBL_FILTER, 0, filter_data(f));
    if (!mtr[0].valid) stage_put(1'b0, SDR_TBL_METER, 0, meter_data(m));
    stage_put(1'b1, '0, 0, '0);
    send_token();
    mtr_before = mtr;
    model_write_filter(0, f);
    if (!mtr[0].valid) model_write_meter(0, m, now.mono);
    wait_idle();
    repeat (8) @(posedge clk);
  endtask

  function automatic sdr_cdesc_t full_path_frame();
    sdr_cdesc_t d;
    d = random_frame(1);
    d.stream.handle_valid = 1'b1;
    d.stream.drop = 1'b0;
    d.desc.cpu_directed = 1'b0;
    return d;
  endfunction

  task automatic latency_test();
    longint unsigned first;
    longint unsigned last;
    int unsigned accepted;
    setup_full_path();
    ready_always = 1'b1;
    repeat (4) @(posedge clk);

    // spaced frames: every one sees the idle pipeline latency
    lat_on = 1'b1;
    for (int f = 0; f < 300; f++) begin
      send_frame(full_path_frame());
      repeat ($urandom_range(4, 12)) @(posedge clk);
    end
    wait_idle();
    lat_on = 1'b0;
    $display("FIGURE psfp latency %0d to %0d cycles over %0d frames (target %0d)", lat_min,
             lat_max, lat_count, LATENCY_TARGET);
    if (lat_count == 0 || lat_max > int'(LATENCY_TARGET)) begin
      $error("latency up to %0d cycles, target %0d", lat_max, LATENCY_TARGET);
      errors++;
    end

    // back to back: one descriptor every four cycles
    accepted = 0;
    fork
      begin
        for (int f = 0; f < 400; f++) send_frame(full_path_frame());
      end
      begin
        while (accepted < 400) begin
          @(posedge clk);
          if (in_valid && in_ready) begin
            if (accepted == 0) first = cycle;
            last = cycle;
            accepted++;
          end
        end
      end
    join
    wait_idle();
    $display("FIGURE psfp issue interval %0d.%02d cycles over %0d back-to-back frames",
             (last - first) / (accepted - 1), ((last - first) * 100 / (accepted - 1)) % 100,
             accepted);
    if ((last - first) > 4 * (accepted - 1)) begin
      $error("back-to-back descriptors took %0d cycles for %0d intervals", last - first,
             accepted - 1);
      errors++;
    end
    ready_always = 1'b0;
  endtask

  // ===========================================================================
  // Realignment of every gate after a time step
  // ===========================================================================

  localparam int unsigned REALIGN_BOUND = 32_768;

  // frames of filter 0 whose rx_sched trails the schedule time by up to lag ns
  task automatic lagged_frames(input int unsigned count, input int unsigned gap,
                               input int unsigned lag);
    for (int f = 0; f < count; f++) begin
      sdr_cdesc_t d;
      d = full_path_frame();
      d.desc.rx_sched = now.sched - 64'($urandom_range(0, lag));
      send_frame(d);
      repeat ($urandom_range(gap / 2, gap)) @(posedge clk);
    end
  endtask

  // one step, then the cycles until every record is current again
  task automatic step_and_measure(input logic [63:0] step, input int unsigned lag,
                                  output int unsigned cycles);
    longint unsigned start;
    free_from = now.sched + step - 64'(lag) - 64'(100 * ns_per_cycle);
    free_to   = '1;
    step_ns   = step;
    step_req  = 1'b1;
    @(posedge clk);
    start = cycle;
    @(posedge clk);
    while (bank_stat.realign !== 1'b1 && cycle - start < 8) @(posedge clk);
    while (bank_stat.realign === 1'b1 && cycle - start < 200_000) begin
      if ($urandom_range(0, 60) == 0) lagged_frames(1, 0, lag);
      @(posedge clk);
    end
    cycles  = int'(cycle - start);
    // records start at the interval of their realignment, so frames are exact
    // again once they trail that by less than the record holds
    free_to = now.sched + 64'(20_000);
  endtask

  task automatic realign_test();
    filter_m f;
    gentry_m e;
    logic [63:0] done_time;
    logic [63:0] base;
    int unsigned cycles;
    int unsigned worst;
    logic [63:0] step;
    int unsigned lag;

    ns_per_cycle = 2;
    lag = 5_000;
    model_gate = 0;
    f = '{default: '0};
    f.valid = 1'b1;
    f.gate_en = 1'b1;
    f.gate = model_gate;
    stage_put(1'b0, SDR_TBL_FILTER, 0, filter_data(f));
    stage_put(1'b1, '0, 0, '0);
    send_token();
    mtr_before = mtr;
    model_write_filter(0, f);
    wait_idle();

    // every gate runs 64 entries of its own, all taking over at one base time
    for (int g = 0; g < 256; g++) begin
      logic [63:0] cycle_time;
      cycle_time = 0;
      for (int i = 0; i < 64; i++) begin
        e.open = $urandom_range(0, 1);
        e.ipv_valid = $urandom_range(0, 1);
        e.ipv = $urandom_range(0, 7);
        e.interval = $urandom_range(20_000, 24_000);
        if (g == model_gate) gate_list.push_back(e);
        cycle_time += e.interval;
        ureg_expect(1'b1, list_reg(0, g, i, 1), e.interval, SDR_UREG_OK, 1'b0, 1'b0, '0);
        ureg_expect(1'b1, list_reg(0, g, i, 0), {e.ipv[2:0], e.ipv_valid, 3'b000, e.open},
                    SDR_UREG_OK, 1'b0, 1'b0, '0);
      end
      // some cycles cut the last entry short
      if ($urandom_range(0, 1)) cycle_time -= 64'($urandom_range(1, 19_000));
      if (g == model_gate) gate_cycle = cycle_time;
      ureg_expect(1'b1, gate_reg(g, 'h04), 64, SDR_UREG_OK, 1'b0, 1'b0, '0);
      ureg_expect(1'b1, gate_reg(g, 'h08), 32'(cycle_time), SDR_UREG_OK, 1'b0, 1'b0, '0);
      ureg_expect(1'b1, gate_reg(g, 'h00), 32'h3, SDR_UREG_OK, 1'b0, 1'b0, '0);
    end

    // the change times of all 256 gates are known long before the base time
    base = now.sched + 64'(200_000);
    for (int g = 0; g < 256; g++) begin
      ureg_expect(1'b1, gate_reg(g, 'h10), 32'(base), SDR_UREG_OK, 1'b0, 1'b0, '0);
    end
    @(posedge clk);
    commit <= '{latch: 1'b1, done: 1'b0, done_time: '0};
    @(posedge clk);
    commit <= '0;
    repeat (3) @(posedge clk);
    done_time = now.sched;
    commit <= '{latch: 1'b0, done: 1'b1, done_time: done_time};
    @(posedge clk);
    commit <= '0;
    gate_tc = base;
    gate_on = 1'b1;
    $display("realign: 256 gates of 64 entries from %0d ns, gate 0 cycle %0d ns", base, gate_cycle);
    while (now.sched < base + 64'(40_000)) lagged_frames(1, 100, lag);
    wait_idle();

    // forward steps of any size and backward steps that stay after the base
    worst = 0;
    for (int k = 0; k < 3; k++) begin
      unique case (k)
        0: step = 64'(1_000_000_000) * 64'($urandom_range(1, 1000)) + 64'($urandom);
        1: step = -64'($urandom_range(20_000, 30_000));
        default: step = 64'($urandom_range(1, 1_000_000));
      endcase
      step_and_measure(step, lag, cycles);
      if (cycles > worst) worst = cycles;
      $display("realign: step %0d ns, all gates current after %0d cycles", $signed(step), cycles);
      lagged_frames(400, 100, lag);
      wait_idle();
      free_from = '1;
      free_to   = '0;
      lagged_frames(400, 100, lag);
      wait_idle();
    end
    $display(
        "FIGURE psfp stream gate realignment %0d cycles for 256 gates of 64 entries (bound %0d)",
        worst, REALIGN_BOUND);
    if (worst > REALIGN_BOUND) begin
      $error("realignment took %0d cycles, bound %0d", worst, REALIGN_BOUND);
      errors++;
    end
    $display("realign: %0d frames met a realigning gate", realign_seen);
  endtask

  // ===========================================================================
  // Takeover of every gate at one change time
  // ===========================================================================

  localparam int unsigned TAKEOVER_BOUND = 1_024;
  localparam int unsigned CHANGE_KNOWN_BOUND = 2_048;
  localparam int unsigned COPY_BOUND = 1_024;
  localparam int unsigned COPY_GATE = 254;
  localparam int unsigned MASS_GATES = 256;
  localparam int unsigned MASS_ENTRIES = 64;
  localparam int unsigned MASS_INTERVAL = 20_000;
  localparam logic [63:0] MASS_CYCLE = 64'(MASS_ENTRIES * MASS_INTERVAL);
  // the change time lies at least this far past the reference time, so every
  // change time is known before it
  localparam logic [63:0] MASS_MARGIN = 64'd200_000;

  bit mass_frames_on = 1'b0;

  // frames of the model gate, or an idle gap when the test runs without them
  task automatic mass_gap(input int unsigned gap);
    if (mass_frames_on) gate_frames(1, gap);
    else repeat (gap) @(posedge clk);
  endtask

  function automatic gentry_m mass_entry(input int unsigned round, input int unsigned gate,
                                         input int unsigned entry);
    gentry_m e;
    e.open = ((entry + gate + round) % (3 + round) != 0);
    e.ipv_valid = ((entry + round) % 2 == 0);
    e.ipv = (entry * (round + 1) + gate) % 8;
    e.interval = MASS_INTERVAL;
    return e;
  endfunction

  task automatic mass_write(input int unsigned round);
    for (int g = 0; g < MASS_GATES; g++) begin
      for (int i = 0; i < MASS_ENTRIES; i++) begin
        gentry_m e;
        e = mass_entry(round, g, i);
        ureg_expect(1'b1, list_reg(0, g, i, 1), e.interval, SDR_UREG_OK, 1'b0, 1'b0, '0);
        ureg_expect(1'b1, list_reg(0, g, i, 0), {e.ipv[2:0], e.ipv_valid, 3'b000, e.open},
                    SDR_UREG_OK, 1'b0, 1'b0, '0);
      end
      ureg_expect(1'b1, gate_reg(g, 'h04), MASS_ENTRIES, SDR_UREG_OK, 1'b0, 1'b0, '0);
      ureg_expect(1'b1, gate_reg(g, 'h08), 32'(MASS_CYCLE), SDR_UREG_OK, 1'b0, 1'b0, '0);
      ureg_expect(1'b1, gate_reg(g, 'h10), 32'd0, SDR_UREG_OK, 1'b0, 1'b0, '0);
      ureg_expect(1'b1, gate_reg(g, 'h00), 32'h3, SDR_UREG_OK, 1'b0, 1'b0, '0);
    end
  endtask

  // A commit of every gate, placed so that the change time lies past the
  // reference time by the margin. It returns the cycles from commit done to
  // the last change time known and from the change time to the last PENDING
  // clear, with frames of the model gate sent throughout.
  task automatic mass_commit(input int unsigned round, output logic [63:0] tc,
                             output int unsigned known_cycles, output int unsigned clear_cycles);
    logic [63:0] done_time;
    longint unsigned done_cycle;
    longint unsigned tc_cycle;
    longint unsigned known_cycle;
    int unsigned left;

    while (next_boundary(now.sched + 64'(CFG.config_change_lead_ns), MASS_CYCLE) -
           (now.sched + 64'(CFG.config_change_lead_ns)) < MASS_MARGIN) begin
      mass_gap(60);
    end
    @(posedge clk);
    commit <= '{latch: 1'b1, done: 1'b0, done_time: '0};
    @(posedge clk);
    commit <= '0;
    repeat (3) @(posedge clk);
    done_time = now.sched;
    commit <= '{latch: 1'b0, done: 1'b1, done_time: done_time};
    @(posedge clk);
    commit <= '0;
    done_cycle = cycle;
    tc = next_boundary(done_time + 64'(CFG.config_change_lead_ns), MASS_CYCLE);
    if (round == 0) begin
      gate_tc = tc;
      gate_on = 1'b1;
    end else begin
      gate_tc2 = tc;
      gate_done2 = done_time;
      gate2_on = 1'b1;
    end
    $display("mass: round %0d committed at %0d ns, change time %0d ns", round, done_time, tc);

    // change times known, then PENDING held to the change time
    known_cycle = 0;
    tc_cycle = 0;
    left = MASS_GATES;
    while (left != 0) begin
      if (known_cycle == 0 && u_dut.u_gate.u_walk.u_flags.tc_valid_q == '1) known_cycle = cycle;
      if (tc_cycle == 0 && now.sched >= tc) tc_cycle = cycle;
      left = $countones(u_dut.u_gate.pending_q);
      if (tc_cycle == 0 && left != MASS_GATES) begin
        $error("mass: %0d gates left PENDING at %0d ns, before the change time %0d ns",
               MASS_GATES - left, now.sched, tc);
        errors++;
        tc_cycle = cycle;
      end
      if (tc_cycle != 0 && cycle - tc_cycle > 64'(8 * TAKEOVER_BOUND)) begin
        $error("mass: %0d gates still PENDING %0d cycles after the change time", left,
               cycle - tc_cycle);
        errors++;
        break;
      end
      if (mass_frames_on && $urandom_range(0, 40) == 0) gate_frames(1, 0);
      else @(posedge clk);
    end
    known_cycles = (known_cycle == 0) ? 32'hFFFF_FFFF : int'(known_cycle - done_cycle);
    clear_cycles = int'(cycle - tc_cycle);
  endtask

  // admin and oper words of a few gates after the takeover
  task automatic mass_readback(input int unsigned round);
    int unsigned gates[3] = '{0, 131, 255};
    foreach (gates[k]) begin
      ureg_expect(1'b0, gate_reg(gates[k], 'h24), '0, SDR_UREG_OK, 1'b0, 1'b1, 32'(MASS_ENTRIES));
      ureg_expect(1'b0, gate_reg(gates[k], 'h28), '0, SDR_UREG_OK, 1'b0, 1'b1, 32'(MASS_CYCLE));
      ureg_expect(1'b0, gate_reg(gates[k], 'h04), '0, SDR_UREG_OK, 1'b0, 1'b1, 32'(MASS_ENTRIES));
      for (int i = 0; i < MASS_ENTRIES; i++) begin
        gentry_m e;
        e = mass_entry(round, gates[k], i);
        for (int oper = 0; oper < 2; oper++) begin
          ureg_expect(1'b0, list_reg(oper, gates[k], i, 0), '0, SDR_UREG_OK, 1'b0, 1'b1, {
                      24'd0, e.ipv[2:0], e.ipv_valid, 3'b000, e.open});
          ureg_expect(1'b0, list_reg(oper, gates[k], i, 1), '0, SDR_UREG_OK, 1'b0, 1'b1,
                      e.interval);
        end
      end
    end
  endtask

  task automatic mass_test(input bit with_frames);
    filter_m f;
    logic [63:0] tc;
    int unsigned known_cycles[2];
    int unsigned clear_cycles[2];
    int unsigned worst_known;
    int unsigned worst_clear;
    longint unsigned copy_start;
    int unsigned copy_cycles;
    gentry_m e;

    ns_per_cycle = 2;
    mass_frames_on = with_frames;
    model_gate = 255;
    f = '{default: '0};
    f.valid = 1'b1;
    f.gate_en = 1'b1;
    f.gate = model_gate;
    stage_put(1'b0, SDR_TBL_FILTER, 0, filter_data(f));
    stage_put(1'b1, '0, 0, '0);
    send_token();
    mtr_before = mtr;
    model_write_filter(0, f);
    wait_idle();

    // two rounds: every gate from disabled to a first list, then to a second
    for (int round = 0; round < 2; round++) begin
      for (int i = 0; i < MASS_ENTRIES; i++) begin
        if (round == 0) gate_list.push_back(mass_entry(round, model_gate, i));
        else gate_list2.push_back(mass_entry(round, model_gate, i));
      end
      if (round == 0) gate_cycle = MASS_CYCLE;
      else gate_cycle2 = MASS_CYCLE;
      gate_ext = 0;
      mass_write(round);
      mass_commit(round, tc, known_cycles[round], clear_cycles[round]);
      $display("mass: round %0d change times known %0d cycles after commit done, last PENDING clear %0d cycles after the change time",
               round, known_cycles[round], clear_cycles[round]);

      // A list write right after the takeover of every gate waits for the
      // copy of its admin list, which the other entries then keep.
      if (round == 1) begin
        e = mass_entry(1, COPY_GATE, 5);
        copy_start = cycle;
        ureg_expect(1'b1, list_reg(0, COPY_GATE, 5, 0), {24'd0, 3'd6, 1'b1, 3'b000, !e.open},
                    SDR_UREG_OK, 1'b0, 1'b0, '0);
        copy_cycles = int'(cycle - copy_start);
        ureg_expect(1'b0, list_reg(0, COPY_GATE, 5, 0), '0, SDR_UREG_OK, 1'b0, 1'b1, {
                    24'd0, 3'd6, 1'b1, 3'b000, !e.open});
        ureg_expect(1'b0, list_reg(1, COPY_GATE, 5, 0), '0, SDR_UREG_OK, 1'b0, 1'b1, {
                    24'd0, e.ipv[2:0], e.ipv_valid, 3'b000, e.open});
        for (int i = 0; i < MASS_ENTRIES; i += 9) begin
          if (i == 5) continue;
          e = mass_entry(1, COPY_GATE, i);
          ureg_expect(1'b0, list_reg(0, COPY_GATE, i, 0), '0, SDR_UREG_OK, 1'b0, 1'b1, {
                      24'd0, e.ipv[2:0], e.ipv_valid, 3'b000, e.open});
          ureg_expect(1'b0, list_reg(0, COPY_GATE, i, 1), '0, SDR_UREG_OK, 1'b0, 1'b1,
                      e.interval);
        end
      end
      // frames of the model gate under the list that took over
      while (now.sched < tc + 64'(4 * MASS_INTERVAL)) gate_frames(1, 60);
      wait_idle();
      mass_readback(round);
    end

    worst_known = (known_cycles[0] > known_cycles[1]) ? known_cycles[0] : known_cycles[1];
    worst_clear = (clear_cycles[0] > clear_cycles[1]) ? clear_cycles[0] : clear_cycles[1];
    $display(
        "FIGURE psfp stream gate takeover %0d cycles from the change time to the last PENDING clear, 256 gates of 64 entries (bound %0d)",
        worst_clear, TAKEOVER_BOUND);
    $display(
        "FIGURE psfp stream gate change times %0d cycles from commit done to the last one known, 256 gates (bound %0d)",
        worst_known, CHANGE_KNOWN_BOUND);
    $display(
        "FIGURE psfp stream gate admin list write right after a takeover of 256 gates %0d cycles (bound %0d)",
        copy_cycles, COPY_BOUND);
    if (copy_cycles > COPY_BOUND) begin
      $error("mass: first admin list write took %0d cycles, bound %0d", copy_cycles, COPY_BOUND);
      errors++;
    end
    if (worst_clear > TAKEOVER_BOUND) begin
      $error("mass: last PENDING clear %0d cycles after the change time, bound %0d", worst_clear,
             TAKEOVER_BOUND);
      errors++;
    end
    if (with_frames && worst_known > CHANGE_KNOWN_BOUND) begin
      $error("mass: last change time known %0d cycles after commit done, bound %0d", worst_known,
             CHANGE_KNOWN_BOUND);
      errors++;
    end
  endtask

  // ===========================================================================
  // Cancel while the change times of every gate are computed
  // ===========================================================================

  localparam int unsigned CANCEL_GATE = 100;
  localparam int unsigned CANCEL_AFTER = 400;

  // A cancel drops the change times in flight, which start again, so the
  // other 255 gates are still known within the bound and take over.
  task automatic mass_cancel_test();
    filter_m f;
    logic [63:0] done_time;
    logic [63:0] tc;
    logic [255:0] others;
    longint unsigned done_cycle;
    longint unsigned tc_cycle;
    int unsigned known_cycles;

    ns_per_cycle = 2;
    mass_frames_on = 1'b1;
    model_gate = 255;
    f = '{default: '0};
    f.valid = 1'b1;
    f.gate_en = 1'b1;
    f.gate = model_gate;
    stage_put(1'b0, SDR_TBL_FILTER, 0, filter_data(f));
    stage_put(1'b1, '0, 0, '0);
    send_token();
    mtr_before = mtr;
    model_write_filter(0, f);
    wait_idle();

    for (int i = 0; i < MASS_ENTRIES; i++) gate_list.push_back(mass_entry(0, model_gate, i));
    gate_cycle = MASS_CYCLE;
    gate_ext = 0;
    mass_write(0);

    while (next_boundary(now.sched + 64'(CFG.config_change_lead_ns), MASS_CYCLE) -
           (now.sched + 64'(CFG.config_change_lead_ns)) < MASS_MARGIN) begin
      mass_gap(60);
    end
    @(posedge clk);
    commit <= '{latch: 1'b1, done: 1'b0, done_time: '0};
    @(posedge clk);
    commit <= '0;
    repeat (3) @(posedge clk);
    done_time = now.sched;
    commit <= '{latch: 1'b0, done: 1'b1, done_time: done_time};
    @(posedge clk);
    commit <= '0;
    done_cycle = cycle;
    tc = next_boundary(done_time + 64'(CFG.config_change_lead_ns), MASS_CYCLE);
    gate_tc = tc;
    gate_on = 1'b1;

    // cancel one gate while the others are in flight
    repeat (CANCEL_AFTER) @(posedge clk);
    ureg_expect(1'b1, gate_reg(CANCEL_GATE, 'h4C), 1, SDR_UREG_OK, 1'b0, 1'b0, '0);
    $display("mass_cancel: gate %0d cancelled %0d cycles after commit done", CANCEL_GATE,
             cycle - done_cycle);

    others = '1;
    others[CANCEL_GATE] = 1'b0;
    while ((u_dut.u_gate.u_walk.u_flags.tc_valid_q & others) != others) begin
      if (cycle - done_cycle > 64'(4 * CHANGE_KNOWN_BOUND)) break;
      if ($urandom_range(0, 40) == 0) gate_frames(1, 0);
      else @(posedge clk);
    end
    known_cycles = int'(cycle - done_cycle);
    if (u_dut.u_gate.u_walk.u_flags.tc_valid_q[CANCEL_GATE] || u_dut.u_gate.pending_q[CANCEL_GATE])
        begin
      $error("mass_cancel: cancelled gate %0d still pending or with a change time", CANCEL_GATE);
      errors++;
    end

    // the other gates take over at the change time
    tc_cycle = 0;
    while (u_dut.u_gate.pending_q != '0) begin
      if (tc_cycle == 0 && now.sched >= tc) tc_cycle = cycle;
      if (tc_cycle != 0 && cycle - tc_cycle > 64'(8 * TAKEOVER_BOUND)) begin
        $error("mass_cancel: %0d gates still PENDING %0d cycles after the change time",
               $countones(u_dut.u_gate.pending_q), cycle - tc_cycle);
        errors++;
        break;
      end
      if ($urandom_range(0, 40) == 0) gate_frames(1, 0);
      else @(posedge clk);
    end
    while (now.sched < tc + 64'(4 * MASS_INTERVAL)) gate_frames(1, 60);
    wait_idle();
    mass_readback(0);

    $display(
        "FIGURE psfp stream gate change times %0d cycles from commit done to the last one known, 255 gates with one cancelled (bound %0d)",
        known_cycles, CHANGE_KNOWN_BOUND);
    if (known_cycles > CHANGE_KNOWN_BOUND) begin
      $error("mass_cancel: last change time known %0d cycles after commit done, bound %0d",
             known_cycles, CHANGE_KNOWN_BOUND);
      errors++;
    end
  endtask


  // ===========================================================================
  // Gate status, change times and cancels
  // ===========================================================================

  // filter 0 with the gate of the model and nothing else
  task automatic setup_gate_filter(input int unsigned gate);
    filter_m f;
    model_gate = gate;
    f = '{default: '0};
    f.valid = 1'b1;
    f.gate_en = 1'b1;
    f.gate = model_gate;
    stage_put(1'b0, SDR_TBL_FILTER, 0, filter_data(f));
    stage_put(1'b1, '0, 0, '0);
    send_token();
    mtr_before = mtr;
    model_write_filter(0, f);
    wait_idle();
  endtask

  localparam longint unsigned SG_NS = 1_000_000_000;

  task automatic write_base(input int unsigned gate, input logic [63:0] base);
    logic [63:0] sec;
    sec = base / 64'(SG_NS);
    ureg_expect(1'b1, gate_reg(gate, 'h10), 32'(base % 64'(SG_NS)), SDR_UREG_OK, 1'b0, 1'b0, '0);
    ureg_expect(1'b1, gate_reg(gate, 'h14), sec[31:0], SDR_UREG_OK, 1'b0, 1'b0, '0);
    ureg_expect(1'b1, gate_reg(gate, 'h18), sec[63:32], SDR_UREG_OK, 1'b0, 1'b0, '0);
  endtask

  // the first boundary B + N x C at or after r
  function automatic logic [63:0] change_time(input logic [63:0] base, input logic [63:0] cycle,
                                              input logic [63:0] r);
    if (base >= r) return base;
    return base + ((r - base + cycle - 1) / cycle) * cycle;
  endfunction

  task automatic change_time_expect(input int unsigned gate, input logic [63:0] tc);
    sdr_ureg_rsp_t lo;
    sdr_ureg_rsp_t hi;
    ureg_access(1'b0, gate_reg(gate, 'h44), '0, lo);
    ureg_access(1'b0, gate_reg(gate, 'h48), '0, hi);
    if ({hi.rdata, lo.rdata} !== tc) begin
      $error("gate %0d CHANGE_TIME %0d, expected %0d", gate, {hi.rdata, lo.rdata}, tc);
      errors++;
    end
  endtask

  function automatic int unsigned list_entry(input gentry_m list[$], input logic [63:0] pos);
    logic [63:0] start;
    start = 0;
    foreach (list[i]) begin
      if (pos < start + list[i].interval || i == list.size() - 1) return i;
      start += list[i].interval;
    end
    return 0;
  endfunction

  // GATE_STATUS read again and again across the list edges must show the
  // state in force at the read, which the record may hold as its previous
  // state while the walker has already advanced it. The cycle time varies
  // by seed, so the walker's visits drift across the list.
  task automatic status_edges_test();
    gentry_m l[$];
    sdr_ureg_rsp_t rsp;
    logic [63:0] read_time;
    int unsigned reads;
    int unsigned wrong;

    ns_per_cycle = 2;
    setup_gate_filter(3);
    l.push_back('{open: 1'b1, ipv_valid: 1'b1, ipv: 2, interval: 13_156});
    l.push_back('{open: 1'b0, ipv_valid: 1'b1, ipv: 5, interval: 13_204});
    l.push_back('{open: 1'b1, ipv_valid: 1'b0, ipv: 0, interval: 12_615});
    gate_list  = l;
    gate_cycle = 64'(33_136 - $urandom_range(0, 2_000));
    gate_ext   = 0;
    write_list(l, gate_cycle, 0, 0);
    commit_gate(now.sched + 64'(ns_per_cycle));
    gate_tc = next_boundary(now.sched - 64'(ns_per_cycle) + 64'(CFG.config_change_lead_ns),
                            gate_cycle);
    gate_on = 1'b1;
    while (now.sched < gate_tc + gate_cycle) gate_frames(1, 60);
    wait_idle();

    reads = 0;
    wrong = 0;
    while (now.sched < gate_tc + 30 * gate_cycle) begin
      bit open;
      bit ipv_valid;
      int unsigned ipv;
      int unsigned entry;
      read_time = now.sched;
      ureg_access(1'b0, gate_reg(model_gate, 'h40), '0, rsp);
      gate_state(model_gate, read_time, open, ipv_valid, ipv);
      entry = list_entry(l, (read_time - gate_tc) % gate_cycle);
      // a read across an edge may see either side
      if (entry != list_entry(l, (now.sched - gate_tc) % gate_cycle)) continue;
      reads++;
      if (rsp.rdata[8] !== open || rsp.rdata[12] !== ipv_valid ||
          (ipv_valid && rsp.rdata[15:13] !== 3'(ipv)) || rsp.rdata[29:24] !== 6'(entry)) begin
        if (wrong < 4) begin
          $error("GATE_STATUS %h at %0d ns, expected entry %0d open %0b", rsp.rdata, read_time,
                 entry, open);
        end
        wrong++;
        errors++;
      end
      if ($urandom_range(0, 30) == 0) gate_frames(1, 0);
    end
    wait_idle();
    $display("status_edges: %0d reads, %0d wrong", reads, wrong);
  endtask

  // Schedule times past 2^63 ns: a base of 0 lies more than 2^63 ns before
  // R, one a few seconds back less, and one after R takes over at itself.
  task automatic base_wrap_test();
    logic [63:0] base[PEND_GATES];
    logic [63:0] done_time;
    logic [63:0] r;
    int unsigned first_gate;

    ns_per_cycle = 2;
    first_gate = 4;
    setup_gate_filter(3);
    step_ns  = 64'h8000_0000_0000_0000 + 64'(5 * SG_NS) + 64'($urandom_range(0, SG_NS));
    step_req = 1'b1;
    repeat (2) @(posedge clk);
    while (bank_stat.realign === 1'b1) @(posedge clk);
    $display("base_wrap: schedule time %0d", now.sched);

    base[0] = 0;
    base[1] = (now.sched / 64'(SG_NS) - 3) * 64'(SG_NS) + 64'($urandom_range(0, SG_NS - 1));
    base[2] = now.sched + 64'(CFG.config_change_lead_ns) + 64'd60_000;
    for (int i = 0; i < PEND_GATES; i++) begin
      write_still(first_gate + i, pend_cycle[i], 1'b0);
      write_base(first_gate + i, base[i]);
    end
    model_gate = 3;
    commit_gate(now.sched + 64'(ns_per_cycle));
    done_time = now.sched - 64'(ns_per_cycle);
    r = done_time + 64'(CFG.config_change_lead_ns);
    for (int i = 0; i < PEND_GATES; i++) pend_tc[i] = change_time(base[i], pend_cycle[i], r);
    $display("base_wrap: R %0d, change times %0d %0d %0d", r, pend_tc[0], pend_tc[1], pend_tc[2]);
    repeat (2_100) @(posedge clk);
    for (int i = 0; i < PEND_GATES; i++) change_time_expect(first_gate + i, pend_tc[i]);
    pending_watch(first_gate);
    gate_frames(20, 40);
    wait_idle();
  endtask

  // A first commit latches many gates and a second one, done while their
  // change times are still being formed, latches one more. Every gate takes
  // the reference of the commit that latched it.
  localparam int unsigned REF_GATES = 200;

  task automatic ref_commits_test();
    logic [63:0] base[REF_GATES + 1];
    logic [63:0] cycle_time[REF_GATES + 1];
    logic [63:0] r1;
    logic [63:0] r2;
    logic [255:0] known;

    ns_per_cycle = 2;
    setup_gate_filter(255);
    repeat (3_000) @(posedge clk);
    for (int g = 0; g <= REF_GATES; g++) begin
      gentry_m l[$];
      l.delete();
      cycle_time[g] = 64'($urandom_range(10_000, 24_000));
      l.push_back('{open: 1'b1, ipv_valid: 1'b0, ipv: 0, interval: 10_000});
      if ($urandom_range(0, 1)) l.push_back('{open: 1'b0, ipv_valid: 1'b0, ipv: 0, interval: 10_000});
      model_gate = g;
      if (g == REF_GATES) begin
        commit_gate(now.sched + 64'(ns_per_cycle));
        r1 = now.sched - 64'(ns_per_cycle) + 64'(CFG.config_change_lead_ns);
        repeat ($urandom_range(0, 500)) @(posedge clk);
      end
      write_list(l, cycle_time[g], 0, 0);
      base[g] = now.sched - 64'($urandom_range(0, 5_000_000));
      if (base[g] > now.sched) base[g] = 0;
      write_base(g, base[g]);
    end
    commit_gate(now.sched + 64'(ns_per_cycle));
    r2 = now.sched - 64'(ns_per_cycle) + 64'(CFG.config_change_lead_ns);
    model_gate = 255;

    known = '0;
    for (int g = 0; g <= REF_GATES; g++) known[g] = 1'b1;
    while ((u_dut.u_gate.u_walk.u_flags.tc_valid_q & known) != known) @(posedge clk);
    for (int g = 0; g <= REF_GATES; g++) begin
      change_time_expect(g, change_time(base[g], cycle_time[g], (g == REF_GATES) ? r2 : r1));
    end
    gate_frames(20, 40);
    wait_idle();
  endtask

  // A change cancelled shortly before its change time leaves the old list
  // running, also when a walker visit of the gate was under way.
  task automatic cancel_late_test();
    gentry_m l[$];
    gentry_m other[$];
    logic [63:0] tc;
    logic [63:0] lead;

    ns_per_cycle = $urandom_range(0, 1) ? 4 : 8;
    setup_gate_filter(3);
    l.push_back('{open: 1'b1, ipv_valid: 1'b1, ipv: 4, interval: $urandom_range(10_000, 12_000)});
    l.push_back('{open: 1'b0, ipv_valid: 1'b0, ipv: 0, interval: $urandom_range(10_000, 12_000)});
    gate_list  = l;
    gate_cycle = l[0].interval + l[1].interval;
    gate_ext   = 0;
    write_list(l, gate_cycle, 0, 0);
    commit_gate(now.sched + 64'(ns_per_cycle));
    gate_tc = next_boundary(now.sched - 64'(ns_per_cycle) + 64'(CFG.config_change_lead_ns),
                            gate_cycle);
    gate_on = 1'b1;
    while (now.sched < gate_tc + gate_cycle) gate_frames(1, 60);
    wait_idle();

    other.push_back('{open: 1'b0, ipv_valid: 1'b1, ipv: 1, interval: 10_000});
    for (int k = 0; k < 12; k++) begin
      write_list(other, 64'($urandom_range(10_000, 12_000)), 0, 0);
      commit_gate(now.sched + 64'(ns_per_cycle));
      lead = 64'($urandom_range(100, 4_000));
      while (!u_dut.u_gate.u_walk.u_flags.tc_valid_q[model_gate]) gate_frames(1, 40);
      begin
        sdr_ureg_rsp_t lo;
        sdr_ureg_rsp_t hi;
        ureg_access(1'b0, gate_reg(model_gate, 'h44), '0, lo);
        ureg_access(1'b0, gate_reg(model_gate, 'h48), '0, hi);
        tc = {hi.rdata, lo.rdata};
      end
      while (now.sched + lead < tc) begin
        if ($urandom_range(0, 20) == 0) gate_frames(1, 0);
        else @(posedge clk);
      end
      free_from = now.sched - 64'(200 * ns_per_cycle);
      free_to   = now.sched + 64'(2_200 * ns_per_cycle);
      ureg_expect(1'b1, gate_reg(model_gate, 'h4C), 1, SDR_UREG_OK, 1'b0, 1'b0, '0);
      while (now.sched < tc + 64'(4_000 * ns_per_cycle)) gate_frames(1, 60);
      wait_idle();
      free_from = '1;
      free_to   = '0;
      gate_status_expect(model_gate, 32'h0000_0001, 32'h0000_0000);
    end
    while (now.sched < tc + 2 * gate_cycle) gate_frames(1, 60);
    wait_idle();
  endtask

  // ===========================================================================
  // Every gate at the minimum interval, then a change of every list at one Tc
  // ===========================================================================

  localparam int unsigned MIN_GATES = 256;
  localparam int unsigned MIN_INTERVAL = 10_000;
  localparam logic [63:0] MIN_CYCLE = 64'(2 * MIN_INTERVAL);
  localparam int unsigned REFRESH_BOUND = 2_048;
  localparam int unsigned MIN_IPV = 3;

  // Records as the walker writes them. The refresh lag of a record is the
  // time from its t_next, once passed, to the write that moves it on. A
  // record whose current interval was cut short keeps the interval before
  // it for the older descriptors, so its lag runs from 8,000 ns after the
  // start of the current interval, or from 4,000 ns before its end if that
  // is sooner, where either is later than t_next.
  localparam logic [63:0] KEEP_NS = 64'd8_000;
  localparam logic [63:0] SOON_NS = 64'd4_000;

  sdr_psfp_gate_pkg::grec_t rec_seen[MIN_GATES];
  bit rec_watch = 1'b0;
  int unsigned refresh_worst = 0;

  function automatic logic [63:0] rec_due(input sdr_psfp_gate_pkg::grec_t r);
    logic [63:0] due;
    due = r.t_cur + KEEP_NS;
    if (r.t_after >= SOON_NS && r.t_after - SOON_NS < due) due = r.t_after - SOON_NS;
    if (r.t_next > due) due = r.t_next;
    return due;
  endfunction

  function automatic int unsigned rec_lag(input sdr_psfp_gate_pkg::grec_t r);
    if (rec_due(r) > now.sched) return 0;
    return int'((now.sched - rec_due(r)) / 64'(ns_per_cycle));
  endfunction

  always @(posedge clk) begin
    if (rec_watch && u_dut.u_gate.rec_req && u_dut.u_gate.u_rec.wk_we_i) begin
      int unsigned g;
      g = int'(u_dut.u_gate.u_rec.wk_index_i);
      if (rec_lag(rec_seen[g]) > refresh_worst) refresh_worst = rec_lag(rec_seen[g]);
      rec_seen[g] = u_dut.u_gate.u_rec.wk_wdata_i;
    end
  end

  function automatic int unsigned refresh_lag();
    int unsigned worst;
    worst = refresh_worst;
    foreach (rec_seen[g]) begin
      if (rec_lag(rec_seen[g]) > worst) worst = rec_lag(rec_seen[g]);
    end
    return worst;
  endfunction

  // the state a record gives at time t, or none outside it
  function automatic bit rec_state(input sdr_psfp_gate_pkg::grec_t r, input logic [63:0] t,
                                   output sdr_psfp_gate_pkg::gstate_t state);
    if (t < r.t_prev || t >= r.t_after) return 1'b0;
    state = (t >= r.t_next) ? r.s_next : (t >= r.t_cur) ? r.s_cur : r.s_prev;
    return 1'b1;
  endfunction

  // ===========================================================================
  // Record windows against the gate state in force
  // ===========================================================================

  // Every record must hold the schedule times of every descriptor that can
  // meet the gate, from 4,096 cycles (7.1 us) back to now, with the state in
  // force, and must be moved on within the refresh bound of each change. The
  // age is taken in time, because the bench runs at 2 and 4 ns per cycle.
  localparam logic [63:0] DESC_AGE_NS = 64'd7_100;

  // A record holds three intervals. Where its previous and current ones
  // together are shorter than this, one of them was cut short at a change
  // time, and the descriptors older than the previous change may fall
  // outside it. The walker's advance rule keeps every longer pair.
  localparam logic [63:0] SHORT_PAIR_NS = 64'd11_100;
  localparam int unsigned WIN_REPORTS = 10;

  typedef enum {
    WIN_MIN,
    WIN_SPREAD,
    WIN_MODEL
  } win_e;

  bit win_on = 1'b0;
  win_e win_mode = WIN_MIN;
  bit win_gate[MIN_GATES];
  logic [63:0] win_base;
  logic [63:0] win_tc2 = '1;
  logic [63:0] win_tc[MIN_GATES];
  bit win_change[MIN_GATES];
  int unsigned win_errors = 0;
  int unsigned win_checks = 0;
  int unsigned win_short = 0;

  function automatic void win_expect(input int unsigned g, input logic [63:0] t, output bit open,
                                     output bit ipv_valid, output int unsigned ipv);
    open = 1'b1;
    ipv_valid = 1'b0;
    ipv = 0;
    unique case (win_mode)
      WIN_MIN: begin
        open = (((t - win_base) / 64'(MIN_INTERVAL)) % 2) == 0;
        ipv_valid = open && t >= win_tc2;
        ipv = ipv_valid ? MIN_IPV : 0;
      end
      WIN_SPREAD: open = win_change[g] && t >= win_tc[g];
      default: gate_state(g, t, open, ipv_valid, ipv);
    endcase
  endfunction

  function automatic void window_check();
    logic [63:0] span;
    logic [63:0] due;
    logic [63:0] t;
    sdr_psfp_gate_pkg::gstate_t state;
    bit open;
    bit ipv_valid;
    int unsigned ipv;
    span = DESC_AGE_NS;
    for (int g = 0; g < int'(MIN_GATES); g++) begin
      if (!win_gate[g]) continue;
      for (int k = 0; k <= 4; k++) begin
        t = now.sched - span + span * 64'(k) / 64'd4;
        win_checks++;
        if (!rec_state(rec_seen[g], t, state) && t < rec_seen[g].t_prev &&
            rec_seen[g].t_next - rec_seen[g].t_prev < SHORT_PAIR_NS) begin
          win_short++;
          continue;
        end
        if (!rec_state(rec_seen[g], t, state)) begin
          win_errors++;
          if (win_errors <= WIN_REPORTS) begin
            $display("ERROR gate %0d: schedule time %0d outside its record %0d %0d %0d %0d at %0d", g, t,
                   rec_seen[g].t_prev, rec_seen[g].t_cur, rec_seen[g].t_next,
                   rec_seen[g].t_after, now.sched);
          end
          continue;
        end
        win_expect(g, t, open, ipv_valid, ipv);
        if (state.open != open || state.ipv_valid != ipv_valid ||
            (ipv_valid && int'(state.ipv) != int'(ipv))) begin
          win_errors++;
          if (win_errors <= WIN_REPORTS) begin
            $display("ERROR gate %0d: record gives open %0d IPV %0d/%0d at %0d, in force %0d %0d/%0d", g,
                   state.open, state.ipv_valid, state.ipv, t, open, ipv_valid, ipv);
          end
        end
      end
      due = rec_due(rec_seen[g]);
      if (rec_lag(rec_seen[g]) > REFRESH_BOUND) begin
        win_errors++;
        if (win_errors <= WIN_REPORTS) begin
          $display("ERROR gate %0d: record not moved on %0d cycles after it was due at %0d", g,
                   rec_lag(rec_seen[g]), due);
        end
      end
    end
  endfunction

  // between the edges, so every record write of the edge is seen
  always @(negedge clk) begin
    if (win_on && cycle % 8 == 0) window_check();
  end

  task automatic window_report(input string name);
    $display("%s: %0d record window checks, %0d failed, %0d before a short pair of intervals",
             name, win_checks, win_errors, win_short);
    if (win_errors != 0 || win_checks == 0) begin
      $error("%s: %0d of %0d record window checks failed", name, win_errors, win_checks);
      errors++;
    end
  endtask

  task automatic min_write(input bit second, input logic [63:0] base);
    gentry_m list[$];
    list.push_back('{open: 1'b1, ipv_valid: second, ipv: second ? MIN_IPV : 0,
                     interval: MIN_INTERVAL});
    list.push_back('{open: 1'b0, ipv_valid: 1'b0, ipv: 0, interval: MIN_INTERVAL});
    for (int g = 0; g < MIN_GATES; g++) begin
      model_gate = g;
      write_list(list, MIN_CYCLE, 0, base);
    end
    if (second) gate_list2 = list;
    else gate_list = list;
  endtask

  task automatic min_interval_test();
    filter_m f;
    logic [63:0] tc;
    logic [63:0] run_end;
    longint unsigned tc_cycle;
    int unsigned clear_cycles;
    int unsigned wrong;
    int unsigned steady_lag;
    sdr_psfp_gate_pkg::gstate_t state;

    ns_per_cycle = 2;
    f = '{default: '0};
    f.valid = 1'b1;
    f.gate_en = 1'b1;
    f.gate = 77;
    stage_put(1'b0, SDR_TBL_FILTER, 0, filter_data(f));
    stage_put(1'b1, '0, 0, '0);
    send_token();
    mtr_before = mtr;
    model_write_filter(0, f);
    wait_idle();
    foreach (rec_seen[g]) rec_seen[g] = sdr_psfp_gate_pkg::grec_still(sdr_psfp_gate_pkg::GSTATE_RESET);

    // Every gate runs [open][closed] from one base, so all records change
    // in the same cycle every 10 us. The base lies far enough ahead that
    // every change is placed before it. Frames pass the open gate first
    // only, so the records are checked by the bounds and not stopped at
    // the first GATE_REALIGN.
    gate_frames(40, 10);
    wait_idle();
    gate_tc = next_boundary(now.sched + 64'd100_000, MIN_CYCLE);
    min_write(1'b0, gate_tc);
    model_gate = 77;
    gate_cycle = MIN_CYCLE;
    gate_ext = 0;
    commit_gate(now.sched + 64'(ns_per_cycle));
    gate_on = 1'b1;
    while (now.sched < gate_tc + 2 * MIN_CYCLE) @(posedge clk);
    rec_watch = 1'b1;
    run_end = now.sched + 3 * MIN_CYCLE;
    while (now.sched < run_end) @(posedge clk);
    steady_lag = refresh_lag();

    // one commit gives every gate a new list at one change time
    min_write(1'b1, 0);
    model_gate = 77;
    gate_cycle2 = MIN_CYCLE;
    commit_gate(now.sched + 64'(ns_per_cycle));
    gate_done2 = now.sched - 64'(ns_per_cycle);
    tc = next_boundary(gate_done2 + 64'(CFG.config_change_lead_ns), MIN_CYCLE);
    gate_tc2 = tc;
    gate2_on = 1'b1;
    tc_cycle = 0;
    while (u_dut.u_gate.pending_q != '0) begin
      if (tc_cycle == 0 && now.sched >= tc) tc_cycle = cycle;
      if (tc_cycle != 0 && cycle - tc_cycle > 64'(8 * TAKEOVER_BOUND)) break;
      @(posedge clk);
    end
    clear_cycles = (tc_cycle == 0) ? 0 : int'(cycle - tc_cycle);

    // by the bound after Tc every record gives the new list from Tc
    while (now.sched < tc + 64'(TAKEOVER_BOUND * ns_per_cycle)) @(posedge clk);
    wrong = 0;
    foreach (rec_seen[g]) begin
      if (!rec_state(rec_seen[g], tc, state) || !state.open || !state.ipv_valid ||
          state.ipv != SDR_CLASS_W'(MIN_IPV)) begin
        wrong++;
      end
    end

    $display("FIGURE psfp stream gate record refresh %0d cycles at most after a change, 256 gates at the minimum interval changing together (bound %0d)",
             steady_lag, REFRESH_BOUND);
    $display("FIGURE psfp stream gate takeover of 256 gates at one change time, last PENDING clear %0d cycles after it, %0d records without the new list at the bound (bound %0d)",
             clear_cycles, wrong, TAKEOVER_BOUND);
    if (steady_lag > REFRESH_BOUND) begin
      $error("min_interval: a record refreshed %0d cycles after its change, bound %0d", steady_lag,
             REFRESH_BOUND);
      errors++;
    end
    if (tc_cycle == 0 || clear_cycles > TAKEOVER_BOUND) begin
      $error("min_interval: PENDING cleared %0d cycles after the change time, bound %0d",
             clear_cycles, TAKEOVER_BOUND);
      errors++;
    end
    if (wrong != 0) begin
      $error("min_interval: %0d records without the new list from Tc %0d cycles after it", wrong,
             TAKEOVER_BOUND);
      errors++;
    end
  endtask

  // Steady operation with every gate at the minimum interval from one base,
  // so all records change in the same cycle every 10 us, then one commit of
  // every gate at one change time on a boundary of the old lists. Frames of
  // one gate pass in its open intervals and are dropped as closed in the
  // others.
  localparam int unsigned STEADY_CYCLES = 10;

  task automatic min_steady_test();
    logic [63:0] run_end;
    int unsigned steady_lag;

    ns_per_cycle = 2;
    setup_gate_filter(77);
    foreach (rec_seen[g]) rec_seen[g] = sdr_psfp_gate_pkg::grec_still(sdr_psfp_gate_pkg::GSTATE_RESET);
    rec_watch = 1'b1;

    gate_tc = next_boundary(now.sched + 64'd100_000, MIN_CYCLE);
    min_write(1'b0, gate_tc);
    model_gate = 77;
    gate_cycle = MIN_CYCLE;
    gate_ext = 0;
    commit_gate(now.sched + 64'(ns_per_cycle));
    gate_on = 1'b1;
    while (now.sched < gate_tc + MIN_CYCLE) gate_frames(1, 20);

    win_mode = WIN_MIN;
    win_base = gate_tc;
    foreach (win_gate[g]) win_gate[g] = 1'b1;
    win_on = 1'b1;
    run_end = now.sched + STEADY_CYCLES * MIN_CYCLE;
    while (now.sched < run_end) gate_frames(1, 20);
    steady_lag = refresh_lag();

    // the same lists with an IPV, from one change time
    refresh_worst = 0;
    min_write(1'b1, 0);
    model_gate = 77;
    gate_cycle2 = MIN_CYCLE;
    commit_gate(now.sched + 64'(ns_per_cycle));
    gate_done2 = now.sched - 64'(ns_per_cycle);
    gate_tc2 = next_boundary(gate_done2 + 64'(CFG.config_change_lead_ns), MIN_CYCLE);
    win_tc2 = gate_tc2;
    gate2_on = 1'b1;
    run_end = gate_tc2 + 4 * MIN_CYCLE;
    while (now.sched < run_end) gate_frames(1, 20);
    win_on = 1'b0;
    wait_idle();

    $display("FIGURE psfp stream gate record refresh %0d cycles at most after a change, 256 gates at the minimum interval changing together, with frames (bound %0d)",
             steady_lag, REFRESH_BOUND);
    $display("FIGURE psfp stream gate record refresh %0d cycles at most after a change, 256 gates at the minimum interval across one change time of all, with frames (bound %0d)",
             refresh_lag(), REFRESH_BOUND);
    window_report("min_steady");
  endtask

  // Every gate runs one closed interval of 10 to 24 us. One commit opens
  // half of them with bases up to 3 ms in the past, so their change times
  // spread over about 20 us. Each must take over within the bound of its
  // own change time, and its record must give the new list from then on.
  localparam int unsigned SPREAD_FRAME_GATE = 6;

  longint unsigned spread_take[MIN_GATES];

  always @(posedge clk) begin
    for (int g = 0; g < int'(MIN_GATES); g++) begin
      if (u_dut.u_gate.takeover[g] && spread_take[g] == 0) spread_take[g] = cycle;
    end
  end

  task automatic spread_change_test();
    logic [63:0] cycle_time[MIN_GATES];
    logic [63:0] new_cycle[MIN_GATES];
    logic [63:0] base[MIN_GATES];
    logic [63:0] r;
    logic [63:0] first_tc;
    logic [63:0] last_tc;
    longint unsigned tc_cycle[MIN_GATES];
    int unsigned late;
    int unsigned worst;
    gentry_m l[$];

    ns_per_cycle = 2;
    setup_gate_filter(SPREAD_FRAME_GATE);
    foreach (rec_seen[g]) rec_seen[g] = sdr_psfp_gate_pkg::grec_still(sdr_psfp_gate_pkg::GSTATE_RESET);
    rec_watch = 1'b1;

    // every gate closed
    for (int g = 0; g < int'(MIN_GATES); g++) begin
      cycle_time[g] = 64'($urandom_range(10_000, 24_000));
      l.delete();
      l.push_back('{open: 1'b0, ipv_valid: 1'b0, ipv: 0, interval: 32'(cycle_time[g])});
      model_gate = g;
      write_list(l, cycle_time[g], 0, 0);
    end
    commit_gate(now.sched + 64'(ns_per_cycle));
    r = now.sched - 64'(ns_per_cycle) + 64'(CFG.config_change_lead_ns);
    model_gate = SPREAD_FRAME_GATE;
    gate_list.delete();
    gate_list.push_back('{open: 1'b0, ipv_valid: 1'b0, ipv: 0,
                          interval: 32'(cycle_time[SPREAD_FRAME_GATE])});
    gate_cycle = cycle_time[SPREAD_FRAME_GATE];
    gate_tc = change_time(0, gate_cycle, r);
    gate_ext = 0;
    gate_on = 1'b1;
    while (u_dut.u_gate.pending_q != '0) gate_frames(1, 40);
    repeat (1_000) gate_frames(1, 20);

    // half of them opened, the frame gate among them
    foreach (win_change[g]) win_change[g] = (g % 2 == 0);
    for (int g = 0; g < int'(MIN_GATES); g++) begin
      if (!win_change[g]) continue;
      new_cycle[g] = 64'($urandom_range(10_000, 24_000));
      l.delete();
      l.push_back('{open: 1'b1, ipv_valid: 1'b0, ipv: 0, interval: 32'(new_cycle[g])});
      model_gate = g;
      write_list(l, new_cycle[g], 0, 0);
      base[g] = now.sched - 64'($urandom_range(0, (now.sched < 64'd3_000_000) ?
                                                   int'(now.sched) : 3_000_000));
      write_base(g, base[g]);
    end
    model_gate = SPREAD_FRAME_GATE;
    commit_gate(now.sched + 64'(ns_per_cycle));
    r = now.sched - 64'(ns_per_cycle) + 64'(CFG.config_change_lead_ns);
    foreach (spread_take[g]) spread_take[g] = 0;
    first_tc = '1;
    last_tc = 0;
    for (int g = 0; g < int'(MIN_GATES); g++) begin
      tc_cycle[g] = 0;
      if (!win_change[g]) continue;
      win_tc[g] = change_time(base[g], new_cycle[g], r);
      if (win_tc[g] < first_tc) first_tc = win_tc[g];
      if (win_tc[g] > last_tc) last_tc = win_tc[g];
    end
    gate_list2.delete();
    gate_list2.push_back('{open: 1'b1, ipv_valid: 1'b0, ipv: 0,
                           interval: 32'(new_cycle[SPREAD_FRAME_GATE])});
    gate_cycle2 = new_cycle[SPREAD_FRAME_GATE];
    gate_tc2 = win_tc[SPREAD_FRAME_GATE];
    gate_done2 = now.sched - 64'(ns_per_cycle);
    gate2_on = 1'b1;
    $display("spread_change: change times from %0d to %0d, commit done %0d", first_tc, last_tc,
             gate_done2);

    win_mode = WIN_SPREAD;
    foreach (win_gate[g]) win_gate[g] = 1'b1;
    win_on = 1'b1;
    while (now.sched < last_tc + 64'(4 * TAKEOVER_BOUND * ns_per_cycle)) begin
      for (int g = 0; g < int'(MIN_GATES); g++) begin
        if (win_change[g] && tc_cycle[g] == 0 && now.sched >= win_tc[g]) tc_cycle[g] = cycle;
      end
      if ($urandom_range(0, 15) == 0) gate_frames(1, 0);
      else @(posedge clk);
    end
    win_on = 1'b0;
    wait_idle();

    late = 0;
    worst = 0;
    for (int g = 0; g < int'(MIN_GATES); g++) begin
      if (!win_change[g]) continue;
      if (spread_take[g] == 0 || spread_take[g] < tc_cycle[g] ||
          spread_take[g] - tc_cycle[g] > longint'(TAKEOVER_BOUND)) begin
        late++;
        if (late <= WIN_REPORTS) begin
          $display("ERROR gate %0d: change time %0d at cycle %0d, taken over at cycle %0d", g, win_tc[g],
                 tc_cycle[g], spread_take[g]);
        end
      end else if (int'(spread_take[g] - tc_cycle[g]) > int'(worst)) begin
        worst = int'(spread_take[g] - tc_cycle[g]);
      end
    end
    $display("FIGURE psfp stream gate takeover of 128 gates with spread change times, %0d cycles at most after the change time, %0d late (bound %0d)",
             worst, late, TAKEOVER_BOUND);
    $display("FIGURE psfp stream gate record refresh %0d cycles at most after a change, 128 of 256 gates changing at spread change times (bound %0d)",
             refresh_lag(), REFRESH_BOUND);
    if (late != 0) begin
      $error("spread_change: %0d gates taken over late", late);
      errors++;
    end
    window_report("spread_change");
  endtask

  // One gate at 4 ns per cycle, given new lists whose base lies 3,000 ns
  // past the reference time, so the change time is the base itself.
  localparam int unsigned SINGLE_GATE = 3;
  localparam int unsigned SINGLE_CHANGES = 12;
  localparam logic [63:0] SINGLE_OFFSET = 64'd3_000;

  function automatic void single_list(output gentry_m list[$], output logic [63:0] cycle_time);
    int unsigned n;
    bit open;
    list.delete();
    cycle_time = 0;
    n = $urandom_range(2, 3);
    open = 1'($urandom_range(0, 1));
    for (int i = 0; i < int'(n); i++) begin
      int unsigned interval;
      interval = $urandom_range(10_000, 13_000);
      list.push_back('{open: open, ipv_valid: open, ipv: open ? $urandom_range(0, 7) : 0,
                       interval: interval});
      cycle_time += 64'(interval);
      open = !open;
    end
  endfunction

  task automatic single_change_test();
    gentry_m l[$];
    logic [63:0] cycle_time;
    logic [63:0] done_time;
    sdr_ureg_rsp_t rsp;

    ns_per_cycle = 4;
    setup_gate_filter(SINGLE_GATE);
    foreach (rec_seen[g]) rec_seen[g] = sdr_psfp_gate_pkg::grec_still(sdr_psfp_gate_pkg::GSTATE_RESET);
    rec_watch = 1'b1;

    single_list(l, cycle_time);
    gate_list = l;
    gate_cycle = cycle_time;
    gate_ext = 0;
    write_list(l, cycle_time, 0, 0);
    commit_gate(now.sched + 64'(ns_per_cycle));
    gate_tc = next_boundary(now.sched - 64'(ns_per_cycle) + 64'(CFG.config_change_lead_ns),
                            cycle_time);
    gate_on = 1'b1;
    while (now.sched < gate_tc + cycle_time) gate_frames(1, 80);

    win_mode = WIN_MODEL;
    foreach (win_gate[g]) win_gate[g] = (g == SINGLE_GATE);
    win_on = 1'b1;
    for (int k = 0; k < int'(SINGLE_CHANGES); k++) begin
      do begin
        ureg_access(1'b0, gate_reg(model_gate, 'h40), '0, rsp);
      end while (rsp.rdata[0]);
      single_list(l, cycle_time);
      done_time = now.sched + 64'(ns_per_cycle * $urandom_range(300, 5_000));
      gate_list2 = l;
      gate_cycle2 = cycle_time;
      gate_tc2 = done_time + 64'(CFG.config_change_lead_ns) + SINGLE_OFFSET;
      write_list(l, cycle_time, 0, gate_tc2);
      if (now.sched + 64'(8 * ns_per_cycle) > done_time) begin
        $error("test setup: commit done time %0d already passed", done_time);
        errors++;
      end
      commit_gate(done_time);
      gate_done2 = now.sched - 64'(ns_per_cycle);
      if (gate_done2 != done_time) begin
        $error("test setup: commit done at %0d, not %0d", gate_done2, done_time);
        errors++;
      end
      gate2_on = 1'b1;
      while (now.sched < gate_tc2 + cycle_time) gate_frames(1, 80);
      wait_idle();

      // the new list is the model's first list from here on
      gate_list = gate_list2;
      gate_cycle = gate_cycle2;
      gate_tc = gate_tc2;
      gate2_on = 1'b0;
    end
    win_on = 1'b0;
    window_report("single_change");
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic all_test(input int unsigned frames);

    // a first configuration with every meter made valid on a quiet pipeline
    commit_random(24, 1'b1);
    wait_idle();
    repeat (8) @(posedge clk);
    check_tables();

    // traffic with commits in between, buckets kept across rewrites
    for (int f = 0; f < frames; f++) begin
      sdr_cdesc_t d;
      d = random_frame(FILTERS);
      // an occasional long idle period fills the buckets, and a huge dt
      // exercises the saturation of the rate product
      if ($urandom_range(0, 300) == 0) begin
        d.desc.rx_mono = now.mono + 64'h0000_0100_0000_0000;
      end
      send_frame(d);
      repeat ($urandom_range(0, 6)) @(posedge clk);
      if ($urandom_range(0, 400) == 0) begin
        commit_random($urandom_range(1, 20), 1'b0);
      end
      if ($urandom_range(0, 600) == 0) begin
        wait_idle();
        commit_random($urandom_range(1, 20), 1'b1);
        wait_idle();
        // frames that follow a fresh meter must be younger than its commit
        repeat (8) @(posedge clk);
        check_tables();
      end
    end
    wait_idle();
    check_tables();

    gate_test();
  endtask

  initial begin
    int unsigned seed;
    int unsigned frames;
    string test;
    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames)) frames = 4000;
    void'($urandom(seed));
    in_valid = 1'b0;
    stage_valid = 1'b0;
    hrd_valid = 1'b0;
    ureg_valid = 1'b0;
    commit = '0;
    out_ready = 1'b1;
    foreach (flt[i]) flt[i] = '{default: '0};
    foreach (mtr[i]) mtr[i] = '{default: '0};
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (!init_done) @(posedge clk);

    // tables at reset
    check_tables();

    unique case (test)
      "latency": latency_test();
      "realign": realign_test();
      "ext_edge": ext_edge_test();
      "short_pair": short_pair_test();
      "pending_commits": pending_commits_test();
      "take_step": take_step_test();
      "pending_step": pending_step_test();
      "long_step": long_step_test();
      "mass": mass_test(1'b0);
      "mass_frames": mass_test(1'b1);
      "mass_cancel": mass_cancel_test();
      "status_edges": status_edges_test();
      "base_wrap": base_wrap_test();
      "ref_commits": ref_commits_test();
      "cancel_late": cancel_late_test();
      "min_interval": min_interval_test();
      "min_steady": min_steady_test();
      "spread_change": spread_change_test();
      "single_change": single_change_test();
      default: all_test(frames);
    endcase

    $display("frames checked %0d, green %0d yellow %0d red %0d", frames_checked, colour_seen[0],
             colour_seen[1], colour_seen[2]);
    $display("drops: max_sdu %0d blocked %0d gate closed %0d meter %0d, frames with IPV %0d",
             reason_seen[SDR_DROP_MAX_SDU], reason_seen[SDR_DROP_BLOCKED],
             reason_seen[SDR_DROP_GATE_CLOSED], reason_seen[SDR_DROP_METER], ipv_seen);
    while (cnt_q.size() != 0 && cnt_q[0].optional) void'(cnt_q.pop_front());
    if (stat_q.size() != 0 || cnt_q.size() != 0) begin
      $error("events missing: %0d statistics, %0d drop counts", stat_q.size(), cnt_q.size());
      errors++;
    end
    if (errors == 0 && frames_checked > 0) begin
      $display("TEST PASSED %s psfp seed=%0d", test, seed);
    end else begin
      $display("TEST FAILED %s psfp seed=%0d: %0d errors", test, seed, errors);
    end
    $finish;
  end

  initial begin
    #50ms;
    $display("TEST FAILED all psfp: cycle watchdog");
    $finish;
  end

endmodule
