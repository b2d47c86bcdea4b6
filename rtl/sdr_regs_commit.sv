// =============================================================================
// sdr_regs_commit.sv : commit engine, staging lanes and class maps
// =============================================================================

module sdr_regs_commit
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter int unsigned NLANE = 4,
    localparam int unsigned NPORTS = CFG.num_ports,
    localparam int unsigned LANE_W = $clog2(NLANE)
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    // a host reset drops what was staged after the last marker
    input  logic                                                  host_fence_i,
    // request, accepted only while not busy
    input  logic                                                  start_i,
    output logic                                                  busy_o,
    output logic                                                  marker_pending_o,
    // per lane: no room for another entry ahead of the next marker
    output logic       [          NLANE-1:0]                      stage_full_o,
    output logic                                                  latch_o,
    output logic                                                  done_o,
    output logic       [               31:0]                      version_o,
    // staged host writes, pushed only while no marker waits
    input  logic                                                  data_valid_i,
    input  logic       [         LANE_W-1:0]                      data_lane_i,
    input  sdr_stage_t                                            data_i,
    output logic       [          NLANE-1:0]                      stage_valid_o,
    input  logic       [          NLANE-1:0]                      stage_ready_i,
    output sdr_stage_t [          NLANE-1:0]                      stage_o,
    // commit token, held back while a latched stream gate bank waits for a
    // reference slot
    input  logic                                                  token_wait_i,
    output logic                                                  commit_req_o,
    input  logic                                                  commit_ack_i,
    input  logic                                                  commit_done_i,
    // preemptable class maps
    input  logic                                                  map_we_i,
    input  logic       [     SDR_PORT_W-1:0]                      map_port_i,
    input  logic       [SDR_NUM_CLASSES-1:0]                      map_i,
    output logic       [         NPORTS-1:0][SDR_NUM_CLASSES-1:0] map_staged_o,
    output logic       [         NPORTS-1:0][SDR_NUM_CLASSES-1:0] map_oper_o
);

  // ===========================================================================
  // Commit sequence
  // ===========================================================================

  typedef enum logic [2:0] {
    COMMIT_IDLE,
    COMMIT_MARKER,
    COMMIT_SLOT,
    COMMIT_TOKEN,
    COMMIT_DRAIN
  } commit_state_e;

  commit_state_e state_q;
  logic [NLANE-1:0] marked_q;
  logic [NLANE-1:0] marker_take;
  logic markers_in;
  logic [31:0] version_q;
  logic done_q;

  assign marker_take = (state_q == COMMIT_MARKER) ? (~marked_q & stage_ready_i) : '0;
  assign markers_in  = (state_q == COMMIT_MARKER) && ((marked_q | marker_take) == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= COMMIT_IDLE;
      marked_q  <= '0;
      version_q <= '0;
      done_q    <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        COMMIT_IDLE: begin
          if (start_i) begin
            state_q  <= COMMIT_MARKER;
            marked_q <= '0;
          end
        end
        // A host reset before the markers are in drops the staged entries in
        // every unit, so the request is dropped with them rather than run a
        // commit that latches gate banks without its table entries.
        COMMIT_MARKER: begin
          marked_q <= marked_q | marker_take;
          if (markers_in) begin
            state_q <= COMMIT_SLOT;
          end else if (host_fence_i && (marked_q == '0)) begin
            state_q <= COMMIT_IDLE;
          end
        end
        // A slot seen free stays free until this commit is done, because
        // only a commit done claims one.
        COMMIT_SLOT: begin
          if (!token_wait_i) begin
            state_q <= COMMIT_TOKEN;
          end
        end
        COMMIT_TOKEN: begin
          if (commit_ack_i) begin
            state_q <= COMMIT_DRAIN;
          end
        end
        default: begin
          if (commit_done_i) begin
            state_q   <= COMMIT_IDLE;
            version_q <= version_q + 32'd1;
            done_q    <= 1'b1;
          end
        end
      endcase
    end
  end

  assign busy_o = (state_q != COMMIT_IDLE);
  assign marker_pending_o = (state_q == COMMIT_MARKER);
  assign latch_o = markers_in;
  assign done_o = done_q;
  assign version_o = version_q;
  assign commit_req_o = (state_q == COMMIT_TOKEN);

  // ===========================================================================
  // Staging lanes
  // ===========================================================================

  // At most stage depth entries go in between two markers, so the slot that
  // a unit keeps for the marker is never taken by an entry.
  localparam int unsigned DEPTH_MAX = 64;
  localparam int unsigned SEG_W = $clog2(DEPTH_MAX + 1);

  function automatic int unsigned lane_depth(input int unsigned lane);
    unique case (lane)
      0: return CFG.stage_fdb;
      1: return CFG.stage_sid;
      2: return CFG.stage_psfp;
      default: return CFG.stage_frer;
    endcase
  endfunction

  for (genvar l = 0; l < NLANE; l++) begin : g_lane
    logic [SEG_W-1:0] seg_count_q;
    logic push;

    assign push = data_valid_i && (data_lane_i == LANE_W'(l));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seg_count_q <= '0;
      end else if (marker_take[l] || host_fence_i) begin
        seg_count_q <= '0;
      end else if (push) begin
        seg_count_q <= seg_count_q + SEG_W'(1);
      end
    end

    assign stage_full_o[l] = (seg_count_q == SEG_W'(lane_depth(l))) || !stage_ready_i[l];

    // the marker goes ahead of every later host write
    always_comb begin
      if (state_q == COMMIT_MARKER) begin
        stage_valid_o[l] = !marked_q[l];
        stage_o[l]       = '{marker: 1'b1, tbl: '0, index: '0, data: '0};
      end else begin
        stage_valid_o[l] = push;
        stage_o[l]       = data_i;
      end
    end

`ifndef SYNTHESIS
    a_segment_bound :
    assert property (@(posedge clk) disable iff (!rst_n) push |-> (seg_count_q < SEG_W'(lane_depth(
        l
    ))))
    else $error("sdr_regs_commit: lane %0d staged past its depth", l);
    a_stage_taken :
    assert property (@(posedge clk) disable iff (!rst_n) push |-> stage_ready_i[l])
    else $error("sdr_regs_commit: lane %0d write without room", l);
`endif
  end

  // ===========================================================================
  // Class maps: staged, latched with the markers, in operation after done
  // ===========================================================================

  logic [NPORTS-1:0][SDR_NUM_CLASSES-1:0] staged_q;
  logic [NPORTS-1:0] written_q;
  logic [NPORTS-1:0][SDR_NUM_CLASSES-1:0] latched_q;
  logic [NPORTS-1:0] latched_written_q;
  logic [NPORTS-1:0][SDR_NUM_CLASSES-1:0] oper_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_q          <= '0;
      written_q         <= '0;
      latched_q         <= '0;
      latched_written_q <= '0;
      oper_q            <= '0;
    end else begin
      for (int p = 0; p < NPORTS; p++) begin
        if (markers_in) begin
          latched_q[p]         <= staged_q[p];
          latched_written_q[p] <= written_q[p];
          written_q[p]         <= 1'b0;
        end else if (host_fence_i) begin
          staged_q[p]  <= oper_q[p];
          written_q[p] <= 1'b0;
        end else if (map_we_i && (map_port_i == SDR_PORT_W'(p))) begin
          staged_q[p]  <= map_i;
          written_q[p] <= 1'b1;
        end
        if (done_q && latched_written_q[p]) begin
          oper_q[p]            <= latched_q[p];
          latched_written_q[p] <= 1'b0;
        end
      end
    end
  end

  assign map_staged_o = staged_q;
  assign map_oper_o   = oper_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> !busy_o)
  else $error("sdr_regs_commit: commit started while busy");
  a_no_data_behind_marker :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid_i |-> !marker_pending_o)
  else $error("sdr_regs_commit: staged write while a marker waits");
  // A host reset between two marker pushes would leave a split commit, and
  // every unit is ready for its marker at a request, so all go in at once.
  a_markers_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == COMMIT_MARKER) && (marker_take != '0) |-> markers_in)
  else $error("sdr_regs_commit: markers pushed in different cycles");
  a_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) commit_ack_i |-> commit_req_o)
  else $error("sdr_regs_commit: commit acknowledged without a request");
  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) commit_done_i |-> (state_q == COMMIT_DRAIN))
  else $error("sdr_regs_commit: commit done without a token in flight");
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) commit_req_o && !commit_ack_i |=> commit_req_o)
  else $error("sdr_regs_commit: commit request withdrawn");
`endif

endmodule
