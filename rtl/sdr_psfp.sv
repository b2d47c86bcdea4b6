// =============================================================================
// sdr_psfp.sv : per-stream filtering, gating and policing
// =============================================================================

module sdr_psfp
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter type desc_t = sdr_cdesc_t,
    parameter type stage_t = sdr_stage_t,
    parameter type rd_req_t = sdr_tbl_rd_req_t,
    parameter type rd_rsp_t = sdr_tbl_rd_rsp_t,
    parameter type ureg_req_t = sdr_ureg_req_t,
    parameter type ureg_rsp_t = sdr_ureg_rsp_t
) (
    input  logic            clk,
    input  logic            rst_n,
    output logic            init_done_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdr_rcfg_t       rcfg_i,
    input  sdr_now_t        now_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // descriptors
    input  logic            in_valid_i,
    output logic            in_ready_o,
    input  desc_t           in_i,
    output logic            out_valid_o,
    input  logic            out_ready_i,
    output desc_t           out_o,
    // staged filter and meter writes
    input  logic            stage_valid_i,
    output logic            stage_ready_o,
    input  stage_t          stage_i,
    input  logic            stage_drop_i,
    // host reads of filters and meters
    input  logic            hrd_valid_i,
    output logic            hrd_ready_o,
    input  rd_req_t         hrd_i,
    output logic            hrd_rsp_valid_o,
    output rd_rsp_t         hrd_rsp_o,
    // stream gate banks
    input  sdr_commit_evt_t commit_i,
    input  logic            host_fence_i,
    input  logic            ureg_valid_i,
    output logic            ureg_ready_o,
    input  ureg_req_t       ureg_i,
    output logic            ureg_rsp_valid_o,
    output ureg_rsp_t       ureg_rsp_o,
    output sdr_bank_stat_t  stat_o,
    // events
    output logic            blocked_o,
    output sdr_stat_evt_t   sf_stat_o,
    output sdr_cnt_evt_t    cnt_o
);

  localparam int unsigned FILTERS = CFG.num_filters;
  localparam int unsigned FILTER_W = $clog2(CFG.num_filters);
  localparam int unsigned METER_W = $clog2(CFG.num_meters);
  localparam int unsigned GATE_W = $clog2(CFG.num_stream_gates);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned STAGE_DEPTH = CFG.stage_psfp + 1;

  // A frame is issued in stage 0, where the filter is read. The gate and the
  // meter are read in stage 1 and give their verdicts in stages 4 and 7.
  localparam int unsigned ST_CHECK = 1;
  localparam int unsigned ST_GATE = 4;
  localparam int unsigned ST_DONE = 7;
  localparam int unsigned DEPTH = ST_DONE;

  typedef struct packed {
    logic valid;
    logic meter_en;
    logic [METER_W-1:0] meter;
    logic gate_en;
    logic [GATE_W-1:0] gate;
    logic block_oversize;
    logic [SDR_LEN_W-1:0] max_sdu;
  } filter_t;

  // per-frame context carried along the stages
  typedef struct packed {
    logic check;
    logic [FILTER_W-1:0] handle;
    logic [SDR_PORT_W-1:0] src_port;
    logic [SDR_LEN_W-1:0] len;
    logic metered;
    logic drop;
    sdr_drop_e reason;
    logic ipv_valid;
    logic [SDR_CLASS_W-1:0] ipv;
  } ctx_t;

  typedef struct packed {
    logic drop;
    sdr_drop_e reason;
    logic ipv_valid;
    logic [SDR_CLASS_W-1:0] ipv;
  } verdict_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic filter_t filter_of(input logic [SDR_TBL_DATA_W-1:0] data);
    return
    '{
        valid: data[63],
        meter_en: data[44],
        meter: data[32+:METER_W],
        gate_en: data[16],
        gate: data[24+:GATE_W],
        block_oversize: data[12],
        max_sdu: data[11:0]
    }
    ;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Mode
  // ===========================================================================

  logic mode_run;
  logic mode_drain;
  logic mode_commit;
  logic init_sweep;
  logic [FILTER_W-1:0] init_index;
  logic meter_init_done;
  logic gate_init_done;
  logic meter_busy;
  logic pipe_busy;
  logic token_go;
  logic commit_end;

  // the filter RAM is swept here and the meters and gates sweep their own;
  // frames take no slot phase
  sdr_table_mode #(
      .SWEEP   (FILTERS),
      .INTERVAL(1)
  ) u_mode (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_ready_i (meter_init_done && gate_init_done),
      .token_i      (token_go),
      .pipe_busy_i  (pipe_busy),
      .commit_end_i (commit_end),
      .sweep_o      (init_sweep),
      .sweep_index_o(init_index),
      .ready_o      (init_done_o),
      .run_o        (mode_run),
      .drain_o      (mode_drain),
      .commit_o     (mode_commit),
      .phase_o      ()
  );

  // ===========================================================================
  // Descriptor input and output FIFOs
  // ===========================================================================

  // The descriptor waits in the output FIFO while its verdict is formed, so
  // only the verdict runs through the stages. A frame is issued in the cycle
  // it is accepted, and the filter RAM is read with its handle at once.
  logic [DEPTH-1:0] stage_q;
  logic hrd_filter_go;
  desc_t token_q;
  logic issue;
  logic desc_push;
  desc_t desc_push_data;
  logic desc_ready;
  logic desc_valid;
  desc_t desc_head;
  logic verdict_push;
  verdict_t verdict_in;
  logic verdict_ready;
  logic verdict_valid;
  verdict_t verdict_head;
  logic out_pop;
  logic in_take;

  // one descriptor every four cycles, and none while a host read takes the
  // filter RAM
  assign in_ready_o = mode_run && (stage_q[2:0] == '0) && desc_ready && !hrd_filter_go;
  assign in_take = in_valid_i && in_ready_o;
  assign issue = in_take && !in_i.desc.token;
  assign token_go = in_take && in_i.desc.token;

  always_ff @(posedge clk) begin
    if (token_go) begin
      token_q <= in_i;
    end
  end

  // the token waits until the commit has been applied
  assign desc_push = issue || commit_end;
  assign desc_push_data = commit_end ? token_q : in_i;

  sdr_fifo #(
      .T    (desc_t),
      .DEPTH(OUT_DEPTH)
  ) u_desc_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (desc_push),
      .in_ready_o (desc_ready),
      .in_data_i  (desc_push_data),
      .out_valid_o(desc_valid),
      .out_ready_i(out_pop),
      .out_data_o (desc_head),
      .count_o    ()
  );

  sdr_fifo #(
      .T    (verdict_t),
      .DEPTH(OUT_DEPTH)
  ) u_verdict_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (verdict_push),
      .in_ready_o (verdict_ready),
      .in_data_i  (verdict_in),
      .out_valid_o(verdict_valid),
      .out_ready_i(out_pop),
      .out_data_o (verdict_head),
      .count_o    ()
  );

  assign out_valid_o = desc_valid && verdict_valid;
  assign out_pop = out_valid_o && out_ready_i;

  always_comb begin
    out_o = desc_head;
    if (verdict_head.drop) begin
      out_o.stream.drop        = 1'b1;
      out_o.stream.drop_reason = verdict_head.reason;
    end else if (verdict_head.ipv_valid) begin
      out_o.stream.ipv_valid = 1'b1;
      out_o.stream.ipv       = verdict_head.ipv;
    end
  end

  // ===========================================================================
  // Staging FIFO and commit writes
  // ===========================================================================

  logic   stage_fifo_ready;
  logic   stage_head_valid;
  stage_t stage_head;

  assign stage_ready_o = stage_fifo_ready && init_done_o;

  logic stage_pop;
  logic filter_cw;
  logic meter_cw;
  logic meter_cw_ready;

  sdr_stage_fifo #(
      .T      (stage_t),
      .DEPTH  (STAGE_DEPTH),
      .REGFILE(1'b1)
  ) u_stage_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (stage_valid_i && init_done_o),
      .in_ready_o (stage_fifo_ready),
      .in_i       (stage_i),
      .drop_i     (stage_drop_i),
      .out_valid_o(stage_head_valid),
      .out_ready_i(stage_pop),
      .out_o      (stage_head),
      .count_o    ()
  );

  // entries are applied one a cycle, and the token leaves once the meter
  // write behind the marker has landed
  assign filter_cw = mode_commit && stage_head_valid && !stage_head.marker &&
      (stage_head.tbl == SDR_TBL_FILTER);
  assign meter_cw = mode_commit && stage_head_valid && !stage_head.marker &&
      (stage_head.tbl == SDR_TBL_METER) && meter_cw_ready;
  assign commit_end = mode_commit && stage_head_valid && stage_head.marker &&
      !meter_busy && desc_ready && verdict_ready;
  assign stage_pop = filter_cw || meter_cw || commit_end;

  // ===========================================================================
  // Host reads
  // ===========================================================================

  logic hrd_valid_q;
  logic hrd_meter_q;
  logic [FILTER_W-1:0] hrd_index_q;
  logic hrd_meter_go;
  logic hrd_filter_q;
  logic [SDR_TBL_DATA_W-1:0] hrd_meter_data;
  logic hrd_meter_rsp_q;
  logic rsp_valid_q;
  rd_rsp_t rsp_q;

  assign hrd_ready_o   = init_done_o && !hrd_valid_q;
  // a filter read holds the descriptor input for a cycle, a meter read waits
  // while a frame reads the meter configuration
  assign hrd_filter_go = hrd_valid_q && !hrd_meter_q && (mode_run || mode_drain);
  assign hrd_meter_go  = hrd_valid_q && hrd_meter_q && !stage_q[0] && (mode_run || mode_drain);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hrd_valid_q     <= 1'b0;
      hrd_filter_q    <= 1'b0;
      hrd_meter_rsp_q <= 1'b0;
      rsp_valid_q     <= 1'b0;
    end else begin
      if (hrd_valid_i && hrd_ready_o) begin
        hrd_valid_q <= 1'b1;
      end else if (hrd_filter_go || hrd_meter_go) begin
        hrd_valid_q <= 1'b0;
      end
      hrd_filter_q    <= hrd_filter_go;
      hrd_meter_rsp_q <= hrd_meter_go;
      rsp_valid_q     <= hrd_filter_q || hrd_meter_rsp_q;
    end
  end

  always_ff @(posedge clk) begin
    if (hrd_valid_i && hrd_ready_o) begin
      hrd_meter_q <= (hrd_i.tbl == SDR_TBL_METER);
      hrd_index_q <= hrd_i.index[FILTER_W-1:0];
    end
  end

  assign hrd_rsp_valid_o = rsp_valid_q;
  assign hrd_rsp_o = rsp_q;

  // ===========================================================================
  // Filter RAM and blocked state
  // ===========================================================================

  logic flt_req;
  logic flt_we;
  logic [FILTER_W-1:0] flt_addr;
  filter_t flt_wdata;
  filter_t flt_rdata;
  logic [FILTERS-1:0] blocked_q;
  logic block_set;
  logic [FILTER_W-1:0] block_index;

  always_comb begin
    flt_req   = 1'b0;
    flt_we    = 1'b0;
    flt_addr  = in_i.stream.handle[FILTER_W-1:0];
    flt_wdata = filter_of(stage_head.data);
    if (!init_done_o) begin
      flt_req   = init_sweep;
      flt_we    = 1'b1;
      flt_addr  = init_index;
      flt_wdata = '0;
    end else if (filter_cw) begin
      flt_req  = 1'b1;
      flt_we   = 1'b1;
      flt_addr = stage_head.index[FILTER_W-1:0];
    end else if (hrd_filter_go) begin
      flt_req  = 1'b1;
      flt_addr = hrd_index_q;
    end else if (issue) begin
      flt_req = in_i.stream.handle_valid && !in_i.desc.cpu_directed && !in_i.stream.drop;
    end
  end

  sdr_ram_sp #(
      .WIDTH       ($bits(filter_t)),
      .DEPTH       (FILTERS),
      .READ_LATENCY(1)
  ) u_filter_ram (
      .clk    (clk),
      .req_i  (flt_req),
      .we_i   (flt_we),
      .addr_i (flt_addr),
      .wdata_i(flt_wdata),
      .rdata_o(flt_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_q <= '0;
      blocked_o <= 1'b0;
    end else begin
      if (filter_cw) begin
        blocked_q[stage_head.index[FILTER_W-1:0]] <= 1'b0;
      end
      if (block_set) begin
        blocked_q[block_index] <= 1'b1;
      end
      blocked_o <= block_set;
    end
  end

  // ===========================================================================
  // Host read response
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (hrd_filter_q) begin
      rsp_q.data              <= '0;
      rsp_q.data[11:0]        <= flt_rdata.max_sdu;
      rsp_q.data[12]          <= flt_rdata.block_oversize;
      rsp_q.data[16]          <= flt_rdata.gate_en;
      rsp_q.data[24+:GATE_W]  <= flt_rdata.gate;
      rsp_q.data[32+:METER_W] <= flt_rdata.meter;
      rsp_q.data[44]          <= flt_rdata.meter_en;
      rsp_q.data[63]          <= flt_rdata.valid;
      rsp_q.data[96]          <= blocked_q[hrd_index_q];
    end else if (hrd_meter_rsp_q) begin
      rsp_q.data <= hrd_meter_data;
    end
  end

  // ===========================================================================
  // Frame stages
  // ===========================================================================

  // stage_q[s - 1] marks a frame in stage s, whose context is ctx_q[s]
  ctx_t ctx_q[1:ST_DONE];
  ctx_t ctx_issue;

  assign ctx_issue = '{
          check: in_i.stream.handle_valid && !in_i.desc.cpu_directed && !in_i.stream.drop,
          handle: in_i.stream.handle[FILTER_W-1:0],
          src_port: in_i.desc.src_port,
          len: in_i.desc.len,
          metered: 1'b0,
          drop: 1'b0,
          reason: SDR_DROP_NONE,
          ipv_valid: 1'b0,
          ipv: '0
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[DEPTH-2:0], issue};
    end
  end

  logic [SDR_TIME_W-1:0] sched1_q;
  logic [SDR_TIME_W-1:0] mono1_q;

  always_ff @(posedge clk) begin
    sched1_q <= in_i.desc.rx_sched;
    mono1_q  <= in_i.desc.rx_mono;
  end

  // filter checks at stage 1, straight from the filter RAM
  ctx_t ctx_check;
  logic filter_on;
  logic gate_req;
  logic meter_req;

  assign filter_on = stage_q[ST_CHECK-1] && ctx_q[ST_CHECK].check && flt_rdata.valid;

  always_comb begin
    ctx_check   = ctx_q[ST_CHECK];
    block_set   = 1'b0;
    block_index = ctx_q[ST_CHECK].handle;
    if (filter_on) begin
      if (blocked_q[ctx_q[ST_CHECK].handle]) begin
        ctx_check.drop   = 1'b1;
        ctx_check.reason = SDR_DROP_BLOCKED;
      end else if (flt_rdata.max_sdu != '0 && ctx_q[ST_CHECK].len > flt_rdata.max_sdu) begin
        ctx_check.drop   = 1'b1;
        ctx_check.reason = SDR_DROP_MAX_SDU;
        block_set        = flt_rdata.block_oversize;
      end
      ctx_check.metered = flt_rdata.meter_en;
    end
  end

  assign gate_req  = filter_on && flt_rdata.gate_en;
  assign meter_req = filter_on && flt_rdata.meter_en;

  // gate verdict at stage 4, where the meter learns whether it may update
  logic gate_valid;
  logic gate_closed;
  logic gate_realign;
  logic gate_ipv_valid;
  logic [SDR_CLASS_W-1:0] gate_ipv;
  ctx_t ctx_gate;
  logic meter_go;

  always_comb begin
    ctx_gate = ctx_q[ST_GATE];
    if (gate_valid && !ctx_gate.drop) begin
      if (gate_realign) begin
        ctx_gate.drop   = 1'b1;
        ctx_gate.reason = SDR_DROP_GATE_REALIGN;
      end else if (gate_closed) begin
        ctx_gate.drop   = 1'b1;
        ctx_gate.reason = SDR_DROP_GATE_CLOSED;
      end else begin
        ctx_gate.ipv_valid = gate_ipv_valid;
        ctx_gate.ipv       = gate_ipv;
      end
    end
  end

  assign meter_go = ctx_q[ST_GATE].metered && !ctx_gate.drop;

  // meter verdict at the last stage
  logic meter_valid;
  logic meter_drop;
  logic meter_yellow;
  ctx_t ctx_done;

  always_comb begin
    ctx_done = ctx_q[ST_DONE];
    if (ctx_done.metered && !ctx_done.drop && meter_drop) begin
      ctx_done.drop   = 1'b1;
      ctx_done.reason = SDR_DROP_METER;
    end
  end

  always_ff @(posedge clk) begin
    ctx_q[1] <= ctx_issue;
    for (int s = 2; s <= ST_DONE; s++) begin
      ctx_q[s] <= ctx_q[s-1];
    end
    ctx_q[ST_CHECK+1] <= ctx_check;
    ctx_q[ST_GATE+1]  <= ctx_gate;
  end

  // ===========================================================================
  // Stream gates
  // ===========================================================================

  sdr_psfp_gate #(
      .CFG       (CFG),
      .ureg_req_t(ureg_req_t),
      .ureg_rsp_t(ureg_rsp_t)
  ) u_gate (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done_o     (gate_init_done),
      .now_i           (now_i),
      .lk_slot_i       (stage_q[ST_CHECK-1]),
      .lk_i            (gate_req),
      .lk_index_i      (flt_rdata.gate),
      .lk_sched_i      (sched1_q),
      .lk_valid_o      (gate_valid),
      .lk_closed_o     (gate_closed),
      .lk_realign_o    (gate_realign),
      .lk_ipv_valid_o  (gate_ipv_valid),
      .lk_ipv_o        (gate_ipv),
      .commit_i        (commit_i),
      .host_fence_i    (host_fence_i),
      .ureg_valid_i    (ureg_valid_i),
      .ureg_ready_o    (ureg_ready_o),
      .ureg_i          (ureg_i),
      .ureg_rsp_valid_o(ureg_rsp_valid_o),
      .ureg_rsp_o      (ureg_rsp_o),
      .stat_o          (stat_o)
  );

  // ===========================================================================
  // Meters
  // ===========================================================================

  sdr_psfp_meter #(
      .CFG(CFG)
  ) u_meter (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done_o (meter_init_done),
      .req_i       (meter_req),
      .req_index_i (flt_rdata.meter),
      .req_mono_i  (mono1_q),
      .req_len_i   (ctx_q[ST_CHECK].len),
      .go_i        (meter_go),
      .res_valid_o (meter_valid),
      .res_drop_o  (meter_drop),
      .res_yellow_o(meter_yellow),
      .hrd_i       (hrd_meter_go),
      .hrd_index_i (hrd_index_q[METER_W-1:0]),
      .hrd_data_o  (hrd_meter_data),
      .cw_i        (meter_cw),
      .cw_ready_o  (meter_cw_ready),
      .cw_index_i  (stage_head.index[METER_W-1:0]),
      .cw_data_i   (stage_head.data),
      .mono_i      (now_i.mono),
      .cw_end_i    (commit_end),
      .busy_o      (meter_busy)
  );

  assign pipe_busy = (stage_q != '0) || meter_busy;

  // ===========================================================================
  // Verdict, statistics and drop count
  // ===========================================================================

  logic done;

  assign done = stage_q[ST_DONE-1];
  // the token leaves with an empty verdict
  assign verdict_push = done || commit_end;
  assign verdict_in = done ?
      '{
          drop: ctx_done.drop,
          reason: ctx_done.reason,
          ipv_valid: ctx_done.ipv_valid,
          ipv: ctx_done.ipv
      }
      : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_stat_o <= '0;
      cnt_o     <= '0;
    end else begin
      sf_stat_o.valid <= done && ctx_done.check;
      sf_stat_o.index <= SDR_HANDLE_W'(ctx_done.handle);
      sf_stat_o.incr <= '0;
      sf_stat_o.incr[SDR_SF_MATCHING] <= 1'b1;
      sf_stat_o.incr[SDR_SF_PASSING] <= !ctx_done.drop;
      sf_stat_o.incr[SDR_SF_SDU_DROPS] <= ctx_done.drop &&
          (ctx_done.reason == SDR_DROP_MAX_SDU || ctx_done.reason == SDR_DROP_BLOCKED);
      sf_stat_o.incr[SDR_SF_GATE_DROPS] <= ctx_done.drop &&
          (ctx_done.reason == SDR_DROP_GATE_CLOSED || ctx_done.reason == SDR_DROP_GATE_REALIGN);
      sf_stat_o.incr[SDR_SF_METER_DROPS] <= ctx_done.drop && ctx_done.reason == SDR_DROP_METER;
      sf_stat_o.incr[SDR_SF_YELLOW] <= !ctx_done.drop && ctx_done.metered && meter_yellow;
      sf_stat_o.lost <= '0;

      cnt_o.valid <= done && ctx_done.drop;
      cnt_o.kind <= SDR_EVT_DROP;
      cnt_o.drop <= ctx_done.reason;
      cnt_o.port <= ctx_done.src_port;
      cnt_o.bytes <= ctx_done.len;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_verdict_room :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_push |-> verdict_ready)
  else $error("sdr_psfp: verdict FIFO overflow");

  a_meter_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) done && ctx_q[ST_DONE].metered |-> meter_valid)
  else $error("sdr_psfp: meter verdict missing at the last stage");

  a_gate_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) gate_valid |-> stage_q[ST_GATE-1])
  else $error("sdr_psfp: gate verdict outside its stage");

  a_issue_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> (stage_q[2:0] == '0))
  else $error("sdr_psfp: descriptors issued closer than four cycles");

  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_i
  ))
  else $error("sdr_psfp: descriptor changed while held");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("sdr_psfp: output changed while held");

  a_one_filter_access :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({filter_cw, hrd_filter_go, issue}))
  else $error("sdr_psfp: two filter RAM accesses in one cycle");

  a_token_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) mode_commit |-> (stage_q == '0))
  else $error("sdr_psfp: frames in flight during a commit");

  a_known_ctl :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid_i, out_ready_i, stage_valid_i, hrd_valid_i, ureg_valid_i, stage_drop_i}
  ))
  else $error("sdr_psfp: unknown handshake");
`endif

endmodule
