// =============================================================================
// sdr_psfp_glane.sv : stream gate change time remainder lane
// =============================================================================

module sdr_psfp_glane
  import sdr_pkg::*;
  import sdr_psfp_gate_pkg::*;
#(
    parameter type tag_t = logic
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  flush_i,
    input  logic                  load_i,
    input  logic [SDR_TIME_W-1:0] diff_i,
    input  logic                  after_i,
    input  logic [          31:0] cycle_i,
    input  logic [          33:0] cycle3_i,
    input  tag_t                  tag_i,
    output logic                  free_o,
    output logic                  done_o,
    input  logic                  take_i,
    output logic [SDR_TIME_W-1:0] gap_o,
    output logic                  negate_o,
    output tag_t                  tag_o
);

  // A job holds D = R - B. When B lies after R (after_i, in the first step)
  // D leaves as its complement, so the back end forms R - D = B. Otherwise
  // gap_o is (C - D mod C) mod C, and 0 for a cycle time of 0.

  localparam int unsigned STEPS = SDR_TIME_W / 2;
  localparam int unsigned COUNT_W = $clog2(STEPS);

  typedef enum logic [1:0] {
    L_FREE,
    L_RUN,
    L_FIX,
    L_DONE
  } lane_e;

  lane_e                  state_q;
  logic  [   COUNT_W-1:0] count_q;
  logic  [SDR_TIME_W-1:0] diff_q;
  logic  [          31:0] rem_q;
  logic  [          31:0] cycle_q;
  logic  [          33:0] cycle3_q;
  logic                   negate_q;
  tag_t                   tag_q;

  // ===========================================================================
  // Remainder, two bits a cycle
  // ===========================================================================

  logic  [          33:0] shifted;
  logic  [          31:0] rem_next;

  assign shifted = {rem_q, diff_q[SDR_TIME_W-1-:2]};
  assign rem_next = sg_rem_step(shifted, cycle_q, cycle3_q);

  // ===========================================================================
  // Sequence
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= L_FREE;
      count_q <= '0;
    end else if (flush_i) begin
      state_q <= L_FREE;
    end else begin
      unique case (state_q)
        L_FREE: begin
          if (load_i) begin
            count_q <= '0;
            state_q <= L_RUN;
          end
        end
        L_RUN: begin
          count_q <= count_q + COUNT_W'(1);
          if (count_q == '0 && after_i) begin
            state_q <= L_DONE;
          end else if (count_q == COUNT_W'(STEPS - 1)) begin
            state_q <= L_FIX;
          end
        end
        L_FIX:   state_q <= L_DONE;
        L_DONE: begin
          if (take_i) begin
            state_q <= L_FREE;
          end
        end
        default: state_q <= L_FREE;
      endcase
    end
  end

  // ===========================================================================
  // Datapath
  // ===========================================================================

  always_ff @(posedge clk) begin
    unique case (state_q)
      L_FREE: begin
        if (load_i) begin
          diff_q   <= diff_i;
          negate_q <= 1'b0;
          rem_q    <= '0;
          cycle_q  <= cycle_i;
          cycle3_q <= cycle3_i;
          tag_q    <= tag_i;
        end
      end
      L_RUN: begin
        if (count_q == '0 && after_i) begin
          diff_q   <= ~diff_q;
          negate_q <= 1'b1;
        end else begin
          rem_q  <= rem_next;
          diff_q <= diff_q << 2;
        end
      end
      L_FIX: begin
        diff_q <= (rem_q == '0 || cycle_q == '0) ? '0 : SDR_TIME_W'(cycle_q - rem_q);
      end
      default: begin
      end
    endcase
  end

  assign free_o   = (state_q == L_FREE);
  assign done_o   = (state_q == L_DONE);
  assign gap_o    = diff_q;
  assign negate_o = negate_q;
  assign tag_o    = tag_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) load_i |-> free_o)
  else $error("sdr_psfp_glane: load of a busy lane");

  a_take_done :
  assert property (@(posedge clk) disable iff (!rst_n) take_i |-> done_o)
  else $error("sdr_psfp_glane: take with no result");

  a_rem_below_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == L_FIX) && (cycle_q != '0) |-> rem_q < cycle_q)
  else $error("sdr_psfp_glane: remainder not below the cycle time");

  a_cycle3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == L_RUN) |-> cycle3_q == 34'(cycle_q) * 34'd3)
  else $error("sdr_psfp_glane: 3C does not match the cycle time");
`endif

endmodule
