// =============================================================================
// sdr_streamid.sv : stream identification by DA and SA lookup
// =============================================================================

module sdr_streamid
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter type cdesc_t = sdr_cdesc_t,
    parameter type stage_t = sdr_stage_t,
    parameter type rd_req_t = sdr_tbl_rd_req_t,
    parameter type rd_rsp_t = sdr_tbl_rd_rsp_t
) (
    input  logic    clk,
    input  logic    rst_n,
    output logic    init_done_o,
    // descriptors in and out, in order
    input  logic    in_valid_i,
    output logic    in_ready_o,
    input  cdesc_t  in_i,
    output logic    out_valid_o,
    input  logic    out_ready_i,
    output cdesc_t  out_o,
    // staged host writes; the lane has one table, so tbl is not read
    input  logic    stage_valid_i,
    output logic    stage_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  stage_t  stage_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    stage_drop_i,
    // host reads
    input  logic    hrd_valid_i,
    output logic    hrd_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_req_t hrd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    hrd_rsp_valid_o,
    output rd_rsp_t hrd_rsp_o
);

  localparam int unsigned SETS = CFG.sid_sets;
  localparam int unsigned WAYS = CFG.sid_ways;
  localparam int unsigned CAM_ENTRIES = CFG.sid_cam;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned CAM_W = $clog2(CAM_ENTRIES);
  localparam int unsigned SET_ENTRIES = SETS * WAYS;
  localparam int unsigned INDEX_W = $clog2(SET_ENTRIES + CAM_ENTRIES);
  localparam int unsigned ENTRY_W = $bits(sdr_sid_entry_t);
  localparam int unsigned STAGE_DEPTH = CFG.stage_sid + 1;
  localparam int unsigned STAGE_CNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int unsigned DESC_DEPTH = 8;
  localparam int unsigned GAP_W = $clog2(CFG.desc_interval + 1);

  // the hash of the specification gives eight set bits
  if (SETS != 256) begin : g_bad_sets
    $error("sdr_streamid: sdr_sid_hash needs 256 sets");
  end

  typedef struct packed {
    logic token;
    logic bypass;
    logic [SDR_VID_W-1:0] vid;
    logic [SDR_MAC_W-1:0] da;
    logic [SDR_MAC_W-1:0] sa;
  } front_t;

  typedef struct packed {
    logic token;
    logic bypass;
    logic [SDR_VID_W-1:0] vid;
    logic [SDR_MAC_W-1:0] da;
    logic [SDR_MAC_W-1:0] sa;
    logic [SET_W-1:0] da_set;
    logic [SET_W-1:0] sa_set;
  } hashed_t;

  typedef struct packed {
    logic marker;
    logic [INDEX_W-1:0] index;
    sdr_sid_entry_t entry;
  } staged_t;

  typedef struct packed {
    logic token;
    logic handle_valid;
    logic [SDR_HANDLE_W-1:0] handle;
  } result_t;

  // data bits 62:61 and above 72 are not part of an entry
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic sdr_sid_entry_t entry_of(input logic [SDR_TBL_DATA_W-1:0] data);
    sdr_sid_entry_t entry;
    entry.valid  = data[63];
    entry.handle = data[72:64];
    entry.source = data[60];
    entry.vid    = data[59:48];
    entry.mac    = data[47:0];
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [SDR_TBL_DATA_W-1:0] data_of(input sdr_sid_entry_t entry);
    logic [SDR_TBL_DATA_W-1:0] data;
    data        = '0;
    data[47:0]  = entry.mac;
    data[59:48] = entry.vid;
    data[60]    = entry.source;
    data[63]    = entry.valid;
    data[72:64] = entry.handle;
    return data;
  endfunction

  // ===========================================================================
  // Mode and valid-bit sweep
  // ===========================================================================

  logic [SET_W-1:0] init_set;
  logic init_done;
  logic sweep;
  logic mode_run;
  logic commit_token;
  logic pipe_empty;
  logic commit_end;

  // The commit does not pass through the drain and commit modes. Its writes
  // start in the cycle the token reaches the lookup stage, because the last
  // lookup ahead of it has already read the RAMs and the CAM by then.
  sdr_table_mode #(
      .SWEEP   (SETS),
      .INTERVAL(CFG.desc_interval)
  ) u_mode (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_ready_i (1'b1),
      .token_i      (1'b0),
      .pipe_busy_i  (1'b0),
      .commit_end_i (1'b0),
      .sweep_o      (sweep),
      .sweep_index_o(init_set),
      .ready_o      (init_done),
      .run_o        (mode_run),
      .drain_o      (),
      .commit_o     (),
      .phase_o      ()
  );

  assign init_done_o = init_done;

  // ===========================================================================
  // Descriptor store
  // ===========================================================================

  // Descriptors wait here whole while only their keys run through the
  // lookup, and the result queue is matched to them in order at the output.
  logic desc_push;
  logic desc_fifo_ready;
  logic desc_head_valid;
  cdesc_t desc_head;
  logic result_push;
  result_t result_in;
  logic result_valid;
  result_t result_head;
  logic out_pop;
  logic key_valid_q;

  assign in_ready_o = init_done && desc_fifo_ready && !key_valid_q;
  assign desc_push = in_valid_i && in_ready_o;
  assign out_pop = out_valid_o && out_ready_i;

  sdr_fifo #(
      .T    (cdesc_t),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (desc_push),
      .in_ready_o (desc_fifo_ready),
      .in_data_i  (in_i),
      .out_valid_o(desc_head_valid),
      .out_ready_i(out_pop),
      .out_data_o (desc_head),
      .count_o    ()
  );

  // A result is pushed only for a descriptor already in the store, so this
  // FIFO of equal depth cannot overflow.
  sdr_fifo #(
      .T    (result_t),
      .DEPTH(DESC_DEPTH)
  ) u_result_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (1'b0),
      .in_valid_i (result_push),
      .in_ready_o (),
      .in_data_i  (result_in),
      .out_valid_o(result_valid),
      .out_ready_i(out_pop),
      .out_data_o (result_head),
      .count_o    ()
  );

  always_comb begin
    out_o = desc_head;
    out_o.stream.handle_valid = result_head.handle_valid;
    out_o.stream.handle = result_head.handle;
  end
  assign out_valid_o = result_valid;

  // ===========================================================================
  // Key, hash and CAM compare
  // ===========================================================================

  front_t key_q;
  logic hash_valid_q;
  hashed_t hash_q;
  logic hash_load;
  logic hash_release;
  logic cam_write;

  // A key is not compared against the CAM in the cycle a commit writes it.
  assign hash_load = key_valid_q && (!hash_valid_q || hash_release) && !cam_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid_q  <= 1'b0;
      hash_valid_q <= 1'b0;
    end else begin
      if (desc_push) begin
        key_valid_q <= 1'b1;
      end else if (hash_load) begin
        key_valid_q <= 1'b0;
      end
      if (hash_load) begin
        hash_valid_q <= 1'b1;
      end else if (hash_release) begin
        hash_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (desc_push) begin
      key_q <= '{
          token: in_i.desc.token,
          bypass: in_i.desc.cpu_directed,
          vid: in_i.desc.vid,
          da: in_i.desc.da,
          sa: in_i.desc.sa
      };
    end
    if (hash_load) begin
      hash_q <= '{
          token: key_q.token,
          bypass: key_q.bypass,
          vid: key_q.vid,
          da: key_q.da,
          sa: key_q.sa,
          da_set: SET_W'(sdr_sid_hash(key_q.da, key_q.vid, 1'b0)),
          sa_set: SET_W'(sdr_sid_hash(key_q.sa, key_q.vid, 1'b1))
      };
    end
  end

  // ===========================================================================
  // Staging FIFO
  // ===========================================================================

  logic stage_fifo_ready;
  staged_t stage_in;
  logic stage_head_valid;
  staged_t stage_head;
  logic stage_pop;
  logic stage_push;
  logic [STAGE_CNT_W-1:0] stage_count;

  assign stage_ready_o = init_done && stage_fifo_ready;
  assign stage_push = stage_valid_i && stage_ready_o;
  assign stage_in = '{
          marker: stage_i.marker,
          index: stage_i.index[INDEX_W-1:0],
          entry: entry_of(stage_i.data)
      };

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
  // Commit entry counts
  // ===========================================================================

  // Entries ahead of the marker are counted, so the token can leave with
  // the last entry written and the marker is popped in a later cycle.
  logic [STAGE_CNT_W-1:0] tail_count_q;
  logic [STAGE_CNT_W-1:0] owned_count_q;
  logic marker_live_q;
  logic marker_pop;
  logic commit_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_count_q  <= '0;
      owned_count_q <= '0;
      marker_live_q <= 1'b0;
    end else begin
      if (stage_drop_i) begin
        tail_count_q <= '0;
      end else if (stage_push && stage_i.marker) begin
        tail_count_q <= '0;
      end else if (stage_push) begin
        tail_count_q <= tail_count_q + STAGE_CNT_W'(1);
      end

      if (stage_push && stage_i.marker) begin
        owned_count_q <= tail_count_q;
        marker_live_q <= 1'b1;
      end else begin
        if (commit_write) begin
          owned_count_q <= owned_count_q - STAGE_CNT_W'(1);
        end
        if (commit_end) begin
          marker_live_q <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Slot schedule
  // ===========================================================================

  logic da_issue;
  logic sa_issue;
  logic da_done_q;
  logic [GAP_W-1:0] gap_q;
  logic lookup_read;
  logic [SET_W-1:0] lookup_set;
  logic hrd_pend_q;
  logic [INDEX_W-1:0] hrd_index_q;
  logic hrd_issue;
  logic hrd_cam;
  logic commit_cam;
  logic commit_way_busy;
  logic last_write;
  logic compare_valid_q;
  logic select_valid_q;

  // A descriptor reads the DA set and then the SA set in the next cycle.
  // Issues are spaced by the descriptor interval, so host reads always find
  // free slots.
  assign da_issue = mode_run && hash_valid_q && !hash_q.token && !da_done_q && (gap_q == '0);
  assign sa_issue = da_done_q;
  assign hash_release = sa_issue || commit_end;
  assign lookup_read = (da_issue || sa_issue) && !hash_q.bypass;
  assign lookup_set = sa_issue ? hash_q.sa_set : hash_q.da_set;

  // the token waits for the lookups ahead of it before the tables change
  assign pipe_empty = !da_done_q && !compare_valid_q && !select_valid_q;
  assign commit_token = mode_run && hash_valid_q && hash_q.token;

  assign hrd_ready_o = init_done && !hrd_pend_q;
  assign hrd_cam = 32'(hrd_index_q) >= SET_ENTRIES;
  assign hrd_issue = hrd_pend_q && init_done && !da_issue && !sa_issue;

  // A host read of the way that the commit writes goes first and costs the
  // commit a cycle. Reads of other ways and of the CAM share the cycle.
  assign commit_cam = 32'(stage_head.index) >= SET_ENTRIES;
  assign commit_way_busy = hrd_issue && !hrd_cam && !commit_cam &&
      (hrd_index_q[WAY_W-1:0] == stage_head.index[WAY_W-1:0]);
  assign commit_write = commit_token && marker_live_q && (owned_count_q != '0) &&
      stage_head_valid && !commit_way_busy;
  assign cam_write = commit_write && commit_cam;
  assign last_write = commit_write && (owned_count_q == STAGE_CNT_W'(1));
  assign commit_end = commit_token && marker_live_q && pipe_empty &&
      ((owned_count_q == '0) || last_write);
  assign marker_pop = stage_head_valid && stage_head.marker && !marker_live_q;
  assign stage_pop = commit_write || marker_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      da_done_q  <= 1'b0;
      gap_q      <= '0;
      hrd_pend_q <= 1'b0;
    end else begin
      da_done_q <= da_issue;
      if (da_issue) begin
        gap_q <= GAP_W'(CFG.desc_interval - 1);
      end else if (gap_q != '0) begin
        gap_q <= gap_q - GAP_W'(1);
      end
      if (hrd_valid_i && hrd_ready_o) begin
        hrd_pend_q <= 1'b1;
      end else if (hrd_issue) begin
        hrd_pend_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hrd_valid_i && hrd_ready_o) begin
      hrd_index_q <= hrd_i.index[INDEX_W-1:0];
    end
  end

  // ===========================================================================
  // Overflow CAM
  // ===========================================================================

  logic cam_found;
  logic [SDR_HANDLE_W-1:0] cam_handle;
  sdr_sid_entry_t cam_rd_entry;

  sdr_streamid_cam #(
      .ENTRIES(CAM_ENTRIES)
  ) u_cam (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmp_load_i(hash_load),
      .vid_i     (key_q.vid),
      .da_i      (key_q.da),
      .sa_i      (key_q.sa),
      .enc_sa_i  (sa_issue),
      .found_o   (cam_found),
      .handle_o  (cam_handle),
      .wr_valid_i(commit_write && commit_cam),
      .wr_index_i(stage_head.index[CAM_W-1:0]),
      .wr_entry_i(stage_head.entry),
      .rd_index_i(hrd_index_q[CAM_W-1:0]),
      .rd_entry_o(cam_rd_entry)
  );

  // ===========================================================================
  // Way RAMs
  // ===========================================================================

  logic [WAYS-1:0] ram_req;
  logic [WAYS-1:0] ram_we;
  logic [WAYS-1:0][SET_W-1:0] ram_addr;
  sdr_sid_entry_t [WAYS-1:0] ram_wdata;
  sdr_sid_entry_t [WAYS-1:0] ram_rdata;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      ram_req[w]   = 1'b0;
      ram_we[w]    = 1'b0;
      ram_addr[w]  = lookup_set;
      ram_wdata[w] = '0;
      if (sweep) begin
        ram_req[w]  = 1'b1;
        ram_we[w]   = 1'b1;
        ram_addr[w] = init_set;
      end else if (lookup_read) begin
        ram_req[w] = 1'b1;
      end else if (hrd_issue && !hrd_cam && (hrd_index_q[WAY_W-1:0] == WAY_W'(w))) begin
        ram_req[w]  = 1'b1;
        ram_addr[w] = hrd_index_q[WAY_W+:SET_W];
      end else if (commit_write && !commit_cam && (stage_head.index[WAY_W-1:0] == WAY_W'(w))) begin
        ram_req[w]   = 1'b1;
        ram_we[w]    = 1'b1;
        ram_addr[w]  = stage_head.index[WAY_W+:SET_W];
        ram_wdata[w] = stage_head.entry;
      end
    end
  end

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic [ENTRY_W-1:0] rdata_bits;

    sdr_ram_sp #(
        .WIDTH       (ENTRY_W),
        .DEPTH       (SETS),
        .READ_LATENCY(1)
    ) u_ram (
        .clk    (clk),
        .req_i  (ram_req[w]),
        .we_i   (ram_we[w]),
        .addr_i (ram_addr[w]),
        .wdata_i(ram_wdata[w]),
        .rdata_o(rdata_bits)
    );

    assign ram_rdata[w] = rdata_bits;
  end

  // ===========================================================================
  // Lookup pipeline
  // ===========================================================================

  // stage 1: RAM data, way compare
  logic compare_sa_q;
  logic compare_bypass_q;
  logic [SDR_VID_W-1:0] compare_vid_q;
  logic [SDR_MAC_W-1:0] compare_mac_q;
  logic compare_cam_found_q;
  logic [SDR_HANDLE_W-1:0] compare_cam_handle_q;
  logic [WAYS-1:0] compare_way_hit;

  // stage 2: way choice and DA over SA
  logic select_sa_q;
  logic [WAYS-1:0] select_way_hit_q;
  logic [WAYS-1:0][SDR_HANDLE_W-1:0] select_way_handle_q;
  logic select_cam_found_q;
  logic [SDR_HANDLE_W-1:0] select_cam_handle_q;
  logic select_found;
  logic [SDR_HANDLE_W-1:0] select_handle;
  logic da_found_q;
  logic [SDR_HANDLE_W-1:0] da_handle_q;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      compare_way_hit[w] = !compare_bypass_q && ram_rdata[w].valid && (ram_rdata[w].source == compare_sa_q) &&
          (ram_rdata[w].vid == compare_vid_q) && (ram_rdata[w].mac == compare_mac_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_q <= 1'b0;
      select_valid_q  <= 1'b0;
    end else begin
      compare_valid_q <= da_issue || sa_issue;
      select_valid_q  <= compare_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (da_issue || sa_issue) begin
      compare_sa_q         <= sa_issue;
      compare_bypass_q     <= hash_q.bypass;
      compare_vid_q        <= hash_q.vid;
      compare_mac_q        <= sa_issue ? hash_q.sa : hash_q.da;
      compare_cam_found_q  <= cam_found && !hash_q.bypass;
      compare_cam_handle_q <= cam_handle;
    end
    if (compare_valid_q) begin
      select_sa_q         <= compare_sa_q;
      select_way_hit_q    <= compare_way_hit;
      select_cam_found_q  <= compare_cam_found_q;
      select_cam_handle_q <= compare_cam_handle_q;
      for (int w = 0; w < WAYS; w++) begin
        select_way_handle_q[w] <= ram_rdata[w].handle;
      end
    end
    if (select_valid_q && !select_sa_q) begin
      da_found_q  <= select_found;
      da_handle_q <= select_handle;
    end
  end

  // a set hit wins over the CAM, and the lowest way wins within the set
  always_comb begin
    select_found  = select_cam_found_q;
    select_handle = select_cam_handle_q;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (select_way_hit_q[w]) begin
        select_found  = 1'b1;
        select_handle = select_way_handle_q[w];
      end
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  always_comb begin
    result_push = 1'b0;
    result_in   = '0;
    if (commit_end) begin
      result_push     = 1'b1;
      result_in.token = 1'b1;
    end else if (select_valid_q && select_sa_q) begin
      result_push = 1'b1;
      if (da_found_q) begin
        result_in.handle_valid = 1'b1;
        result_in.handle       = da_handle_q;
      end else if (select_found) begin
        result_in.handle_valid = 1'b1;
        result_in.handle       = select_handle;
      end
    end
  end

  // ===========================================================================
  // Host read response
  // ===========================================================================

  logic hrd_stage_valid_q;
  logic hrd_stage_cam_q;
  logic [WAY_W-1:0] hrd_stage_way_q;
  sdr_sid_entry_t hrd_stage_entry_q;
  logic hrd_rsp_valid_q;
  sdr_sid_entry_t hrd_rsp_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hrd_stage_valid_q <= 1'b0;
      hrd_rsp_valid_q   <= 1'b0;
    end else begin
      hrd_stage_valid_q <= hrd_issue;
      hrd_rsp_valid_q   <= hrd_stage_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (hrd_issue) begin
      hrd_stage_cam_q   <= hrd_cam;
      hrd_stage_way_q   <= hrd_index_q[WAY_W-1:0];
      hrd_stage_entry_q <= cam_rd_entry;
    end
    if (hrd_stage_valid_q) begin
      hrd_rsp_entry_q <= hrd_stage_cam_q ? hrd_stage_entry_q : ram_rdata[hrd_stage_way_q];
    end
  end

  always_comb begin
    hrd_rsp_o = '0;
    hrd_rsp_o.data = data_of(hrd_rsp_entry_q);
  end
  assign hrd_rsp_valid_o = hrd_rsp_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [WAYS-1:0] hrd_way_access;
  logic [WAYS-1:0] commit_way_access;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      hrd_way_access[w] = hrd_issue && !hrd_cam && (hrd_index_q[WAY_W-1:0] == WAY_W'(w));
      commit_way_access[w] = commit_write && !commit_cam &&
          (stage_head.index[WAY_W-1:0] == WAY_W'(w));
    end
  end

  a_ram_one_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(lookup_read && ((|hrd_way_access) || (|commit_way_access))) &&
      ((hrd_way_access & commit_way_access) == '0) &&
      !(sweep && (lookup_read || hrd_issue || commit_write)))
  else $error("sdr_streamid: two accesses to one way RAM in a cycle");

  a_result_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> desc_head_valid && (result_head.token == desc_head.desc.token))
  else $error("sdr_streamid: result out of step with its descriptor");

  a_commit_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) commit_token |-> !da_done_q && !da_issue)
  else $error("sdr_streamid: lookup issued while the token holds the stage");

  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n) commit_write |-> !stage_head.marker)
  else $error("sdr_streamid: marker reached the head before the entries it owns");

  a_marker_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      marker_pop |-> !commit_token || !marker_live_q)
  else $error("sdr_streamid: marker popped while its commit runs");

  a_owned_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(owned_count_q) + 32'(tail_count_q) <= 32'(stage_count))
  else $error("sdr_streamid: more entries counted than staged");

  a_cam_compare_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) cam_write |-> !hash_load)
  else $error("sdr_streamid: CAM compare loaded in a commit write");

  // The token holds the lookup stage for one cycle per entry, at least
  // three cycles, plus one cycle per host read that meets a write of its own way.
  localparam int unsigned HOLD_W = 8;

  logic [HOLD_W-1:0] hold_q;
  logic [HOLD_W-1:0] hold_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q      <= '0;
      hold_wait_q <= '0;
    end else if (!commit_token || !marker_live_q || commit_end) begin
      hold_q      <= '0;
      hold_wait_q <= '0;
    end else begin
      hold_q      <= hold_q + HOLD_W'(hold_q != '1);
      hold_wait_q <= hold_wait_q + HOLD_W'(commit_way_busy && (owned_count_q != '0));
    end
  end

  a_commit_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_end |-> 32'(hold_q) + 1 <= CFG.stage_sid + 32'(hold_wait_q))
  else $error("sdr_streamid: commit held the lookup stage for %0d cycles", 32'(hold_q) + 1);

  a_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(stage_count) <= STAGE_DEPTH)
  else $error("sdr_streamid: staging count above depth");

  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_i
  ))
  else $error("sdr_streamid: descriptor changed while held");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("sdr_streamid: output changed while held");

  a_stage_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid_i && !stage_i.marker |-> 32'(stage_i.index) < SET_ENTRIES + CAM_ENTRIES)
  else $error("sdr_streamid: staged index out of range");

  a_hrd_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      hrd_valid_i |-> 32'(hrd_i.index) < SET_ENTRIES + CAM_ENTRIES)
  else $error("sdr_streamid: host read index out of range");

  a_known_ctl :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid_i, out_ready_i, stage_valid_i, stage_drop_i, hrd_valid_i}
  ))
  else $error("sdr_streamid: unknown handshake");
`endif

endmodule
