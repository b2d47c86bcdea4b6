// =============================================================================
// sdr_regs_axil.sv : AXI4-Lite slave and host-domain registers
// =============================================================================

module sdr_regs_axil
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter type axil_req_t = sdr_axil_req_t,
    parameter type axil_rsp_t = sdr_axil_rsp_t,
    localparam int unsigned AW = SDR_AXIL_ADDR_W,
    localparam int unsigned DW = SDR_AXIL_DATA_W,
    localparam int unsigned HOLD_W = SDR_TBL_DATA_W - DW,
    localparam int unsigned LATCH_W = 32 + SDR_NS_W
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    host_fence_i,
    input  logic                    core_fence_i,
    // verilator lint_off UNUSEDSIGNAL
    // protection bits are accepted and ignored
    input  axil_req_t               axil_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output axil_rsp_t               axil_rsp_o,
    output logic                    irq_o,
    // core state seen from the host side
    input  logic                    core_ready_i,
    input  logic                    core_busy_i,
    input  logic                    core_done_i,
    // PORT_REALIGN and STREAM_REALIGN levels
    input  logic      [        1:0] core_realign_i,
    // IRQ_STATUS events of the core, one-cycle pulses in the bit positions
    input  logic      [        8:0] core_irq_i,
    // one access at a time into the core domain
    output logic                    creq_valid_o,
    input  logic                    creq_ready_i,
    output logic                    creq_we_o,
    output logic      [     AW-1:0] creq_addr_o,
    output logic      [     DW-1:0] creq_wdata_o,
    output logic      [ HOLD_W-1:0] creq_hold_o,
    input  logic                    crsp_valid_i,
    input  logic      [     DW-1:0] crsp_rdata_i,
    // ERR_STATUS cause found by the core, zero for OKAY
    input  logic      [        6:0] crsp_err_i,
    // high word, seconds or timestamp that the read latches on this side
    input  logic                    crsp_latch_valid_i,
    input  logic      [LATCH_W-1:0] crsp_latch_i
);

  // ===========================================================================
  // Register numbers
  // ===========================================================================

  localparam logic [31:0] ID_VALUE = 32'h5344_5254;
  localparam logic [31:0] BUILD_VALUE = {
    8'h00, 8'(CFG.num_queues), 8'(CFG.num_ctx), 4'(CFG.cpu_port), 4'(CFG.num_mac_ports)
  };

  localparam logic [AW-1:0] A_ID = 'h00000;
  localparam logic [AW-1:0] A_BUILD = 'h00004;
  localparam logic [AW-1:0] A_STATUS = 'h00008;
  localparam logic [AW-1:0] A_COMMIT_CTRL = 'h00010;
  localparam logic [AW-1:0] A_COMMIT_STATUS = 'h00014;
  localparam logic [AW-1:0] A_CONFIG_VERSION = 'h00018;
  localparam logic [AW-1:0] A_CONFIG_LEAD = 'h0001C;
  localparam logic [AW-1:0] A_IRQ_STATUS = 'h00020;
  localparam logic [AW-1:0] A_IRQ_MASK = 'h00024;
  localparam logic [AW-1:0] A_ERR_STATUS = 'h00028;
  localparam logic [AW-1:0] A_FREE_CELLS = 'h00044;
  localparam logic [AW-1:0] A_TIME_NS = 'h00058;
  localparam logic [AW-1:0] A_TIME_SEC_LO = 'h0005C;
  localparam logic [AW-1:0] A_TIME_SEC_HI = 'h00060;
  localparam logic [AW-1:0] A_SCHED_LO = 'h00064;
  localparam logic [AW-1:0] A_SCHED_HI = 'h00068;
  localparam logic [AW-1:0] A_TIME_CMD = 'h0007C;
  localparam logic [AW-1:0] A_MONO_LO = 'h00080;
  localparam logic [AW-1:0] A_MONO_HI = 'h00084;
  localparam logic [AW-1:0] A_COMMIT_TIME_LO = 'h00088;
  localparam logic [AW-1:0] A_COMMIT_TIME_HI = 'h0008C;

  localparam logic [AW-1:0] A_LATENT_FIRST = 'h00100;
  localparam logic [AW-1:0] A_LATENT_LAST = 'h0011C;

  localparam int unsigned NMAC = CFG.num_mac_ports;
  localparam int unsigned TS_PORT_W = (NMAC > 1) ? $clog2(NMAC) : 1;

  // error status bits
  localparam int unsigned ERR_UNMAPPED = 0;
  localparam int unsigned ERR_NOT_READY = 3;
  localparam int unsigned ERR_BAD_WRITE = 4;
  localparam int unsigned ERR_W = 7;

  // interrupt bits raised here, the others come from the core
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_ABORT = 1;
  localparam int unsigned IRQ_HOST_ERR = 2;
  localparam int unsigned IRQ_W = 9;

  // ===========================================================================
  // Address decode
  // ===========================================================================

  // host-side read latches
  typedef enum logic [2:0] {
    LATCH_NONE,
    LATCH_CHANGE,
    LATCH_TS_NS,
    LATCH_TS_SEC
  } latch_e;

  typedef struct packed {
    logic   mapped;
    logic   read_only;
    logic   always_on;
    logic   host;
    latch_e latch;
  } decode_t;

  function automatic decode_t decode(input logic [AW-1:0] addr, input logic we);
    decode_t d;
    logic [7:0] port;
    logic [4:0] id;
    logic [13:0] offset;
    d = '{mapped: 1'b0, read_only: 1'b0, always_on: 1'b0, host: 1'b0, latch: LATCH_NONE};
    if (addr[1:0] != 2'b00) begin
      return d;
    end

    // global block
    if (addr[AW-1:12] == '0) begin
      unique case (addr)
        A_ID, A_BUILD, A_STATUS: begin
          d.mapped    = 1'b1;
          d.read_only = 1'b1;
          d.always_on = 1'b1;
          d.host      = 1'b1;
        end
        A_COMMIT_CTRL, A_TIME_CMD: begin
          d.mapped = 1'b1;
          d.host   = !we;
        end
        A_COMMIT_STATUS, A_IRQ_STATUS, A_IRQ_MASK, A_ERR_STATUS: begin
          d.mapped = 1'b1;
          d.host   = 1'b1;
        end
        A_CONFIG_LEAD, A_TIME_SEC_LO, A_TIME_SEC_HI, A_SCHED_HI, A_MONO_HI, A_COMMIT_TIME_HI: begin
          d.mapped    = 1'b1;
          d.read_only = 1'b1;
          d.host      = 1'b1;
        end
        A_CONFIG_VERSION, A_FREE_CELLS, A_TIME_NS, A_SCHED_LO, A_MONO_LO, A_COMMIT_TIME_LO: begin
          d.mapped    = 1'b1;
          d.read_only = 1'b1;
        end
        'h00030, 'h00034, 'h00038, 'h0003C, 'h00040, 'h00050, 'h00054, 'h00070, 'h00074,
            'h00078: begin
          d.mapped = 1'b1;
        end
        default: d.mapped = (addr >= A_LATENT_FIRST) && (addr <= A_LATENT_LAST);
      endcase
    end

    // ports, shapers and timestamp FIFOs
    if (addr[AW-1:12] == 'h01) begin
      unique case (addr[11:10])
        2'b10: d.mapped = (32'(addr[9:6]) < CFG.num_ports);
        2'b11: begin
          d.mapped    = (addr[9:8] == 2'b00) && (32'(addr[7:4]) < NMAC);
          d.read_only = (addr[3:2] != 2'b00);
          d.host      = addr[3];
          d.latch     = addr[2] ? LATCH_TS_SEC : LATCH_TS_NS;
        end
        default: begin
          port = 8'(addr[11:6]);
          if (32'(port) < CFG.num_ports && addr[5:2] <= 4'hE) begin
            d.mapped    = 1'b1;
            d.read_only = (addr[5:2] == 4'hD);
          end
        end
      endcase
    end

    // port, recovery function and stream filter counters
    if (addr[AW-1:16] == 4'h1) begin
      port = addr[15:8];
      id   = addr[7:3];
      if (addr[15]) begin
        d.mapped = (32'(addr[14:6]) < CFG.num_filters) && (addr[5:3] <= 3'd5);
      end else if (addr[14]) begin
        d.mapped = (32'(addr[13:6]) < CFG.num_recovery);
      end else begin
        d.mapped = (32'(port) < CFG.num_ports) && (id <= 5'd4 || (id >= 5'd9 && id <= 5'd26));
      end
      d.read_only = 1'b1;
    end

    // staged tables, words 1 to 3 written into the holding register
    if ((addr[AW-1:17] == 3'b001)
        || (addr[AW-1:15] == 5'b01000 && 32'(addr[14:4]) < CFG.sid_sets * CFG.sid_ways + CFG.sid_cam)
        || (addr[AW-1:13] == 7'b0100100) || (addr[AW-1:13] == 7'b0100110)
        || (addr[AW-1:13] == 7'b0101000) || (addr[AW-1:12] == 8'h52)
        || (addr[AW-1:12] == 8'h54)) begin
      d.mapped = 1'b1;
      d.host   = we && (addr[3:2] != 2'b00);
    end

    // stream gate parameters
    if (addr[AW-1:15] == 5'b01100 && 32'(addr[14:7]) < CFG.num_stream_gates) begin
      offset = 14'(addr[6:0]);
      if (offset <= 14'h018) begin
        d.mapped = 1'b1;
      end else if (offset >= 14'h020 && offset <= 14'h044 && offset != 14'h03C) begin
        d.mapped    = 1'b1;
        d.read_only = 1'b1;
      end else if (offset == 14'h048) begin
        d.mapped    = 1'b1;
        d.read_only = 1'b1;
        d.host      = 1'b1;
        d.latch     = LATCH_CHANGE;
      end else if (offset == 14'h04C) begin
        d.mapped = 1'b1;
        d.host   = !we;
      end
    end

    // port gates of the MAC ports
    if (addr[AW-1:18] == 2'b10 && 32'(addr[17:14]) < NMAC) begin
      offset = addr[13:0];
      if (offset <= 14'h020 || (offset >= 14'h1000 && offset <= 14'h17FC)) begin
        d.mapped = 1'b1;
      end else if ((offset >= 14'h040 && offset <= 14'h060) || offset == 14'h080
          || offset == 14'h084 || (offset >= 14'h2000 && offset <= 14'h27FC)) begin
        d.mapped    = 1'b1;
        d.read_only = 1'b1;
      end else if (offset == 14'h088) begin
        d.mapped    = 1'b1;
        d.read_only = 1'b1;
        d.host      = 1'b1;
        d.latch     = LATCH_CHANGE;
      end else if (offset == 14'h08C) begin
        d.mapped = 1'b1;
        d.host   = !we;
      end
    end

    // stream gate lists, admin then oper
    if (addr[AW-1:18] == 2'b11 && 32'(addr[16:9]) < CFG.num_stream_gates) begin
      d.mapped    = 1'b1;
      d.read_only = addr[17];
    end
    return d;
  endfunction

  // ===========================================================================
  // Channels: one write and one read outstanding
  // ===========================================================================

  logic live;
  logic live_q;
  logic aw_full_q;
  logic w_full_q;
  logic ar_full_q;
  logic [AW-1:0] aw_addr_q;
  logic [DW-1:0] w_data_q;
  logic [DW/8-1:0] w_strb_q;
  logic [AW-1:0] ar_addr_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;
  logic r_valid_q;
  logic [1:0] r_resp_q;
  logic [DW-1:0] r_data_q;
  logic aw_take;
  logic w_take;
  logic ar_take;
  logic b_done;
  logic r_done;

  // Nothing is accepted while this side is fenced or in reset. The reset
  // is kept out of the data path, so a flop stands in for it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= !host_fence_i;
    end
  end

  assign live = live_q && !host_fence_i;

  assign aw_take = live && !aw_full_q && axil_req_i.aw_valid;
  assign w_take = live && !w_full_q && axil_req_i.w_valid;
  assign ar_take = live && !ar_full_q && axil_req_i.ar_valid;
  assign b_done = b_valid_q && axil_req_i.b_ready;
  assign r_done = r_valid_q && axil_req_i.r_ready;

  always_comb begin
    axil_rsp_o          = '0;
    axil_rsp_o.aw_ready = live && !aw_full_q;
    axil_rsp_o.w_ready  = live && !w_full_q;
    axil_rsp_o.ar_ready = live && !ar_full_q;
    axil_rsp_o.b_valid  = b_valid_q;
    axil_rsp_o.b_resp   = b_resp_q;
    axil_rsp_o.r_valid  = r_valid_q;
    axil_rsp_o.r_data   = r_data_q;
    axil_rsp_o.r_resp   = r_resp_q;
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_addr_q <= axil_req_i.aw_addr;
    end
    if (w_take) begin
      w_data_q <= axil_req_i.w_data;
      w_strb_q <= axil_req_i.w_strb;
    end
    if (ar_take) begin
      ar_addr_q <= axil_req_i.ar_addr;
    end
  end

  // ===========================================================================
  // Access sequence
  // ===========================================================================

  typedef enum logic [1:0] {
    ACC_IDLE,
    ACC_DECODE,
    ACC_CORE,
    ACC_WAIT
  } acc_state_e;

  acc_state_e state_q;
  logic acc_we_q;
  logic [AW-1:0] acc_addr_q;
  logic read_first_q;
  decode_t dec;
  logic pick_write;
  logic pick_read;
  logic core_view;
  logic core_view_q;
  logic core_lost;
  logic finish;
  logic finish_err;
  logic [ERR_W-1:0] finish_cause;
  logic [DW-1:0] finish_data;
  logic host_local;

  // host-domain registers
  logic [ERR_W-1:0] err_q;
  logic [IRQ_W-1:0] irq_q;
  logic [IRQ_W-1:0] mask_q;
  logic done_q;
  logic abort_q;
  logic [HOLD_W-1:0] hold_q;
  logic busy_seen_q;
  logic core_fence_q;

  // read latches
  logic [SDR_SEC_W-1:0] sec_latch_q;
  logic [31:0] sched_latch_q;
  logic [31:0] mono_latch_q;
  logic [31:0] commit_time_latch_q;
  logic cnt_latch_valid_q;
  logic [12:0] cnt_latch_tag_q;
  logic [31:0] cnt_latch_q;
  logic cnt_latch_hit;
  logic [31:0] change_latch_q;
  logic [NMAC-1:0][SDR_NS_W-1:0] ts_ns_latch_q;
  logic [NMAC-1:0][31:0] ts_sec_latch_q;
  logic [TS_PORT_W-1:0] ts_port;

  assign ts_port = TS_PORT_W'(acc_addr_q[7:4]);

  assign core_view = core_ready_i && !core_fence_i;
  assign core_lost = core_fence_i || !core_ready_i;

  // a write is taken when both of its channels are in and its response is free
  assign pick_write = aw_full_q && w_full_q && !b_valid_q;
  assign pick_read = ar_full_q && !r_valid_q;

  assign dec = decode(acc_addr_q, acc_we_q);

  // a high counter word latched by the low-word read of the same counter
  assign cnt_latch_hit = !acc_we_q && (acc_addr_q[AW-1:16] == 4'h1) && acc_addr_q[2]
      && cnt_latch_valid_q && (cnt_latch_tag_q == acc_addr_q[15:3]);
  assign host_local = dec.host || cnt_latch_hit;

  // outcome of the access in this cycle
  always_comb begin
    finish       = 1'b0;
    finish_err   = 1'b0;
    finish_cause = '0;
    finish_data  = '0;
    unique case (state_q)
      ACC_DECODE: begin
        if (!dec.always_on && !core_view_q) begin
          finish                      = 1'b1;
          finish_err                  = 1'b1;
          finish_cause[ERR_NOT_READY] = 1'b1;
        end else if (!dec.mapped) begin
          finish                     = 1'b1;
          finish_err                 = 1'b1;
          finish_cause[ERR_UNMAPPED] = 1'b1;
        end else if (acc_we_q && (dec.read_only || (w_strb_q != '1))) begin
          finish                      = 1'b1;
          finish_err                  = 1'b1;
          finish_cause[ERR_BAD_WRITE] = 1'b1;
        end else if (host_local) begin
          finish = 1'b1;
          unique case (acc_addr_q)
            A_ID: finish_data = ID_VALUE;
            A_BUILD: finish_data = BUILD_VALUE;
            A_STATUS: begin
              finish_data = {
                28'd0, core_realign_i & {2{core_view_q}}, core_busy_i && core_view_q, core_view_q
              };
            end
            A_COMMIT_STATUS: finish_data = {29'd0, core_busy_i && core_view_q, abort_q, done_q};
            A_CONFIG_LEAD: finish_data = CFG.config_change_lead_ns;
            A_IRQ_STATUS: finish_data = DW'(irq_q);
            A_IRQ_MASK: finish_data = DW'(mask_q);
            A_ERR_STATUS: finish_data = DW'(err_q);
            A_TIME_SEC_LO: finish_data = sec_latch_q[31:0];
            A_TIME_SEC_HI: finish_data = DW'(sec_latch_q[SDR_SEC_W-1:32]);
            A_SCHED_HI: finish_data = sched_latch_q;
            A_MONO_HI: finish_data = mono_latch_q;
            A_COMMIT_TIME_HI: finish_data = commit_time_latch_q;
            default: begin
              unique case (dec.latch)
                LATCH_CHANGE: finish_data = change_latch_q;
                LATCH_TS_NS: finish_data = DW'(ts_ns_latch_q[ts_port]);
                LATCH_TS_SEC: finish_data = ts_sec_latch_q[ts_port];
                default: finish_data = cnt_latch_hit ? cnt_latch_q : '0;
              endcase
            end
          endcase
        end
      end
      ACC_CORE, ACC_WAIT: begin
        if (core_lost) begin
          finish                      = 1'b1;
          finish_err                  = 1'b1;
          finish_cause[ERR_NOT_READY] = 1'b1;
        end else if (state_q == ACC_WAIT && crsp_valid_i) begin
          finish       = 1'b1;
          finish_cause = crsp_err_i;
          finish_err   = |crsp_err_i;
          finish_data  = crsp_rdata_i;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ACC_IDLE;
      acc_we_q     <= 1'b0;
      acc_addr_q   <= '0;
      read_first_q <= 1'b0;
      core_view_q  <= 1'b0;
      aw_full_q    <= 1'b0;
      w_full_q     <= 1'b0;
      ar_full_q    <= 1'b0;
      b_valid_q    <= 1'b0;
      b_resp_q     <= SDR_RESP_OKAY;
      r_valid_q    <= 1'b0;
      r_resp_q     <= SDR_RESP_OKAY;
      r_data_q     <= '0;
    end else begin
      core_view_q <= core_view;
      if (aw_take) begin
        aw_full_q <= 1'b1;
      end
      if (w_take) begin
        w_full_q <= 1'b1;
      end
      if (ar_take) begin
        ar_full_q <= 1'b1;
      end
      if (b_done) begin
        b_valid_q <= 1'b0;
      end
      if (r_done) begin
        r_valid_q <= 1'b0;
      end

      unique case (state_q)
        ACC_IDLE: begin
          if (pick_write && (!pick_read || !read_first_q)) begin
            state_q      <= ACC_DECODE;
            acc_we_q     <= 1'b1;
            acc_addr_q   <= aw_addr_q;
            read_first_q <= 1'b1;
          end else if (pick_read) begin
            state_q      <= ACC_DECODE;
            acc_we_q     <= 1'b0;
            acc_addr_q   <= ar_addr_q;
            read_first_q <= 1'b0;
          end
        end
        ACC_DECODE: begin
          if (!finish) begin
            state_q <= ACC_CORE;
          end
        end
        ACC_CORE: begin
          if (!core_lost && creq_ready_i) begin
            state_q <= ACC_WAIT;
          end
        end
        default: ;
      endcase

      if (finish) begin
        state_q <= ACC_IDLE;
        if (acc_we_q) begin
          aw_full_q <= 1'b0;
          w_full_q  <= 1'b0;
          b_valid_q <= 1'b1;
          b_resp_q  <= finish_err ? SDR_RESP_SLVERR : SDR_RESP_OKAY;
        end else begin
          ar_full_q <= 1'b0;
          r_valid_q <= 1'b1;
          r_resp_q  <= finish_err ? SDR_RESP_SLVERR : SDR_RESP_OKAY;
          r_data_q  <= finish_err ? '0 : finish_data;
        end
      end
    end
  end

  assign creq_valid_o = (state_q == ACC_CORE) && !core_lost;
  assign creq_we_o = acc_we_q;
  assign creq_addr_o = acc_addr_q;
  assign creq_wdata_o = w_data_q;
  assign creq_hold_o = hold_q;

  // ===========================================================================
  // Host-domain registers
  // ===========================================================================

  logic host_write;
  logic core_read;
  logic abort_set;
  logic error_set;
  logic [IRQ_W-1:0] irq_set;

  assign host_write = (state_q == ACC_DECODE) && finish && !finish_err && acc_we_q;
  assign core_read  = (state_q == ACC_WAIT) && finish && !finish_err && !acc_we_q;
  assign error_set  = finish && finish_err;

  // A core reset cuts a commit that this side last saw busy. The core side
  // is reset one cycle after its fence rises, so the busy value seen before
  // the fence is the one that counts.
  assign abort_set  = core_fence_i && !core_fence_q && busy_seen_q;

  // core strobes are ignored while the core is fenced
  always_comb begin
    irq_set               = core_fence_i ? '0 : core_irq_i;
    irq_set[IRQ_DONE]     = core_done_i && !core_fence_i;
    irq_set[IRQ_ABORT]    = abort_set;
    irq_set[IRQ_HOST_ERR] = error_set;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q        <= '0;
      irq_q        <= '0;
      mask_q       <= '0;
      done_q       <= 1'b0;
      abort_q      <= 1'b0;
      hold_q       <= '0;
      busy_seen_q  <= 1'b0;
      core_fence_q <= 1'b1;
      irq_o        <= 1'b0;
    end else begin
      core_fence_q <= core_fence_i;
      if (!core_fence_i) begin
        busy_seen_q <= core_busy_i;
      end

      // register writes
      if (host_write) begin
        unique case (acc_addr_q)
          A_COMMIT_STATUS: begin
            done_q  <= done_q && !w_data_q[0];
            abort_q <= abort_q && !w_data_q[1];
          end
          A_IRQ_STATUS: irq_q <= (irq_q & ~w_data_q[IRQ_W-1:0]) | irq_set;
          A_IRQ_MASK:   mask_q <= w_data_q[IRQ_W-1:0];
          A_ERR_STATUS: err_q <= err_q & ~w_data_q[ERR_W-1:0];
          default: begin
            if (acc_addr_q[AW-1:17] != '0) begin
              hold_q[32*(32'(acc_addr_q[3:2])-1)+:32] <= w_data_q;
            end
          end
        endcase
      end

      // events
      if (!(host_write && acc_addr_q == A_IRQ_STATUS)) begin
        irq_q <= irq_q | irq_set;
      end
      if (core_done_i && !core_fence_i) begin
        done_q <= 1'b1;
      end
      if (abort_set) begin
        abort_q <= 1'b1;
      end
      if (error_set) begin
        err_q <= err_q | finish_cause;
      end

      irq_o <= |(irq_q & mask_q);
    end
  end

  // latches filled by reads of the low word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_latch_q         <= '0;
      sched_latch_q       <= '0;
      mono_latch_q        <= '0;
      commit_time_latch_q <= '0;
      cnt_latch_valid_q   <= 1'b0;
      cnt_latch_tag_q     <= '0;
      cnt_latch_q         <= '0;
      change_latch_q      <= '0;
      ts_ns_latch_q       <= '0;
      ts_sec_latch_q      <= '0;
    end else if (core_fence_i) begin
      cnt_latch_valid_q <= 1'b0;
    end else if (core_read) begin
      unique case (acc_addr_q)
        A_TIME_NS: sec_latch_q <= crsp_latch_i[SDR_SEC_W-1:0];
        A_SCHED_LO: sched_latch_q <= crsp_latch_i[31:0];
        A_MONO_LO: mono_latch_q <= crsp_latch_i[31:0];
        A_COMMIT_TIME_LO: commit_time_latch_q <= crsp_latch_i[31:0];
        default: begin
          if (acc_addr_q[AW-1:16] == 4'h1 && !acc_addr_q[2]) begin
            cnt_latch_valid_q <= 1'b1;
            cnt_latch_tag_q   <= acc_addr_q[15:3];
            cnt_latch_q       <= crsp_latch_i[31:0];
          end else if (crsp_latch_valid_i && acc_addr_q[AW-1:12] == 'h01) begin
            ts_ns_latch_q[ts_port]  <= crsp_latch_i[SDR_NS_W-1:0];
            ts_sec_latch_q[ts_port] <= crsp_latch_i[SDR_NS_W+:32];
          end else if (crsp_latch_valid_i) begin
            change_latch_q <= crsp_latch_i[31:0];
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid_q && !axil_req_i.b_ready |=> b_valid_q && $stable(
      b_resp_q
  ))
  else $error("sdr_regs_axil: B changed before it was taken");
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid_q && !axil_req_i.r_ready |=> r_valid_q && $stable(
      {r_resp_q, r_data_q}
  ))
  else $error("sdr_regs_axil: R changed before it was taken");
  a_no_take_fenced :
  assert property (@(posedge clk) host_fence_i |-> !aw_take && !w_take && !ar_take)
  else $error("sdr_regs_axil: transfer taken while fenced");
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n || core_fence_i)
      crsp_valid_i |-> (state_q == ACC_WAIT))
  else $error("sdr_regs_axil: core response without an access");
  a_one_error_bit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(finish_cause))
  else $error("sdr_regs_axil: more than one error cause");
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        axil_req_i.aw_valid,
        axil_req_i.w_valid,
        axil_req_i.ar_valid,
        axil_req_i.b_ready,
        axil_req_i.r_ready
      }
  ))
  else $error("sdr_regs_axil: unknown handshake");
`endif

endmodule
