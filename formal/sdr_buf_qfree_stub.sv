// =============================================================================
// sdr_buf_qfree_stub.sv : free-entry cache left open for the queue proof
// =============================================================================

// Every output is left undriven and becomes a free input of the proof. The
// queue harness constrains them by what the sdr_buf_qfree proof shows.
module sdr_buf_qfree
  import sdr_pkg::*;
#(
    parameter int unsigned CACHE_DEPTH = 8,
    parameter int unsigned RET_DEPTH = 4,
    localparam int unsigned QE_W = SDR_QENTRY_W,
    localparam int unsigned CNT_W = SDR_QENTRY_W + 1
) (
    input  logic             clk,
    input  logic             rst_n,
    output logic             ent_valid_o,
    output logic [ QE_W-1:0] ent_o,
    input  logic             ent_take_i,
    input  logic             enq_busy_i,
    input  logic             ret_valid_i,
    input  logic [ QE_W-1:0] ret_i,
    output logic             ret_room_o,
    input  logic             slot_i,
    output logic             ram_req_o,
    output logic             ram_we_o,
    output logic [ QE_W-1:0] ram_addr_o,
    output logic [ QE_W-1:0] ram_wdata_o,
    input  logic [ QE_W-1:0] ram_rdata_i,
    output logic [CNT_W-1:0] free_count_o
);
endmodule
