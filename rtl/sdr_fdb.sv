// =============================================================================
// sdr_fdb.sv : forwarding database with learning, aging and commits
// =============================================================================

module sdr_fdb
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter type desc_t = sdr_desc_t,
    parameter type res_t = sdr_fdb_res_t,
    parameter type stage_t = sdr_stage_t,
    parameter type rd_req_t = sdr_tbl_rd_req_t,
    parameter type rd_rsp_t = sdr_tbl_rd_rsp_t
) (
    input  logic         clk,
    input  logic         rst_n,
    output logic         init_done_o,
    input  sdr_rcfg_t    rcfg_i,
    // descriptors in, one result each out
    input  logic         desc_valid_i,
    output logic         desc_ready_o,
    input  desc_t        desc_i,
    output logic         res_valid_o,
    input  logic         res_ready_i,
    output res_t         res_o,
    // staged host writes; the FDB lane has one table, so tbl is not read
    input  logic         stage_valid_i,
    output logic         stage_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  stage_t       stage_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // drop the entries staged behind the last marker (host reset)
    input  logic         stage_drop_i,
    // host reads
    input  logic         hrd_valid_i,
    output logic         hrd_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_req_t      hrd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         hrd_rsp_valid_o,
    output rd_rsp_t      hrd_rsp_o,
    output sdr_cnt_evt_t cnt_o
);

  localparam int unsigned WAYS = CFG.fdb_ways;
  localparam int unsigned SETS = CFG.fdb_sets;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned INDEX_W = SET_W + WAY_W;
  localparam int unsigned ENTRY_W = $bits(sdr_fdb_entry_t);
  localparam int unsigned LOW_W = (ENTRY_W + 1) / 2;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned STAGE_DEPTH = CFG.stage_fdb + 1;
  localparam int unsigned STAGE_CNT_W = $clog2(STAGE_DEPTH + 1);
  localparam logic [SDR_MAX_PORTS-1:0] BUILD_PORTS = SDR_MAX_PORTS'((1 << CFG.num_ports) - 1);

  // RAM slots within each descriptor interval of four cycles
  localparam logic [1:0] PH_SA = 2'd0;
  localparam logic [1:0] PH_DA = 2'd1;
  localparam logic [1:0] PH_BG = 2'd2;
  localparam logic [1:0] PH_LEARN = 2'd3;

  if (CFG.desc_interval != 4) begin : g_bad_interval
    $error("sdr_fdb: the slot schedule needs a descriptor interval of 4");
  end

  typedef struct packed {
    logic token;
    logic cpu_directed;
    logic [SDR_PORT_W-1:0] src;
    logic [SDR_VID_W-1:0] vid;
    logic [SDR_MAC_W-1:0] da;
    logic [SDR_MAC_W-1:0] sa;
  } front_t;

  typedef struct packed {
    logic token;
    logic learn;
    logic [SDR_PORT_W-1:0] src;
    logic [SDR_VID_W-1:0] vid;
    logic [SDR_MAC_W-1:0] da;
    logic [SDR_MAC_W-1:0] sa;
    logic [SET_W-1:0] da_set;
    logic [SET_W-1:0] sa_set;
  } hashed_t;

  typedef struct packed {
    logic marker;
    logic [INDEX_W-1:0] index;
    sdr_fdb_entry_t entry;
  } staged_t;

  // ===========================================================================
  // Mode and slot phase
  // ===========================================================================

  logic [1:0] phase;
  logic [SET_W-1:0] init_set;
  logic init_done;
  logic sweep;
  logic mode_run;
  logic mode_drain;
  logic mode_commit;
  logic pipe_busy;
  logic desc_go;
  logic token_go;
  logic commit_end;

  sdr_table_mode #(
      .SWEEP   (SETS),
      .INTERVAL(CFG.desc_interval)
  ) u_mode (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_ready_i (1'b1),
      .token_i      (token_go),
      .pipe_busy_i  (pipe_busy),
      .commit_end_i (commit_end),
      .sweep_o      (sweep),
      .sweep_index_o(init_set),
      .ready_o      (init_done),
      .run_o        (mode_run),
      .drain_o      (mode_drain),
      .commit_o     (mode_commit),
      .phase_o      (phase)
  );

  assign init_done_o = init_done;

  // ===========================================================================
  // Descriptor input and hash
  // ===========================================================================

  logic in_valid_q;
  front_t in_q;
  logic hs_valid_q;
  hashed_t hs_q;
  logic hs_take;
  logic hs_load;

  assign desc_ready_o = init_done && !in_valid_q;
  assign hs_take = desc_go || token_go;
  assign hs_load = in_valid_q && (!hs_valid_q || hs_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      hs_valid_q <= 1'b0;
    end else begin
      if (desc_valid_i && desc_ready_o) begin
        in_valid_q <= 1'b1;
      end else if (hs_load) begin
        in_valid_q <= 1'b0;
      end
      if (hs_load) begin
        hs_valid_q <= 1'b1;
      end else if (hs_take) begin
        hs_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (desc_valid_i && desc_ready_o) begin
      in_q <= '{
          token: desc_i.token,
          cpu_directed: desc_i.cpu_directed,
          src: desc_i.src_port,
          vid: desc_i.vid,
          da: desc_i.da,
          sa: desc_i.sa
      };
    end
    if (hs_load) begin
      // no learning from tokens, CPU-directed frames or a group source
      hs_q <= '{
          token: in_q.token,
          learn:
          !
          in_q.token
          && !
          in_q.cpu_directed
          && !
          in_q.sa[40]
          && (
          32'(in_q.src) < SDR_MAX_PORTS
          ) &&
          rcfg_i.port[in_q.src].learn_en,
          src: in_q.src,
          vid: in_q.vid,
          da: in_q.da,
          sa: in_q.sa,
          da_set: sdr_fdb_hash(in_q.da, in_q.vid),
          sa_set: sdr_fdb_hash(in_q.sa, in_q.vid)
      };
    end
  end

  // ===========================================================================
  // Result FIFO and credits
  // ===========================================================================

  logic out_push;
  logic out_ready;
  res_t out_data;
  logic [OUT_CNT_W-1:0] out_count;
  logic [1:0] inflight_q;
  logic credit_ok;
  logic pipe_res_valid;
  logic pipe_res_hit;
  logic pipe_res_static;
  logic [SDR_MAX_PORTS-1:0] pipe_res_mask;

  assign credit_ok = (32'(out_count) + 32'(inflight_q)) < OUT_DEPTH;

  always_comb begin
    out_data = '0;
    if (commit_end) begin
      out_data.token = 1'b1;
    end else begin
      out_data.hit = pipe_res_hit;
      out_data.is_static = pipe_res_static;
      out_data.dst_mask = pipe_res_hit ? pipe_res_mask : BUILD_PORTS;
    end
  end

  assign out_push = pipe_res_valid || commit_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + 2'(desc_go) - 2'(pipe_res_valid);
    end
  end

  sdr_fifo #(
      .T    (res_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (out_data),
      .out_valid_o(res_valid_o),
      .out_ready_i(res_ready_i),
      .out_data_o (res_o),
      .count_o    (out_count)
  );

  // ===========================================================================
  // Staging FIFO
  // ===========================================================================

  // The FIFO holds one entry more than a commit may stage. The register file
  // stages at most stage_fdb entries ahead of each marker, so the last slot
  // is always free for the marker.
  logic stage_push;
  logic stage_head_valid;
  logic stage_fifo_ready;
  staged_t stage_in;
  staged_t stage_head;
  logic stage_pop;
  logic [STAGE_CNT_W-1:0] stage_count;
  logic marker_queued_q;

  assign stage_ready_o = init_done && stage_fifo_ready;
  assign stage_push = stage_valid_i && stage_ready_o;
  assign stage_in = '{
          marker: stage_i.marker,
          index: stage_i.index[INDEX_W-1:0],
          entry: stage_i.data[ENTRY_W-1:0]
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_queued_q <= 1'b0;
    end else if (stage_push && stage_i.marker) begin
      marker_queued_q <= 1'b1;
    end else if (stage_pop && stage_head.marker) begin
      marker_queued_q <= 1'b0;
    end
  end

  sdr_stage_fifo #(
      .T    (staged_t),
      .DEPTH(STAGE_DEPTH)
  ) u_stage_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (stage_valid_i && init_done),
      .in_ready_o (stage_fifo_ready),
      .in_i       (stage_in),
      .drop_i     (stage_drop_i),
      .out_valid_o(stage_head_valid),
      .out_ready_i(stage_pop),
      .out_o      (stage_head),
      .count_o    (stage_count)
  );

  // ===========================================================================
  // Host read request
  // ===========================================================================

  logic hrd_valid_q;
  logic [INDEX_W-1:0] hrd_index_q;

  assign hrd_ready_o = init_done && !hrd_valid_q;

  // ===========================================================================
  // Aging timer and sweep pointer
  // ===========================================================================

  logic [31:0] age_count_q;
  logic age_pend_q;
  logic age_fire;
  logic [SET_W-1:0] age_set_q;

  // A tick that finds the previous visit still waiting for a slot is merged
  // into it, so a period below eight cycles sweeps at the slot rate.
  assign age_fire = init_done && (rcfg_i.aging_period != '0) && (age_count_q == '0);

  // ===========================================================================
  // Slot schedule
  // ===========================================================================

  logic iss_sa;
  logic iss_da;
  logic iss_age;
  logic iss_hrd;
  logic iss_static;
  logic iss_any;
  logic [SET_W-1:0] iss_set;
  logic [SDR_VID_W-1:0] iss_vid;
  logic [SDR_MAC_W-1:0] iss_mac;
  logic [WAY_W-1:0] iss_way;
  logic da_pend_q;
  logic [SET_W-1:0] da_set_q;
  logic [SDR_VID_W-1:0] da_vid_q;
  logic [SDR_MAC_W-1:0] da_mac_q;
  logic commit_read_q;

  logic lw_valid;
  logic [SET_W-1:0] lw_set;
  logic [WAY_W-1:0] lw_way;
  sdr_fdb_entry_t lw_entry;
  logic lw_write;
  logic sw_valid;
  logic [SET_W-1:0] sw_set;
  logic [WAYS-1:0] sw_we;
  sdr_fdb_entry_t [WAYS-1:0] sw_ways;
  logic sw_write;

  // descriptors: SA read, then DA read
  assign desc_go = mode_run && (phase == PH_SA) && hs_valid_q && !hs_q.token && credit_ok;
  assign token_go = mode_run && (phase == PH_SA) && hs_valid_q && hs_q.token;
  assign iss_sa = desc_go && hs_q.learn;
  assign iss_da = da_pend_q && (phase == PH_DA);

  // background slot: a pending set write first, then host reads, then aging
  assign sw_write = sw_valid && (mode_commit || (phase == PH_BG));
  assign iss_age = mode_run && (phase == PH_BG) && !sw_valid && !hrd_valid_q && age_pend_q;

  // A commit gives a host read the next read slot of its entries, so the
  // read waits a cycle or two instead of the whole commit.
  assign iss_hrd = hrd_valid_q && !sw_valid &&
      (((mode_run || mode_drain) && (phase == PH_BG)) || mode_commit);

  // learn write of the previous descriptor
  assign lw_write = lw_valid && (phase == PH_LEARN);

  // Static writes are read-modify-writes of their set on one-port RAMs, so
  // the commit alternates a read with the write of the entry before it.
  assign iss_static = mode_commit && !sw_valid && !commit_read_q && !hrd_valid_q &&
      stage_head_valid && !stage_head.marker;
  assign commit_end = mode_commit && stage_head_valid && stage_head.marker &&
      !pipe_busy && !commit_read_q && out_ready;
  assign stage_pop = iss_static || commit_end;

  assign iss_any = iss_sa || iss_da || iss_age || iss_hrd || iss_static;

  always_comb begin
    iss_set = hs_q.sa_set;
    iss_vid = hs_q.vid;
    iss_mac = hs_q.sa;
    iss_way = '0;
    if (iss_da) begin
      iss_set = da_set_q;
      iss_vid = da_vid_q;
      iss_mac = da_mac_q;
    end else if (iss_age) begin
      iss_set = age_set_q;
    end else if (iss_hrd) begin
      iss_set = hrd_index_q[INDEX_W-1:WAY_W];
      iss_way = hrd_index_q[WAY_W-1:0];
    end else if (iss_static) begin
      iss_set = stage_head.index[INDEX_W-1:WAY_W];
      iss_way = stage_head.index[WAY_W-1:0];
      iss_vid = stage_head.entry.vid;
      iss_mac = stage_head.entry.mac;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      da_pend_q     <= 1'b0;
      commit_read_q <= 1'b0;
      hrd_valid_q   <= 1'b0;
      age_count_q   <= '0;
      age_pend_q    <= 1'b0;
      age_set_q     <= '0;
    end else begin
      if (desc_go) begin
        da_pend_q <= 1'b1;
      end else if (iss_da) begin
        da_pend_q <= 1'b0;
      end
      commit_read_q <= iss_static;

      if (hrd_valid_i && hrd_ready_o) begin
        hrd_valid_q <= 1'b1;
      end else if (iss_hrd) begin
        hrd_valid_q <= 1'b0;
      end

      // aging period: a fresh period is loaded when the count expires or
      // when the period register drops below it
      if (!init_done || rcfg_i.aging_period == '0) begin
        age_count_q <= '0;
      end else if (age_count_q == '0 || age_count_q >= rcfg_i.aging_period) begin
        age_count_q <= rcfg_i.aging_period - 32'd1;
      end else begin
        age_count_q <= age_count_q - 32'd1;
      end
      age_pend_q <= (age_pend_q && !iss_age) || age_fire;
      if (iss_age) begin
        age_set_q <= age_set_q + SET_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (desc_go) begin
      da_set_q <= hs_q.da_set;
      da_vid_q <= hs_q.vid;
      da_mac_q <= hs_q.da;
    end
    if (hrd_valid_i && hrd_ready_o) begin
      hrd_index_q <= hrd_i.index[INDEX_W-1:0];
    end
  end

  // ===========================================================================
  // Way RAMs
  // ===========================================================================

  logic [WAYS-1:0] ram_req;
  logic [WAYS-1:0] ram_we;
  logic [WAYS-1:0][SET_W-1:0] ram_addr;
  sdr_fdb_entry_t [WAYS-1:0] ram_wdata;
  sdr_fdb_entry_t [WAYS-1:0] ram_rdata;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      ram_req[w]   = 1'b0;
      ram_we[w]    = 1'b0;
      ram_addr[w]  = iss_set;
      ram_wdata[w] = '0;
      if (sweep) begin
        ram_req[w]  = 1'b1;
        ram_we[w]   = 1'b1;
        ram_addr[w] = init_set;
      end else if (iss_any) begin
        ram_req[w] = 1'b1;
      end else if (sw_write && sw_we[w]) begin
        ram_req[w]   = 1'b1;
        ram_we[w]    = 1'b1;
        ram_addr[w]  = sw_set;
        ram_wdata[w] = sw_ways[w];
      end else if (lw_write && lw_way == WAY_W'(w)) begin
        ram_req[w]   = 1'b1;
        ram_we[w]    = 1'b1;
        ram_addr[w]  = lw_set;
        ram_wdata[w] = lw_entry;
      end
    end
  end

  // Each way is kept as two halves of at most 39 bits, so that it maps onto
  // two 2,048 x 39 macros. A single 75-bit wrapper would take the 256-bit
  // macro and a row multiplexer in front of the capture stage.
  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic [ENTRY_W-1:0] wdata_bits;
    logic [ENTRY_W-1:0] rdata_bits;

    assign wdata_bits   = ram_wdata[w];
    assign ram_rdata[w] = rdata_bits;

    sdr_ram_sp #(
        .WIDTH       (LOW_W),
        .DEPTH       (SETS),
        .READ_LATENCY(1)
    ) u_ram_low (
        .clk    (clk),
        .req_i  (ram_req[w]),
        .we_i   (ram_we[w]),
        .addr_i (ram_addr[w]),
        .wdata_i(wdata_bits[LOW_W-1:0]),
        .rdata_o(rdata_bits[LOW_W-1:0])
    );

    sdr_ram_sp #(
        .WIDTH       (ENTRY_W - LOW_W),
        .DEPTH       (SETS),
        .READ_LATENCY(1)
    ) u_ram_high (
        .clk    (clk),
        .req_i  (ram_req[w]),
        .we_i   (ram_we[w]),
        .addr_i (ram_addr[w]),
        .wdata_i(wdata_bits[ENTRY_W-1:LOW_W]),
        .rdata_o(rdata_bits[ENTRY_W-1:LOW_W])
    );
  end

  // ===========================================================================
  // Set pipeline
  // ===========================================================================

  logic hrd_rsp_valid;
  sdr_fdb_entry_t hrd_rsp_entry;
  logic fail_valid;
  logic [SDR_PORT_W-1:0] fail_port;

  sdr_fdb_pipe #(
      .CFG(CFG)
  ) u_pipe (
      .clk         (clk),
      .rst_n       (rst_n),
      .iss_sa_i    (iss_sa),
      .iss_da_i    (iss_da),
      .iss_age_i   (iss_age),
      .iss_hrd_i   (iss_hrd),
      .iss_static_i(iss_static),
      .iss_set_i   (iss_set),
      .iss_vid_i   (iss_vid),
      .iss_mac_i   (iss_mac),
      .iss_src_i   (hs_q.src),
      .iss_way_i   (iss_way),
      .iss_entry_i (stage_head.entry),
      .rdata_i     (ram_rdata),
      .lw_valid_o  (lw_valid),
      .lw_set_o    (lw_set),
      .lw_way_o    (lw_way),
      .lw_entry_o  (lw_entry),
      .lw_done_i   (lw_write),
      .sw_valid_o  (sw_valid),
      .sw_set_o    (sw_set),
      .sw_we_o     (sw_we),
      .sw_ways_o   (sw_ways),
      .sw_done_i   (sw_write),
      .res_valid_o (pipe_res_valid),
      .res_hit_o   (pipe_res_hit),
      .res_static_o(pipe_res_static),
      .res_mask_o  (pipe_res_mask),
      .hrd_valid_o (hrd_rsp_valid),
      .hrd_entry_o (hrd_rsp_entry),
      .fail_valid_o(fail_valid),
      .fail_port_o (fail_port),
      .busy_o      (pipe_busy)
  );

  // ===========================================================================
  // Host read response and learn failure count
  // ===========================================================================

  always_comb begin
    hrd_rsp_o = '0;
    hrd_rsp_o.data = SDR_TBL_DATA_W'(hrd_rsp_entry);
  end
  assign hrd_rsp_valid_o = hrd_rsp_valid;

  assign cnt_o = '{
          valid: fail_valid,
          kind: SDR_EVT_LEARN_FAIL,
          drop: SDR_DROP_NONE,
          port: fail_port,
          bytes: '0
      };

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_ram_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {iss_any, sw_write, lw_write}
  ) && !(sweep && (iss_any || sw_write)))
  else $error("sdr_fdb: two accesses to the way RAMs in one cycle");

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_ready)
  else $error("sdr_fdb: result FIFO overflow");

  a_marker_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_push && !stage_i.marker && !marker_queued_q |-> 32'(stage_count) < CFG.stage_fdb)
  else $error("sdr_fdb: entry staged into the slot kept for the marker");

  a_one_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_push && stage_i.marker |-> !marker_queued_q)
  else $error("sdr_fdb: second commit marker staged");

  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid_i && !desc_ready_o |=> desc_valid_i && $stable(
      desc_i
  ))
  else $error("sdr_fdb: descriptor changed while held");

  a_hrd_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      hrd_valid_i |-> 32'(hrd_i.index) < SETS * WAYS)
  else $error("sdr_fdb: host read index out of range");

  a_stage_tail_kept :
  assert property (@(posedge clk) disable iff (!rst_n) stage_pop |-> marker_queued_q)
  else $error("sdr_fdb: an entry behind the last marker was applied");

  a_stage_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid_i && !stage_i.marker |-> 32'(stage_i.index) < SETS * WAYS)
  else $error("sdr_fdb: staged index out of range");

  a_drain_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) mode_commit |-> !lw_valid && !da_pend_q)
  else $error("sdr_fdb: learning still active during a commit");

  a_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_q <= 2'd2)
  else $error("sdr_fdb: more than two descriptors in the set pipeline");

  a_known_ctl :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {desc_valid_i, res_ready_i, stage_valid_i, hrd_valid_i}
  ))
  else $error("sdr_fdb: unknown handshake");
`endif

endmodule
