// =============================================================================
// sdr_frer_commit.sv : FRER staged entries applied at a commit
// =============================================================================

module sdr_frer_commit
  import sdr_pkg::*;
  import sdr_frer_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter type stage_t = sdr_stage_t,
    localparam int unsigned FUNCS = CFG.num_recovery,
    localparam int unsigned FUNC_W = $clog2(FUNCS),
    localparam int unsigned HANDLE_W = $clog2(CFG.num_handles)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       init_i,
    input  logic       [   FUNC_W-1:0] init_index_i,
    // pipeline drained, then the commit runs until the marker
    input  logic                       start_i,
    input  logic                       active_i,
    // staged host writes
    input  logic                       stage_valid_i,
    output logic                       stage_ready_o,
    input  stage_t                     stage_i,
    input  logic                       stage_drop_i,
    // index and value of the entry at the head
    output logic       [ HANDLE_W-1:0] index_o,
    output logic       [SDR_SEQ_W-1:0] seq_o,
    output logic                       stage_pop_o,
    output logic                       end_o,
    // functions with no mapped handle take any number from here on
    output logic                       fresh_o,
    output logic       [    FUNCS-1:0] mapped_o,
    // map entry read and write
    output logic                       map_read_o,
    output logic                       map_write_o,
    output frer_map_t                  map_o,
    input  frer_map_t                  map_rdata_i,
    // generator write
    output logic                       gen_write_o,
    // recovery function read, merge and write
    output logic                       func_read_o,
    output logic                       func_write_o,
    input  frer_func_t                 func_rdata_i,
    output frer_func_t                 func_o,
    input  logic       [FRER_MS_W-1:0] ms_i,
    output frer_scan_t                 scan_o
);

  localparam int unsigned HANDLES = CFG.num_handles;
  localparam int unsigned GENS = CFG.num_seqgen;
  localparam int unsigned STAGE_DEPTH = CFG.stage_frer + 1;

  // ===========================================================================
  // Staging FIFO
  // ===========================================================================

  logic   head_valid;
  stage_t head;

  sdr_stage_fifo #(
      .T    (stage_t),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (stage_valid_i),
      .in_ready_o (stage_ready_o),
      .in_i       (stage_i),
      .drop_i     (stage_drop_i),
      .out_valid_o(head_valid),
      .out_ready_i(stage_pop_o),
      .out_o      (head),
      .count_o    ()
  );

  assign index_o = head.index[HANDLE_W-1:0];
  assign seq_o   = head.data[SDR_SEQ_W-1:0];

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  typedef enum logic [2:0] {
    CM_HEAD,
    CM_MAP_READ,
    CM_MAP_WRITE,
    CM_REFS,
    CM_FUNC_READ,
    CM_FUNC_MERGE,
    CM_FUNC_WRITE
  } commit_e;

  commit_e cm_q;
  logic cm_fresh_q;
  // only the function fields of the old map entry are read
  /* verilator lint_off UNUSEDSIGNAL */
  frer_map_t cm_old_q;
  /* verilator lint_on UNUSEDSIGNAL */
  frer_map_t cm_new;
  logic [1:0] refs_step_q;
  logic refs_wait_q;
  logic refs_en;
  logic refs_up;
  logic [FUNC_W-1:0] refs_func;
  logic [FUNC_W-1:0] refs_func_q;
  logic refs_up_q;
  logic [FRER_REFS_W-1:0] refs_rdata;
  logic [FRER_REFS_W-1:0] refs_next;
  logic [FUNCS-1:0] mapped_q;
  logic cm_index_ok;

  assign cm_new = frer_map_t'({
    head.data[0],
    head.data[15:8],
    head.data[16],
    head.data[32],
    head.data[47:40],
    head.data[48],
    head.data[63:56],
    head.data[95],
    head.data[64+:SDR_MAX_PORTS]
  });

  always_comb begin
    unique case (head.tbl)
      SDR_TBL_FRER_MAP: cm_index_ok = 32'(head.index) < HANDLES;
      SDR_TBL_SEQGEN:   cm_index_ok = 32'(head.index) < GENS;
      SDR_TBL_RECOVERY: cm_index_ok = 32'(head.index) < FUNCS;
      default:          cm_index_ok = 1'b0;
    endcase
  end

  // mapping count changes of one map write: old IND, old RCVY, new IND, new RCVY
  always_comb begin
    unique case (refs_step_q)
      2'd0: begin
        refs_en   = cm_old_q.ind_en;
        refs_func = cm_old_q.ind;
        refs_up   = 1'b0;
      end
      2'd1: begin
        refs_en   = cm_old_q.rcvy_en;
        refs_func = cm_old_q.rcvy;
        refs_up   = 1'b0;
      end
      2'd2: begin
        refs_en   = cm_new.ind_en;
        refs_func = cm_new.ind;
        refs_up   = 1'b1;
      end
      default: begin
        refs_en   = cm_new.rcvy_en;
        refs_func = cm_new.rcvy;
        refs_up   = 1'b1;
      end
    endcase
  end

  assign refs_next = refs_up_q ? refs_rdata + FRER_REFS_W'(1) : refs_rdata - FRER_REFS_W'(1);
  assign end_o = active_i && !cm_fresh_q && (cm_q == CM_HEAD) && head_valid && head.marker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_q        <= CM_HEAD;
      cm_fresh_q  <= 1'b0;
      refs_step_q <= '0;
      refs_wait_q <= 1'b0;
    end else begin
      cm_fresh_q <= start_i;
      if (active_i && !cm_fresh_q) begin
        unique case (cm_q)
          CM_HEAD: begin
            if (head_valid && !head.marker && cm_index_ok) begin
              if (head.tbl == SDR_TBL_FRER_MAP) begin
                cm_q <= CM_MAP_READ;
              end else if (head.tbl == SDR_TBL_RECOVERY) begin
                cm_q <= CM_FUNC_READ;
              end
            end
          end
          CM_MAP_READ:   cm_q <= CM_MAP_WRITE;
          CM_MAP_WRITE: begin
            cm_q        <= CM_REFS;
            refs_step_q <= '0;
            refs_wait_q <= 1'b0;
          end
          CM_REFS: begin
            if (refs_wait_q || !refs_en) begin
              refs_wait_q <= 1'b0;
              refs_step_q <= refs_step_q + 2'd1;
              if (refs_step_q == 2'd3) begin
                cm_q <= CM_HEAD;
              end
            end else begin
              refs_wait_q <= 1'b1;
            end
          end
          CM_FUNC_READ:  cm_q <= CM_FUNC_MERGE;
          CM_FUNC_MERGE: cm_q <= CM_FUNC_WRITE;
          CM_FUNC_WRITE: cm_q <= CM_HEAD;
          default:       cm_q <= CM_HEAD;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cm_q == CM_MAP_WRITE) begin
      cm_old_q <= map_rdata_i;
    end
    if (cm_q == CM_REFS && !refs_wait_q) begin
      refs_func_q <= refs_func;
      refs_up_q   <= refs_up;
    end
  end

  // one entry leaves the FIFO when its last write is made
  assign stage_pop_o = active_i && !cm_fresh_q && head_valid && (
      end_o ||
      ((cm_q == CM_HEAD) && !(cm_index_ok &&
        (head.tbl == SDR_TBL_FRER_MAP || head.tbl == SDR_TBL_RECOVERY))) ||
      ((cm_q == CM_REFS) && (refs_step_q == 2'd3) && (refs_wait_q || !refs_en)) ||
      (cm_q == CM_FUNC_WRITE));

  // Handles mapped to each function. A function with none when a commit
  // starts takes any number next.
  sdr_ram_1r1w #(
      .WIDTH(FRER_REFS_W),
      .DEPTH(FUNCS)
  ) u_refs (
      .clk    (clk),
      .we_i   (init_i || ((cm_q == CM_REFS) && refs_wait_q)),
      .waddr_i(init_i ? init_index_i : refs_func_q),
      .wdata_i(init_i ? '0 : refs_next),
      .re_i   ((cm_q == CM_REFS) && !refs_wait_q && refs_en),
      .raddr_i(refs_func),
      .rdata_o(refs_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mapped_q <= '0;
    end else if (active_i && (cm_q == CM_REFS) && refs_wait_q) begin
      mapped_q[refs_func_q] <= (refs_next != '0);
    end
  end


  // ===========================================================================
  // Recovery function rewrite
  // ===========================================================================

  // A rewrite keeps the dynamic state. Positions past a shorter history are
  // dropped by marking them seen, a switch to vector recovery marks every
  // position seen, and the latent counts restart.
  frer_func_t cm_old_word;
  frer_func_t cm_word;
  frer_func_t cm_word_q;

  assign cm_old_word = func_rdata_i;

  always_comb begin
    cm_word = cm_old_word;
    cm_word.valid = head.data[0];
    cm_word.match = head.data[1];
    cm_word.latent_en = head.data[2];
    cm_word.history = head.data[13:8];
    cm_word.paths = head.data[19:16];
    cm_word.reset_timeout = head.data[32+:FRER_TIMEOUT_W];
    cm_word.latent_diff = head.data[79:64];
    cm_word.latent_period = head.data[95:80];
    cm_word.seen = cm_old_word.seen | frer_above(head.data[13:8]);
    if (cm_old_word.match && !head.data[1]) begin
      cm_word.seen = '1;
    end
    cm_word.passed = '0;
    cm_word.discarded = '0;
  end

  always_ff @(posedge clk) begin
    if (cm_q == CM_FUNC_MERGE) begin
      cm_word_q <= cm_word;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign fresh_o = cm_fresh_q;
  assign mapped_o = mapped_q;
  assign map_read_o = active_i && (cm_q == CM_MAP_READ);
  assign map_write_o = active_i && (cm_q == CM_MAP_WRITE);
  assign map_o = cm_new;
  assign gen_write_o = active_i && !cm_fresh_q && (cm_q == CM_HEAD) && head_valid &&
      !head.marker && cm_index_ok && (head.tbl == SDR_TBL_SEQGEN);
  assign func_read_o = active_i && (cm_q == CM_FUNC_READ);
  assign func_write_o = active_i && (cm_q == CM_FUNC_WRITE);
  assign func_o = cm_word_q;
  assign scan_o = '{
          passed_base: '0,
          discarded_base: '0,
          due: ms_i + FRER_MS_W'(head.data[95:80])
      };

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_refs_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cm_q == CM_REFS) && refs_wait_q && !refs_up_q |-> refs_rdata != '0)
  else $error("sdr_frer_commit: mapping count below zero");

  a_pop_in_commit :
  assert property (@(posedge clk) disable iff (!rst_n) stage_pop_o |-> active_i)
  else $error("sdr_frer_commit: staged entry applied outside a commit");
  // assumed by the formal proof of mutant M43 in sdr_frer
  a_write_in_commit :
  assert property (@(posedge clk) disable iff (!rst_n) func_write_o |-> active_i)
  else $error("sdr_frer_commit: function word written outside a commit");
`endif

endmodule
