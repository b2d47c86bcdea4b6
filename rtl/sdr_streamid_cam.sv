// =============================================================================
// sdr_streamid_cam.sv : stream identification overflow CAM
// =============================================================================

module sdr_streamid_cam
  import sdr_pkg::*;
#(
    parameter int unsigned ENTRIES = 32,
    parameter type entry_t = sdr_sid_entry_t,
    localparam int unsigned INDEX_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // compare both keys of a descriptor, result held until the next load
    input  logic                      cmp_load_i,
    input  logic   [   SDR_VID_W-1:0] vid_i,
    input  logic   [   SDR_MAC_W-1:0] da_i,
    input  logic   [   SDR_MAC_W-1:0] sa_i,
    // encode the held DA (0) or SA (1) result
    input  logic                      enc_sa_i,
    output logic                      found_o,
    output logic   [SDR_HANDLE_W-1:0] handle_o,
    // commit writes and host reads
    input  logic                      wr_valid_i,
    input  logic   [     INDEX_W-1:0] wr_index_i,
    input  entry_t                    wr_entry_i,
    input  logic   [     INDEX_W-1:0] rd_index_i,
    output entry_t                    rd_entry_o
);

  // ===========================================================================
  // Entries
  // ===========================================================================

  // The whole entry is reset, so a host read after reset finds it empty.
  entry_t [ENTRIES-1:0] entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else if (wr_valid_i) begin
      entry_q[wr_index_i] <= wr_entry_i;
    end
  end

  assign rd_entry_o = entry_q[rd_index_i];

  // ===========================================================================
  // Compare
  // ===========================================================================

  logic [ENTRIES-1:0] da_hit_q;
  logic [ENTRIES-1:0] sa_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      da_hit_q <= '0;
      sa_hit_q <= '0;
    end else if (cmp_load_i) begin
      for (int i = 0; i < ENTRIES; i++) begin
        da_hit_q[i] <= entry_q[i].valid && !entry_q[i].source && (entry_q[i].vid == vid_i) &&
            (entry_q[i].mac == da_i);
        sa_hit_q[i] <= entry_q[i].valid && entry_q[i].source && (entry_q[i].vid == vid_i) &&
            (entry_q[i].mac == sa_i);
      end
    end
  end

  // ===========================================================================
  // Priority encode
  // ===========================================================================

  // Each entry tests the hits below it with its own reduction, so the
  // lowest-index choice is a log-depth tree rather than a ripple chain.
  logic [ENTRIES-1:0] hit;
  logic [ENTRIES-1:0] first;
  logic [ENTRIES-1:0] below;

  assign hit = enc_sa_i ? sa_hit_q : da_hit_q;

  always_comb begin
    handle_o = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      below    = (ENTRIES'(1) << i) - ENTRIES'(1);
      first[i] = hit[i] && !(|(hit & below));
      handle_o = handle_o | ({SDR_HANDLE_W{first[i]}} & entry_q[i].handle);
    end
  end

  assign found_o = |hit;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_first_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(first) && (found_o == |first))
  else $error("sdr_streamid_cam: priority encode not one-hot");

  a_no_write_in_compare :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_valid_i && cmp_load_i))
  else $error("sdr_streamid_cam: write and compare in one cycle");

  a_known_ctl :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cmp_load_i, wr_valid_i, enc_sa_i}
  ))
  else $error("sdr_streamid_cam: unknown control");
`endif

endmodule
