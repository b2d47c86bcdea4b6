// =============================================================================
// sdr_regs_tb.sv : unit testbench of the register file plumbing
// =============================================================================

`timescale 1ps / 1ps

module sdr_regs_tb;

  import sdr_pkg::*;

  localparam sdr_cfg_t CFG = SDR_CFG_ZONE;
  localparam int NPORT = CFG.num_ports;
  localparam int NMAC = CFG.num_mac_ports;
  localparam int NLANES = 6 + NPORT;
  localparam int TIMEOUT = 200;

  // ERR_STATUS bits and the responses of section 11.1
  localparam int E_UNMAPPED = 0;
  localparam int E_STAGE_FULL = 1;
  localparam int E_BANK_LATCHED = 2;
  localparam int E_NOT_READY = 3;
  localparam int E_BAD_WRITE = 4;
  localparam int E_BAD_VALUE = 5;
  localparam int E_NONE = -1;

  // lanes of the staged tables
  localparam int L_FDB = 0;
  localparam int L_SID = 1;
  localparam int L_PSFP = 2;
  localparam int L_FRER = 3;

  // ===========================================================================
  // Clock and design under test
  // ===========================================================================

  logic clk;
  logic core_rst_n;
  logic host_rst_n;
  logic core_fence;
  logic host_fence;
  sdr_axil_req_t axil_req;
  sdr_axil_rsp_t axil_rsp;
  logic irq;
  logic init_done;
  sdr_rcfg_t rcfg;
  sdr_tctl_t tctl;
  sdr_now_t now;
  logic commit_req;
  logic commit_ack;
  logic commit_done;
  sdr_commit_evt_t commit_evt;
  logic [3:0] stage_valid;
  logic [3:0] stage_ready;
  sdr_stage_t [3:0] stage;
  logic [3:0] hrd_valid;
  logic [3:0] hrd_ready;
  sdr_tbl_rd_req_t [3:0] hrd;
  logic [3:0] hrd_rsp_valid;
  sdr_tbl_rd_rsp_t [3:0] hrd_rsp;
  logic [1:0] ureg_valid;
  logic [1:0] ureg_ready;
  sdr_ureg_req_t [1:0] ureg;
  logic [1:0] ureg_rsp_valid;
  sdr_ureg_rsp_t [1:0] ureg_rsp;
  sdr_bank_stat_t gcl_stat;
  sdr_bank_stat_t sg_stat;
  logic stream_blocked;
  sdr_stat_evt_t sf_stat;
  sdr_stat_evt_t rf_stat;
  sdr_ts_evt_t [NMAC-1:0] ts;

  // recovery function counter k of function i, written straight into its bank
  function automatic logic [19:0] rf_addr(input int index, input int k);
    return 20'h14000 + 20'(index * 64 + k * 8);
  endfunction

  task automatic set_rf_counter(input int index, input int k, input logic [63:0] value);
    u_dut.u_cnt.u_rf.g_single.u_ram.g_behav.mem[index][k*64+:64] = value;
  endtask

  // start a read and return once the core engine has passed it to a counter bank
  task automatic start_counter_read(input logic [19:0] addr);
    longint start;
    @(negedge clk);
    axil_req.ar_valid = 1'b1;
    axil_req.ar_addr  = addr;
    axil_req.r_ready  = 1'b1;
    start = cycle;
    while (!u_dut.cnt_rd_req) begin
      @(negedge clk);
      if (axil_rsp.ar_ready) axil_req.ar_valid = 1'b0;
      if (cycle - start > TIMEOUT) fail($sformatf("read 0x%05h not passed to the bank", addr));
    end
    axil_req.ar_valid = 1'b0;
  endtask

  task automatic test_cnt_fence();
    logic [31:0] data;
    logic [1:0] resp;
    longint start;

    // a core reset ends a counter read in flight with NOT_READY
    set_rf_counter(3, 2, 64'h0000_0011_0000_0022);
    start_counter_read(rf_addr(3, 2));
    core_fence = 1'b1;
    @(negedge clk);
    core_rst_n = 1'b0;
    start = cycle;
    while (!axil_rsp.r_valid) begin
      @(negedge clk);
      if (cycle - start > TIMEOUT) fail("counter read cut by a core reset not answered");
    end
    expect_eq("cut read response", axil_rsp.r_resp, SDR_RESP_SLVERR);
    @(negedge clk);
    axil_req.r_ready = 1'b0;
    repeat (3) @(negedge clk);
    core_rst_n = 1'b1;
    repeat (4) @(negedge clk);
    core_fence = 1'b0;
    while (!init_done) @(negedge clk);
    repeat (4) @(negedge clk);
    axi_read(20'h00028, data, resp);
    expect_eq("ERR_STATUS after the cut read", data, 1 << E_NOT_READY);
    axi_write(20'h00028, data, 4'hF, resp);

    // the latched high word does not outlive a core reset
    set_rf_counter(5, 0, 64'h0000_0007_0000_0001);
    check_read(rf_addr(5, 0), E_NONE, data);
    expect_eq("low word", data, 1);
    reset_domain(1'b1);
    while (!init_done) @(negedge clk);
    repeat (4) @(negedge clk);
    check_read(rf_addr(5, 0) + 4, E_NONE, data);
    expect_eq("high word after a core reset", data, 0);

    // a host reset drops the answer of the read it cut
    set_rf_counter(6, 1, 64'h0000_0000_0000_0AAA);
    set_rf_counter(7, 1, 64'h0000_0000_0000_0BBB);
    start_counter_read(rf_addr(6, 1));
    host_fence = 1'b1;
    axil_req   = '0;
    @(negedge clk);
    host_rst_n = 1'b0;
    @(negedge clk);
    host_rst_n = 1'b1;
    @(negedge clk);
    host_fence = 1'b0;
    check_read(rf_addr(7, 1), E_NONE, data);
    expect_eq("counter B after a host reset", data, 32'h0BBB);
    check_read(rf_addr(6, 1), E_NONE, data);
    expect_eq("counter A after a host reset", data, 32'h0AAA);
  endtask

  initial begin
    clk = 1'b0;
    forever begin
      #870 clk = 1'b1;
      #869 clk = 1'b0;
    end
  end

  sdr_regs #(
      .CFG(CFG)
  ) u_dut (
      .clk                 (clk),
      .core_rst_n          (core_rst_n),
      .host_rst_n          (host_rst_n),
      .core_fence_i        (core_fence),
      .host_fence_i        (host_fence),
      .axil_req_i          (axil_req),
      .axil_rsp_o          (axil_rsp),
      .irq_o               (irq),
      .init_done_o         (init_done),
      .core_ready_i        (init_done),
      .rcfg_o              (rcfg),
      .tctl_o              (tctl),
      .now_i               (now),
      .commit_req_o        (commit_req),
      .commit_ack_i        (commit_ack),
      .commit_done_i       (commit_done),
      .commit_evt_o        (commit_evt),
      .fdb_stage_valid_o   (stage_valid[L_FDB]),
      .fdb_stage_ready_i   (stage_ready[L_FDB]),
      .fdb_stage_o         (stage[L_FDB]),
      .fdb_hrd_valid_o     (hrd_valid[L_FDB]),
      .fdb_hrd_ready_i     (hrd_ready[L_FDB]),
      .fdb_hrd_o           (hrd[L_FDB]),
      .fdb_hrd_rsp_valid_i (hrd_rsp_valid[L_FDB]),
      .fdb_hrd_rsp_i       (hrd_rsp[L_FDB]),
      .sid_stage_valid_o   (stage_valid[L_SID]),
      .sid_stage_ready_i   (stage_ready[L_SID]),
      .sid_stage_o         (stage[L_SID]),
      .sid_hrd_valid_o     (hrd_valid[L_SID]),
      .sid_hrd_ready_i     (hrd_ready[L_SID]),
      .sid_hrd_o           (hrd[L_SID]),
      .sid_hrd_rsp_valid_i (hrd_rsp_valid[L_SID]),
      .sid_hrd_rsp_i       (hrd_rsp[L_SID]),
      .psfp_stage_valid_o  (stage_valid[L_PSFP]),
      .psfp_stage_ready_i  (stage_ready[L_PSFP]),
      .psfp_stage_o        (stage[L_PSFP]),
      .psfp_hrd_valid_o    (hrd_valid[L_PSFP]),
      .psfp_hrd_ready_i    (hrd_ready[L_PSFP]),
      .psfp_hrd_o          (hrd[L_PSFP]),
      .psfp_hrd_rsp_valid_i(hrd_rsp_valid[L_PSFP]),
      .psfp_hrd_rsp_i      (hrd_rsp[L_PSFP]),
      .frer_stage_valid_o  (stage_valid[L_FRER]),
      .frer_stage_ready_i  (stage_ready[L_FRER]),
      .frer_stage_o        (stage[L_FRER]),
      .frer_hrd_valid_o    (hrd_valid[L_FRER]),
      .frer_hrd_ready_i    (hrd_ready[L_FRER]),
      .frer_hrd_o          (hrd[L_FRER]),
      .frer_hrd_rsp_valid_i(hrd_rsp_valid[L_FRER]),
      .frer_hrd_rsp_i      (hrd_rsp[L_FRER]),
      .gcl_ureg_valid_o    (ureg_valid[0]),
      .gcl_ureg_ready_i    (ureg_ready[0]),
      .gcl_ureg_o          (ureg[0]),
      .gcl_ureg_rsp_valid_i(ureg_rsp_valid[0]),
      .gcl_ureg_rsp_i      (ureg_rsp[0]),
      .gcl_stat_i          (gcl_stat),
      .sg_ureg_valid_o     (ureg_valid[1]),
      .sg_ureg_ready_i     (ureg_ready[1]),
      .sg_ureg_o           (ureg[1]),
      .sg_ureg_rsp_valid_i (ureg_rsp_valid[1]),
      .sg_ureg_rsp_i       (ureg_rsp[1]),
      .sg_stat_i           (sg_stat),
      .stream_blocked_i    (stream_blocked),
      .free_cells_i        (SDR_CELL_CNT_W'(SDR_NUM_CELLS)),
      .cnt_i               ('0),
      .sf_stat_i           (sf_stat),
      .rf_stat_i           (rf_stat),
      .ts_i                (ts)
  );

  // ===========================================================================
  // Testbench state
  // ===========================================================================

  string             test_name;
  int unsigned       seed;
  longint            cycle;
  int unsigned       checks;

  // staged entries seen per lane, and markers
  sdr_stage_t        staged       [4][$];

  // unit register owners: the next answer and the requests seen
  sdr_ureg_err_e     owner_err;
  logic              owner_bad_write;
  logic [31:0]       owner_rdata;
  logic              owner_latch;
  logic [31:0]       owner_rlatch;
  sdr_ureg_req_t     owner_seen   [2][$];

  // commit events seen
  int unsigned       latch_pulses;
  int unsigned       done_pulses;
  longint unsigned   done_time;

  // ===========================================================================
  // Reporting
  // ===========================================================================

  task automatic fail(input string reason);
    $display("TEST FAILED %s regs seed=%0d: %s", test_name, seed, reason);
    $finish;
  endtask

  task automatic pass();
    $display("regs %s: %0d checks", test_name, checks);
    $display("TEST PASSED %s regs seed=%0d", test_name, seed);
    $finish;
  endtask

  task automatic expect_eq(input string what, input longint unsigned seen,
                           input longint unsigned expected);
    checks++;
    if (seen !== expected) fail($sformatf("%s: 0x%0h, expected 0x%0h", what, seen, expected));
  endtask

  // ===========================================================================
  // Models of the units around the register file
  // ===========================================================================

  // Table owners take every staged entry, and a table read answers after a
  // few cycles with data made from the request. Unit register owners answer
  // after up to 20 cycles, and the commit token is done 5 to 40 cycles after
  // it was acknowledged.
  function automatic logic [127:0] table_data(input int lane, input sdr_tbl_rd_req_t req);
    return {32'(lane), 32'(req.index), 32'(req.tbl), 32'hA5A5_0000 | 32'(req.index)};
  endfunction

  // staging FIFOs take no entry while a host reset drops theirs
  assign stage_ready = {4{!host_fence}};

  bit              hrd_pend     [4];
  int              hrd_wait     [4];
  sdr_tbl_rd_req_t hrd_held     [4];
  bit              ureg_pend    [2];
  int              ureg_wait    [2];
  // a fixed owner response time in cycles, random when negative
  int              owner_delay = -1;
  bit              token_pend;
  int              token_wait;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int l = 0; l < 4; l++) begin
      if (stage_valid[l] && stage_ready[l]) staged[l].push_back(stage[l]);
    end
    if (commit_evt.latch) latch_pulses++;
    if (commit_evt.done) begin
      done_pulses++;
      done_time = commit_evt.done_time;
    end

    for (int l = 0; l < 4; l++) begin
      hrd_rsp_valid[l] <= 1'b0;
      if (hrd_pend[l]) begin
        if (hrd_wait[l] == 0) begin
          hrd_rsp_valid[l] <= 1'b1;
          hrd_rsp[l].data  <= table_data(l, hrd_held[l]);
          hrd_pend[l] = 1'b0;
        end else begin
          hrd_wait[l]--;
        end
      end
      if (hrd_valid[l] && hrd_ready[l]) begin
        hrd_pend[l] = 1'b1;
        hrd_wait[l] = $urandom_range(6, 0);
        hrd_held[l] = hrd[l];
      end
    end

    for (int u = 0; u < 2; u++) begin
      ureg_rsp_valid[u] <= 1'b0;
      if (ureg_pend[u]) begin
        if (ureg_wait[u] == 0) begin
          ureg_rsp_valid[u] <= 1'b1;
          ureg_rsp[u] <= '{err: owner_err, rdata: owner_rdata, latch: owner_latch,
                           rlatch: owner_rlatch, bad_write: owner_bad_write};
          ureg_pend[u] = 1'b0;
        end else begin
          ureg_wait[u]--;
        end
      end
      if (ureg_valid[u] && ureg_ready[u]) begin
        owner_seen[u].push_back(ureg[u]);
        ureg_pend[u] = 1'b1;
        ureg_wait[u] = (owner_delay >= 0) ? owner_delay : $urandom_range(20, 0);
      end
    end

    commit_ack  <= 1'b0;
    commit_done <= 1'b0;
    if (!core_rst_n) begin
      token_pend = 1'b0;
      hrd_pend   = '{default: 1'b0};
      ureg_pend  = '{default: 1'b0};
    end
    if (token_pend) begin
      if (token_wait == 0) begin
        commit_done <= 1'b1;
        token_pend = 1'b0;
      end else begin
        token_wait--;
      end
    end
    if (commit_req && !commit_ack && !token_pend) begin
      commit_ack <= 1'b1;
      token_pend = 1'b1;
      token_wait = $urandom_range(40, 5);
    end
  end

  // schedule time advancing by about one cycle
  always @(posedge clk) begin
    now.sched <= now.sched + 64'd2;
    now.mono  <= now.mono + 64'd2;
    now.ns    <= now.ns + 30'd2;
  end

  // ===========================================================================
  // AXI4-Lite master
  // ===========================================================================

  task automatic axi_write(input logic [19:0] addr, input logic [31:0] data,
                           input logic [3:0] strb, output logic [1:0] resp);
    longint start;
    bit aw_done;
    bit w_done;
    @(negedge clk);
    axil_req.aw_valid = 1'b1;
    axil_req.aw_addr  = addr;
    axil_req.w_valid  = 1'b1;
    axil_req.w_data   = data;
    axil_req.w_strb   = strb;
    axil_req.b_ready  = 1'b1;
    aw_done = 1'b0;
    w_done  = 1'b0;
    start   = cycle;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (axil_rsp.aw_ready && axil_req.aw_valid) aw_done = 1'b1;
      if (axil_rsp.w_ready && axil_req.w_valid) w_done = 1'b1;
      @(negedge clk);
      if (aw_done) axil_req.aw_valid = 1'b0;
      if (w_done) axil_req.w_valid = 1'b0;
      if (cycle - start > TIMEOUT) fail($sformatf("write 0x%05h not taken", addr));
    end
    while (!axil_rsp.b_valid) begin
      @(negedge clk);
      if (cycle - start > TIMEOUT + ((owner_delay > 0) ? owner_delay : 0)) begin
        fail($sformatf("write 0x%05h not answered", addr));
      end
    end
    resp = axil_rsp.b_resp;
    @(negedge clk);
    axil_req.b_ready = 1'b0;
  endtask

  task automatic axi_read(input logic [19:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    longint start;
    @(negedge clk);
    axil_req.ar_valid = 1'b1;
    axil_req.ar_addr  = addr;
    axil_req.r_ready  = 1'b1;
    start = cycle;
    do begin
      @(posedge clk);
      if (cycle - start > TIMEOUT) fail($sformatf("read 0x%05h not taken", addr));
    end while (!axil_rsp.ar_ready);
    @(negedge clk);
    axil_req.ar_valid = 1'b0;
    while (!axil_rsp.r_valid) begin
      @(negedge clk);
      if (cycle - start > TIMEOUT) fail($sformatf("read 0x%05h not answered", addr));
    end
    data = axil_rsp.r_data;
    resp = axil_rsp.r_resp;
    @(negedge clk);
    axil_req.r_ready = 1'b0;
  endtask

  // an access and the ERR_STATUS bit it must set (E_NONE for OKAY)
  task automatic check_write(input logic [19:0] addr, input logic [31:0] data, input int err);
    logic [1:0] resp;
    axi_write(addr, data, 4'hF, resp);
    check_outcome($sformatf("write 0x%05h", addr), resp, err);
  endtask

  task automatic check_read(input logic [19:0] addr, input int err, output logic [31:0] data);
    logic [1:0] resp;
    axi_read(addr, data, resp);
    check_outcome($sformatf("read 0x%05h", addr), resp, err);
  endtask

  task automatic check_outcome(input string what, input logic [1:0] resp, input int err);
    logic [31:0] status;
    logic [1:0] status_resp;
    expect_eq({what, " response"}, resp, (err == E_NONE) ? SDR_RESP_OKAY : SDR_RESP_SLVERR);
    axi_read(20'h00028, status, status_resp);
    expect_eq({what, " ERR_STATUS"}, status, (err == E_NONE) ? 0 : (1 << err));
    if (status != 0) begin
      axi_write(20'h00028, status, 4'hF, status_resp);
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_decode();
    logic [31:0] data;
    logic [1:0] resp;

    logic [19:0] mapped[$];
    logic [19:0] holes[$];
    logic [19:0] read_only[$];

    // mapped registers of every region answer OKAY
    mapped = '{20'h00100, 20'h0011C, 20'h01000, 20'h012B8, 20'h01800, 20'h01ABC, 20'h01C00,
               20'h01C90, 20'h10000, 20'h10AC8, 20'h14000, 20'h17FF8, 20'h18000, 20'h1FFE8};
    foreach (mapped[i]) check_read(mapped[i], E_NONE, data);

    // holes of the address map
    holes = '{20'h00120, 20'h00FFC, 20'h012C0, 20'h017FC, 20'h01AC0, 20'h01CA0, 20'h01D00,
              20'h10028, 20'h10040, 20'h10B00, 20'h18030, 20'h18038, 20'h44200, 20'h47FF0,
              20'h4A000, 20'h4E000, 20'h53000, 20'h55000, 20'h5C000, 20'h6001C, 20'h6003C,
              20'h60050, 20'h68000, 20'h70000, 20'h80024, 20'h8003C, 20'h80090, 20'h81800,
              20'h82800, 20'h83000, 20'hA8000, 20'hBFFFC};
    foreach (holes[i]) begin
      check_read(holes[i], E_UNMAPPED, data);
      expect_eq("unit access for a hole", owner_seen[0].size() + owner_seen[1].size(), 0);
    end

    // writes to read-only registers
    read_only = '{20'h00018, 20'h01034, 20'h01C04, 20'h01C08, 20'h10000, 20'h14000, 20'h18000,
                  20'h60020, 20'h60048, 20'h80040, 20'h80088, 20'h82000, 20'hE0000};
    foreach (read_only[i]) check_write(read_only[i], 32'h1, E_BAD_WRITE);
    expect_eq("unit access for a read-only write", owner_seen[0].size() + owner_seen[1].size(),
              0);

    // a partial write strobe
    axi_write(20'h01800, 32'h1, 4'h1, resp);
    check_outcome("partial write", resp, E_BAD_WRITE);

    // write-only gate commands read zero
    check_read(20'h8008C, E_NONE, data);
    expect_eq("GATE_CMD read", data, 0);
    check_read(20'h6004C, E_NONE, data);
    expect_eq("stream GATE_CMD read", data, 0);
  endtask

  task automatic test_staging();
    logic [31:0] data;
    sdr_stage_t entry;
    logic [19:0] bases[7];
    int lanes[7];
    int tbls[7];
    int indexes[7];

    bases   = '{20'h20000, 20'h40000, 20'h48000, 20'h4C000, 20'h50000, 20'h52000, 20'h54000};
    lanes   = '{L_FDB, L_SID, L_PSFP, L_PSFP, L_FRER, L_FRER, L_FRER};
    tbls    = '{0, 0, 0, 1, 0, 1, 2};
    indexes = '{8191, 1055, 511, 300, 511, 255, 17};

    // words 1 to 3 into the holding register, word 0 stages the entry
    for (int c = 0; c < 7; c++) begin
      logic [19:0] at;
      at = bases[c] + 20'(indexes[c] * 16);
      check_write(at + 4, 32'h1111_0000 + c, E_NONE);
      check_write(at + 8, 32'h2222_0000 + c, E_NONE);
      check_write(at + 12, 32'h3333_0000 + c, E_NONE);
      check_write(at, (tbls[c] == 2 && lanes[c] == L_FRER) ? 32'h0003_0501 : 32'h0C,
                  E_NONE);
      repeat (2) @(negedge clk);
      expect_eq("staged count", staged[lanes[c]].size(), 1);
      entry = staged[lanes[c]].pop_front();
      expect_eq("marker", entry.marker, 0);
      expect_eq("tbl", entry.tbl, tbls[c]);
      expect_eq("index", entry.index, indexes[c]);
      expect_eq("data high", entry.data[127:32],
                {32'h3333_0000 + c, 32'h2222_0000 + c, 32'h1111_0000 + c});

      // reads go to the lane and return the addressed word
      check_read(at + 8, E_NONE, data);
      expect_eq("table read word 2", data, indexes[c]);
      check_read(at + 12, E_NONE, data);
      expect_eq("table read word 3", data, lanes[c]);
    end

    // recovery function words that are out of range are refused
    check_write(20'h54000, 32'h0000_0001, E_BAD_VALUE);
    check_write(20'h54000, 32'h0000_2101, E_BAD_VALUE);
    check_write(20'h54000, 32'h0001_0104, E_BAD_VALUE);
    check_write(20'h54000, 32'h0000_2100, E_NONE);
    check_write(20'h54000, 32'h0002_2005, E_NONE);
    repeat (2) @(negedge clk);
    expect_eq("recovery entries staged", staged[L_FRER].size(), 2);
    staged[L_FRER].delete();

    // 64 entries per lane and commit, then STAGE_FULL
    check_write(20'h10, 32'h1, E_NONE);
    repeat (60) @(negedge clk);
    foreach (staged[l]) staged[l].delete();
    for (int i = 0; i < 64; i++) check_write(20'h50000 + 20'(i * 16), i, E_NONE);
    check_write(20'h50000, 32'h0, E_STAGE_FULL);
    check_write(20'h40000, 32'h0, E_NONE);
    check_write(20'h10, 32'h1, E_NONE);
    repeat (60) @(negedge clk);
    for (int l = 0; l < 4; l++) begin
      entry = staged[l][$];
      expect_eq($sformatf("marker last on lane %0d", l), entry.marker, 1);
    end
    expect_eq("latch pulses", latch_pulses, 2);
    expect_eq("done pulses", done_pulses, 2);
    check_read(20'h00088, E_NONE, data);
    expect_eq("COMMIT_TIME_LO against the done pulse", data, done_time[31:0]);
    check_write(20'h50000, 32'h0, E_NONE);
  endtask

  task automatic test_ureg();
    logic [31:0] data;
    sdr_ureg_req_t seen;
    logic [19:0] addrs[6];
    int owners[6];

    addrs  = '{20'h80000, 20'hA4020, 20'h81008, 20'h60000, 20'h67F84, 20'hD0004};
    owners = '{0, 0, 0, 1, 1, 1};
    for (int c = 0; c < 6; c++) begin
      owner_err       = SDR_UREG_OK;
      owner_bad_write = 1'b0;
      owner_rdata     = 32'hC0DE_0000 + c;
      owner_latch     = 1'b1;
      owner_rlatch    = 32'hBEEF_0000 + c;
      check_read(addrs[c], E_NONE, data);
      expect_eq("unit read data", data, 32'hC0DE_0000 + c);
      expect_eq("owner requests", owner_seen[owners[c]].size(), 1);
      seen = owner_seen[owners[c]].pop_front();
      expect_eq("forwarded address", seen.addr, addrs[c]);
      expect_eq("forwarded read", seen.write, 0);
      check_read(owners[c] == 0 ? 20'h80088 : 20'h60048, E_NONE, data);
      expect_eq("CHANGE_TIME_HI latch", data, 32'hBEEF_0000 + c);

      check_write(addrs[c], 32'h5A5A_0000 + c, E_NONE);
      seen = owner_seen[owners[c]].pop_front();
      expect_eq("forwarded write", seen.write, 1);
      expect_eq("forwarded data", seen.wdata, 32'h5A5A_0000 + c);
    end

    // owner errors
    owner_latch = 1'b0;
    owner_err   = SDR_UREG_LATCHED;
    check_write(20'h81000, 32'h0, E_BANK_LATCHED);
    owner_err = SDR_UREG_BAD_VALUE;
    check_write(20'h60008, 32'h0, E_BAD_VALUE);
    owner_err = SDR_UREG_UNMAPPED;
    check_read(20'h80004, E_UNMAPPED, data);
    owner_err       = SDR_UREG_OK;
    owner_bad_write = 1'b1;
    check_write(20'hC0000, 32'h0, E_BAD_WRITE);
    owner_bad_write = 1'b0;
    foreach (owner_seen[u]) owner_seen[u].delete();

    // a commit with a bad admin bank starts nothing
    gcl_stat.bad_bank = 1'b1;
    check_write(20'h10, 32'h1, E_BAD_VALUE);
    gcl_stat.bad_bank = 1'b0;
    sg_stat.bad_bank  = 1'b1;
    check_write(20'h10, 32'h1, E_BAD_VALUE);
    sg_stat.bad_bank = 1'b0;
    expect_eq("no latch after a refused commit", latch_pulses, 0);
  endtask

  // A list word 0 write to a stream gate whose admin copy runs may wait up
  // to 1,024 cycles for the copy before its response.
  task automatic test_sg_copy_wait();
    logic [31:0] data;
    longint unsigned start;
    owner_err       = SDR_UREG_OK;
    owner_bad_write = 1'b0;
    owner_latch     = 1'b0;
    owner_rdata     = 32'h0000_0001;
    owner_delay     = 1_024 + 8;
    start           = cycle;
    check_write(20'hC0000, 32'h1, E_NONE);
    expect_eq("forwarded list write", owner_seen[1].size(), 1);
    void'(owner_seen[1].pop_front());
    if (cycle - start < 1_024) fail($sformatf("list write answered after %0d cycles", cycle - start));
    owner_delay = -1;
    check_read(20'hC0000, E_NONE, data);
    expect_eq("list word read after the wait", data, 32'h0000_0001);
    void'(owner_seen[1].pop_front());
    check_read(20'h80000, E_NONE, data);
    void'(owner_seen[0].pop_front());
  endtask

  task automatic push_ts(input int port, input int cookie);
    @(negedge clk);
    ts[port] = '{valid: 1'b1, cookie: 16'(cookie), sec: 32'h1000 + cookie, ns: 30'(cookie * 7)};
    @(negedge clk);
    ts[port] = '0;
  endtask

  task automatic test_ts();
    logic [31:0] data;

    // empty FIFO pops nothing
    check_read(20'h01C14, E_NONE, data);
    expect_eq("empty pop", data, 0);

    // entries come back in order with their times
    for (int i = 0; i < 5; i++) push_ts(1, 100 + i);
    push_ts(9, 7);
    repeat (20) @(negedge clk);
    check_read(20'h01C10, E_NONE, data);
    expect_eq("level", data, 5);
    check_read(20'h00020, E_NONE, data);
    expect_eq("TS_READY", data[5], 1);
    for (int i = 0; i < 5; i++) begin
      check_read(20'h01C14, E_NONE, data);
      expect_eq("pop", data, 32'h8000_0000 | (100 + i));
      check_read(20'h01C18, E_NONE, data);
      expect_eq("TS_NS", data, (100 + i) * 7);
      check_read(20'h01C1C, E_NONE, data);
      expect_eq("TS_SEC", data, 32'h1000 + 100 + i);
    end
    check_read(20'h01C94, E_NONE, data);
    expect_eq("other port", data, 32'h8000_0007);

    // the 17th entry is lost and sets OVERFLOW
    for (int i = 0; i < 17; i++) push_ts(3, i);
    repeat (20) @(negedge clk);
    check_read(20'h01C30, E_NONE, data);
    expect_eq("full with overflow", data, 32'h0000_0110);
    check_read(20'h00020, E_NONE, data);
    expect_eq("TS_OVERFLOW", data[6], 1);
    check_write(20'h01C30, 32'h100, E_NONE);
    check_read(20'h01C30, E_NONE, data);
    expect_eq("overflow cleared", data, 32'h0000_0010);
  endtask

  // ===========================================================================
  // Port and shaper registers of every port
  // ===========================================================================

  // writable fields of the port registers at +0x00 to +0x38
  function automatic logic [31:0] port_reg_mask(input int offset);
    unique case (offset)
      'h00: return 32'h0003_7FFF;
      'h04: return 32'hFFFF_FFFF;
      'h38: return 32'h0000_FFFF;
      'h30: return 32'h0000_00FF;
      'h34: return 32'h0000_0000;
      default: return 32'h0000_3FFF;
    endcase
  endfunction

  // the runtime configuration of a port against the words of its registers
  task automatic check_port_cfg(input string when, input int p, input logic [31:0] word[16],
                                input logic [31:0] shaper[8][2]);
    expect_eq($sformatf("%s: port %0d pvid", when, p), rcfg.port[p].pvid, word[0][11:0]);
    expect_eq($sformatf("%s: port %0d def_pcp", when, p), rcfg.port[p].def_pcp, word[0][14:12]);
    expect_eq($sformatf("%s: port %0d learn_en", when, p), rcfg.port[p].learn_en, word[0][16]);
    expect_eq($sformatf("%s: port %0d vlan_strip", when, p), rcfg.port[p].vlan_strip,
              word[0][17]);
    expect_eq($sformatf("%s: port %0d rx_latency", when, p), rcfg.port[p].rx_latency_ns,
              word[1][15:0]);
    expect_eq($sformatf("%s: port %0d tx_latency", when, p), rcfg.port[p].tx_latency_ns,
              word[1][31:16]);
    expect_eq($sformatf("%s: port %0d ingress_limit", when, p), rcfg.port[p].ingress_limit,
              word[2][13:0]);
    expect_eq($sformatf("%s: port %0d egress_limit", when, p), rcfg.port[p].egress_limit,
              word[3][13:0]);
    for (int c = 0; c < 8; c++) begin
      expect_eq($sformatf("%s: port %0d class_limit %0d", when, p, c),
                rcfg.port[p].class_limit[c], word[4+c][13:0]);
      expect_eq($sformatf("%s: port %0d cbs_en %0d", when, p, c), rcfg.port[p].cbs_en[c],
                shaper[c][0][0]);
      expect_eq($sformatf("%s: port %0d idle_slope %0d", when, p, c),
                rcfg.port[p].idle_slope[c], shaper[c][1][23:0]);
    end
    expect_eq($sformatf("%s: port %0d ps_per_byte", when, p), rcfg.port[p].ps_per_byte,
              word[14][15:0]);
  endtask

  task automatic test_port_regs();
    logic [31:0] data;
    logic [31:0] expected;
    logic [31:0] port_model[NPORT][16];
    logic [31:0] cbs_model[NPORT][8][2];
    logic [19:0] addr;

    // every register gets its own random value, so that a wrong port or
    // field select reads back another one
    for (int p = 0; p < NPORT; p++) begin
      for (int r = 0; r < 15; r++) begin
        data = $urandom();
        addr = 20'h01000 + 20'(p * 64 + r * 4);
        if (r == 'h34 / 4) begin
          check_write(addr, data, E_BAD_WRITE);
          port_model[p][r] = 0;
        end else begin
          check_write(addr, data, E_NONE);
          port_model[p][r] = data & port_reg_mask(r * 4);
          if (r == 'h30 / 4 && p == CFG.cpu_port) port_model[p][r] = 0;
        end
      end
      for (int c = 0; c < 8; c++) begin
        data = $urandom();
        check_write(20'h01800 + 20'(p * 64 + c * 8), data, E_NONE);
        cbs_model[p][c][0] = data & 32'h1;
        data = $urandom();
        check_write(20'h01804 + 20'(p * 64 + c * 8), data, E_NONE);
        cbs_model[p][c][1] = data & 32'h00FF_FFFF;
      end
    end

    // ports read back in a shuffled order
    for (int k = 0; k < NPORT; k++) begin
      int p;
      p = (k * 7 + 3) % NPORT;
      for (int r = 0; r < 15; r++) begin
        check_read(20'h01000 + 20'(p * 64 + r * 4), E_NONE, data);
        expected = port_model[p][r];
        expect_eq($sformatf("port %0d register 0x%02h", p, r * 4), data, expected);
      end
      for (int c = 0; c < 8; c++) begin
        check_read(20'h01800 + 20'(p * 64 + c * 8), E_NONE, data);
        expect_eq($sformatf("port %0d CBS_CTRL %0d", p, c), data, cbs_model[p][c][0]);
        check_read(20'h01804 + 20'(p * 64 + c * 8), E_NONE, data);
        expect_eq($sformatf("port %0d IDLE_SLOPE %0d", p, c), data, cbs_model[p][c][1]);
      end
      check_port_cfg("written", p, port_model[p], cbs_model[p]);
    end
  endtask

  // global registers that the host writes, with their reset values and fields
  localparam int NGLOBAL = 10;
  localparam logic [19:0] GLOBAL_ADDR[NGLOBAL] = '{
      20'h30, 20'h34, 20'h38, 20'h3C, 20'h40, 20'h50, 20'h54, 20'h70, 20'h74, 20'h78
  };
  localparam logic [31:0] GLOBAL_RESET[NGLOBAL] = '{
      32'h0000_05F2,
      32'h0000_F1C1,
      32'h01AC_688C,
      32'h0000_2000,
      32'h00FA_C688,
      32'hBD37_A6F5,
      32'h0000_0001,
      32'h0,
      32'h0,
      32'h0
  };
  localparam logic [31:0] GLOBAL_MASK[NGLOBAL] = '{
      32'h0000_0FFF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'h0000_3FFF,
      32'h00FF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_00FF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF
  };

  function automatic logic [31:0] port_reg_reset(input int p, input int offset);
    unique case (offset)
      'h00: return 32'h0001_0001;
      'h04, 'h30, 'h34: return 32'h0;
      'h38: return CFG.port_10g[p] ? 32'd800 : 32'd8000;
      default: return 32'h0000_2000;
    endcase
  endfunction

  // every host-written core register reads its reset value
  task automatic check_reset_values(input string when);
    logic [31:0] data;
    logic [31:0] word[16];
    for (int g = 0; g < NGLOBAL; g++) begin
      check_read(GLOBAL_ADDR[g], E_NONE, data);
      expect_eq($sformatf("%s: global 0x%03h", when, GLOBAL_ADDR[g]), data, GLOBAL_RESET[g]);
    end
    for (int p = 0; p < NPORT; p++) begin
      for (int r = 0; r < 15; r++) begin
        check_read(20'h01000 + 20'(p * 64 + r * 4), E_NONE, data);
        expect_eq($sformatf("%s: port %0d register 0x%02h", when, p, r * 4), data,
                  port_reg_reset(p, r * 4));
      end
      for (int w = 0; w < 16; w++) begin
        check_read(20'h01800 + 20'(p * 64 + w * 4), E_NONE, data);
        expect_eq($sformatf("%s: port %0d shaper word %0d", when, p, w), data, 0);
      end
      for (int r = 0; r < 16; r++) word[r] = port_reg_reset(p, r * 4);
      check_port_cfg(when, p, word, '{default: '{default: 0}});
    end
    expect_eq($sformatf("%s: max_frame_len", when), rcfg.max_frame_len, 12'd1522);
    expect_eq($sformatf("%s: rtag_etype", when), rcfg.rtag_etype, 16'hF1C1);
    expect_eq($sformatf("%s: aging_period", when), rcfg.aging_period, 32'h01AC_688C);
    expect_eq($sformatf("%s: pool_limit", when), rcfg.pool_limit, 14'h2000);
    expect_eq($sformatf("%s: pcp_class", when), rcfg.pcp_class, 24'hFA_C688);
  endtask

  task automatic test_reset_values();
    logic [31:0] data;
    logic [31:0] value;

    check_reset_values("after reset");

    // written values read back through their fields, MAX_FRAME_LEN capped
    for (int g = 0; g < NGLOBAL; g++) begin
      value = $urandom();
      check_write(GLOBAL_ADDR[g], value, E_NONE);
      check_read(GLOBAL_ADDR[g], E_NONE, data);
      if (GLOBAL_ADDR[g] == 20'h30 && value[11:0] > 12'd2048) value = 32'd2048;
      expect_eq($sformatf("global 0x%03h written", GLOBAL_ADDR[g]), data,
                value & GLOBAL_MASK[g]);
    end
    check_write(20'h30, 32'd64, E_NONE);
    check_read(20'h30, E_NONE, data);
    expect_eq("MAX_FRAME_LEN below the cap", data, 64);
    expect_eq("max_frame_len below the cap", rcfg.max_frame_len, 12'd64);
    for (int g = 1; g < 5; g++) begin
      value = $urandom();
      check_write(GLOBAL_ADDR[g], value, E_NONE);
      unique case (g)
        1: expect_eq("rtag_etype written", rcfg.rtag_etype, value[15:0]);
        2: expect_eq("aging_period written", rcfg.aging_period, value);
        3: expect_eq("pool_limit written", rcfg.pool_limit, value[13:0]);
        default: expect_eq("pcp_class written", rcfg.pcp_class, value[23:0]);
      endcase
    end
    for (int p = 0; p < NPORT; p++) begin
      for (int r = 0; r < 15; r++) begin
        if (r != 'h34 / 4) check_write(20'h01000 + 20'(p * 64 + r * 4), $urandom(), E_NONE);
      end
      for (int w = 0; w < 16; w++) check_write(20'h01800 + 20'(p * 64 + w * 4), '1, E_NONE);
    end

    // a core reset brings back every reset value, a host reset keeps them
    reset_domain(1'b0);
    check_read(20'h01800, E_NONE, data);
    expect_eq("CBS_CTRL kept by a host reset", data, 1);
    reset_domain(1'b1);
    while (!init_done) @(negedge clk);
    repeat (4) @(negedge clk);
    check_reset_values("after a core reset");
  endtask

  task automatic test_misc();
    logic [31:0] data;

    // shapers reach the runtime configuration
    check_write(20'h01800 + 20'(3 * 64 + 5 * 8), 32'h1, E_NONE);
    check_write(20'h01804 + 20'(3 * 64 + 5 * 8), 32'hFF12_3456, E_NONE);
    repeat (2) @(negedge clk);
    expect_eq("cbs_en", rcfg.port[3].cbs_en, 8'h20);
    expect_eq("idle_slope", rcfg.port[3].idle_slope[5], 24'h12_3456);
    check_read(20'h01804 + 20'(3 * 64 + 5 * 8), E_NONE, data);
    expect_eq("IDLE_SLOPE read", data, 32'h0012_3456);

    // a latent error sets its status bit and the interrupt
    @(negedge clk);
    rf_stat = '{valid: 1'b1, index: 9'd37, incr: 8'h80, lost: 0};
    @(negedge clk);
    rf_stat = '0;
    repeat (4) @(negedge clk);
    check_read(20'h00104, E_NONE, data);
    expect_eq("LATENT_STATUS 1", data, 32'h20);
    check_write(20'h00104, 32'h20, E_NONE);
    check_read(20'h00104, E_NONE, data);
    expect_eq("LATENT_STATUS cleared", data, 0);

    // status levels and interrupt events of the bank owners
    gcl_stat.realign = 1'b1;
    sg_stat.realign  = 1'b1;
    repeat (3) @(negedge clk);
    check_read(20'h00008, E_NONE, data);
    expect_eq("STATUS realign", data[3:2], 2'b11);
    gcl_stat.realign = 1'b0;
    sg_stat.realign  = 1'b0;
    check_write(20'h00020, 32'h1FF, E_NONE);
    @(negedge clk);
    sg_stat.gate_change = 1'b1;
    stream_blocked      = 1'b1;
    @(negedge clk);
    sg_stat.gate_change = 1'b0;
    stream_blocked      = 1'b0;
    repeat (4) @(negedge clk);
    check_read(20'h00020, E_NONE, data);
    expect_eq("IRQ_STATUS", data[8:4], 5'b11000);
    check_write(20'h00024, 32'h80, E_NONE);
    repeat (3) @(negedge clk);
    expect_eq("irq", irq, 1);
  endtask

  // fence, reset, release and drop the fence, as the reset controller does
  task automatic reset_domain(input bit core);
    @(negedge clk);
    if (core) core_fence = 1'b1;
    else host_fence = 1'b1;
    @(negedge clk);
    if (core) core_rst_n = 1'b0;
    else host_rst_n = 1'b0;
    repeat (4) @(negedge clk);
    if (core) core_rst_n = 1'b1;
    else host_rst_n = 1'b1;
    repeat (4) @(negedge clk);
    if (core) core_fence = 1'b0;
    else host_fence = 1'b0;
  endtask

  task automatic test_host_reset();
    logic [31:0] data;

    // entries ahead of a marker survive, the ones behind it are dropped
    for (int i = 0; i < 10; i++) check_write(20'h40000 + 20'(i * 16), i, E_NONE);
    check_write(20'h10, 32'h1, E_NONE);
    for (int i = 0; i < 30; i++) check_write(20'h40000 + 20'(i * 16), i, E_NONE);
    check_write(20'h00024, 32'h1FF, E_NONE);
    check_write(20'h01800, 32'h1, E_NONE);
    reset_domain(1'b0);
    expect_eq("irq low after a host reset", irq, 0);

    // the lane count restarts, host registers are at reset, core ones kept
    repeat (60) @(negedge clk);
    for (int i = 0; i < 64; i++) check_write(20'h40000 + 20'(i * 16), i, E_NONE);
    check_write(20'h40000, 32'h0, E_STAGE_FULL);
    check_read(20'h00024, E_NONE, data);
    expect_eq("IRQ_MASK after a host reset", data, 0);
    check_read(20'h01800, E_NONE, data);
    expect_eq("CBS_CTRL kept", data, 1);
    check_read(20'h00018, E_NONE, data);
    expect_eq("CONFIG_VERSION", data, 1);
  endtask

  task automatic test_core_reset();
    logic [31:0] data;
    logic [1:0] resp;

    // a commit cut by a core reset is reported aborted
    check_write(20'h01800, 32'h1, E_NONE);
    check_write(20'h10, 32'h1, E_NONE);
    reset_domain(1'b1);

    // until READY only ID, BUILD and STATUS answer
    axi_read(20'h01800, data, resp);
    expect_eq("core register while not ready", resp, SDR_RESP_SLVERR);
    axi_read(20'h00000, data, resp);
    expect_eq("ID", data, 32'h5344_5254);
    expect_eq("ID response", resp, SDR_RESP_OKAY);
    axi_read(20'h00008, data, resp);
    expect_eq("STATUS not ready", data[0], 0);
    while (!init_done) @(negedge clk);
    repeat (4) @(negedge clk);
    axi_read(20'h00028, data, resp);
    expect_eq("NOT_READY", data, 32'h8);
    axi_write(20'h00028, data, 4'hF, resp);
    check_read(20'h00014, E_NONE, data);
    expect_eq("COMMIT_STATUS aborted", data[1], 1);
    check_read(20'h00020, E_NONE, data);
    expect_eq("IRQ COMMIT_ABORTED", data[1], 1);
    check_read(20'h01800, E_NONE, data);
    expect_eq("CBS_CTRL at reset", data, 0);
    check_read(20'h00018, E_NONE, data);
    expect_eq("CONFIG_VERSION at reset", data, 0);
  endtask

  task automatic test_host_commit();
    logic [31:0] data;

    // a host reset that meets a commit request before its markers drops it
    for (int i = 0; i < 5; i++) check_write(20'h40000 + 20'(i * 16), i, E_NONE);
    @(negedge clk);
    axil_req.aw_valid = 1'b1;
    axil_req.aw_addr  = 20'h10;
    axil_req.w_valid  = 1'b1;
    axil_req.w_data   = 32'h1;
    axil_req.w_strb   = 4'hF;
    while (!u_dut.commit_start) @(negedge clk);
    host_fence        = 1'b1;
    axil_req          = '0;
    @(negedge clk);
    host_rst_n = 1'b0;
    repeat (4) @(negedge clk);
    host_rst_n = 1'b1;
    repeat (4) @(negedge clk);
    host_fence = 1'b0;
    repeat (60) @(negedge clk);
    expect_eq("latch pulses", latch_pulses, 0);
    expect_eq("done pulses", done_pulses, 0);
    foreach (staged[l]) begin
      foreach (staged[l][i]) expect_eq("no marker", staged[l][i].marker, 0);
    end
    check_read(20'h00018, E_NONE, data);
    expect_eq("CONFIG_VERSION", data, 0);

    // the next request runs
    check_write(20'h10, 32'h1, E_NONE);
    repeat (60) @(negedge clk);
    check_read(20'h00018, E_NONE, data);
    expect_eq("CONFIG_VERSION", data, 1);
    expect_eq("latch pulses", latch_pulses, 1);
  endtask

  // commit done sets COMMIT_STATUS.DONE and IRQ_STATUS.COMMIT_DONE, each
  // cleared on its own
  task automatic test_commit_irq();
    logic [31:0] data;

    check_write(20'h00024, 32'h1, E_NONE);
    check_read(20'h00020, E_NONE, data);
    expect_eq("IRQ_STATUS before a commit", data, 0);
    expect_eq("irq before a commit", irq, 0);

    for (int n = 1; n <= 2; n++) begin
      check_write(20'h10, 32'h1, E_NONE);
      repeat (60) @(negedge clk);
      expect_eq("done pulses", done_pulses, n);
      check_read(20'h00014, E_NONE, data);
      expect_eq("COMMIT_STATUS.DONE", data[1:0], 2'b01);
      check_read(20'h00020, E_NONE, data);
      expect_eq("IRQ_STATUS.COMMIT_DONE", data, 1);
      expect_eq("irq on COMMIT_DONE", irq, 1);

      check_write(20'h00020, 32'h1, E_NONE);
      repeat (3) @(negedge clk);
      check_read(20'h00020, E_NONE, data);
      expect_eq("IRQ_STATUS after its clear", data, 0);
      expect_eq("irq after the clear", irq, 0);
      check_read(20'h00014, E_NONE, data);
      expect_eq("COMMIT_STATUS.DONE kept", data[0], 1);
      check_write(20'h00014, 32'h1, E_NONE);
      check_read(20'h00014, E_NONE, data);
      expect_eq("COMMIT_STATUS after its clear", data[1:0], 2'b00);
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "decode";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle           = 0;
    checks          = 0;
    latch_pulses    = 0;
    done_pulses     = 0;
    axil_req        = '0;
    now             = '0;
    commit_ack      = 1'b0;
    commit_done     = 1'b0;
    hrd_ready       = '1;
    hrd_rsp_valid   = '0;
    hrd_rsp         = '0;
    ureg_ready      = '1;
    ureg_rsp_valid  = '0;
    ureg_rsp        = '0;
    gcl_stat        = '0;
    sg_stat         = '0;
    stream_blocked  = 1'b0;
    sf_stat         = '0;
    rf_stat         = '0;
    ts              = '0;
    owner_err       = SDR_UREG_OK;
    owner_bad_write = 1'b0;
    owner_rdata     = '0;
    owner_latch     = 1'b0;
    owner_rlatch    = '0;
    core_fence      = 1'b0;
    host_fence      = 1'b0;
    core_rst_n      = 1'b1;
    host_rst_n      = 1'b1;
    #1;
    core_rst_n = 1'b0;
    host_rst_n = 1'b0;
    repeat (4) @(negedge clk);
    core_rst_n = 1'b1;
    host_rst_n = 1'b1;
    while (!init_done) @(negedge clk);
    repeat (4) @(negedge clk);

    unique case (test_name)
      "decode": test_decode();
      "staging": test_staging();
      "ureg": test_ureg();
      "sg_copy_wait": test_sg_copy_wait();
      "ts": test_ts();
      "misc": test_misc();
      "port_regs": test_port_regs();
      "host_reset": test_host_reset();
      "core_reset": test_core_reset();
      "host_commit": test_host_commit();
      "commit_irq": test_commit_irq();
      "cnt_fence": test_cnt_fence();
      "reset_values": test_reset_values();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    pass();
  end

endmodule
