// =============================================================================
// sdr_ing_arb.sv : descriptor arbiter with commit token insertion
// =============================================================================

module sdr_ing_arb
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    localparam int unsigned N = CFG.num_ctx
) (
    input  logic              clk,
    input  logic              rst_n,
    // one queued descriptor per context
    input  logic      [N-1:0] req_valid_i,
    output logic      [N-1:0] req_ready_o,
    input  sdr_desc_t [N-1:0] req_desc_i,
    // commit token, inserted only while the queue behind has room
    input  logic              commit_req_i,
    output logic              commit_ack_o,
    input  logic              token_room_i,
    // descriptor queue
    output logic              desc_valid_o,
    input  logic              desc_ready_i,
    output sdr_desc_t         desc_o
);

  localparam int unsigned GAP = CFG.desc_interval;
  localparam int unsigned GAP_W = $clog2(GAP + 1);

  logic [N-1:0] gnt;
  logic [$clog2(N)-1:0] gnt_idx;
  logic gnt_valid;
  logic out_valid_q;
  logic out_token_q;
  sdr_desc_t out_q;
  logic [GAP_W-1:0] gap_q;
  logic token_done_q;
  logic token_pending;
  logic token_go;
  logic slot_free;
  logic load;
  logic load_frame;
  logic accept;

  // ===========================================================================
  // Slot spacing
  // ===========================================================================

  // After an acceptance the next descriptor is loaded GAP-1 cycles later, so
  // it can be accepted exactly GAP cycles after the previous one.
  assign accept = out_valid_q && desc_ready_i;
  assign slot_free = !out_valid_q && (gap_q == '0);
  assign token_pending = commit_req_i && !token_done_q;
  assign token_go = token_pending && token_room_i;
  assign load = slot_free && (token_go || gnt_valid);
  assign load_frame = load && !token_go;

  // While a token waits for the queue to drain, frames are spaced two cycles
  // wider, one more than the queue output in catch-up, so the queue shrinks
  // even under frames offered above the line rate. At the line rate this
  // costs the contexts nothing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
    end else if (accept) begin
      gap_q <= (token_pending && !token_room_i) ? GAP_W'(GAP) : GAP_W'(GAP - 2);
    end else if (gap_q != '0) begin
      gap_q <= gap_q - GAP_W'(1);
    end
  end

  // ===========================================================================
  // Round robin over contexts, token first
  // ===========================================================================

  sdr_rr_arb #(
      .N(N)
  ) u_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (req_valid_i),
      .take_i     (load_frame),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  assign req_ready_o = load_frame ? gnt : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_token_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= 1'b1;
      out_token_q <= token_go;
    end else if (accept) begin
      out_valid_q <= 1'b0;
      out_token_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      if (token_go) begin
        out_q <= '0;
        out_q.token <= 1'b1;
      end else begin
        out_q <= req_desc_i[gnt_idx];
      end
    end
  end

  // a request still high right after its ack must not get a second token
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_done_q <= 1'b0;
    end else if (accept && out_token_q) begin
      token_done_q <= 1'b1;
    end else if (!commit_req_i) begin
      token_done_q <= 1'b0;
    end
  end

  assign desc_valid_o = out_valid_q;
  assign desc_o = out_q;
  assign commit_ack_o = accept && out_token_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if (GAP < 2) begin : g_bad_interval
    $error("sdr_ing_arb: descriptor interval below 2 cycles");
  end

`ifndef SYNTHESIS
  logic out_stall;

  assign out_stall = desc_valid_o && !desc_ready_i;

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_stall |=> desc_valid_o)
  else $error("sdr_ing_arb: descriptor withdrawn while stalled");
  a_out_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_stall |=> $stable(desc_o))
  else $error("sdr_ing_arb: desc_o changed while stalled");
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> !accept [* (GAP - 1)])
  else $error("sdr_ing_arb: descriptors closer than the interval");
  a_ack_token :
  assert property (@(posedge clk) disable iff (!rst_n) commit_ack_o |-> desc_o.token && commit_req_i)
  else $error("sdr_ing_arb: ack without a token");
  a_token_flag :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid_o |-> (desc_o.token == out_token_q))
  else $error("sdr_ing_arb: token flag mismatch");
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (req_ready_o & ~req_valid_i) == '0)
  else $error("sdr_ing_arb: context popped without a descriptor");
  // assumed by the formal proof of mutant M30 in sdr_fdb
  a_src_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid_o |-> desc_o.token || (32'(desc_o.src_port) < CFG.num_ports))
  else $error("sdr_ing_arb: descriptor from port %0d outside the build", desc_o.src_port);
`endif

endmodule
