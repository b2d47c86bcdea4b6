// =============================================================================
// sdr_egress_pkg.sv : egress frame record and edit codes
// =============================================================================

package sdr_egress_pkg;

  import sdr_pkg::*;

  // ===========================================================================
  // Edit codes
  // ===========================================================================

  // Net byte shift of the frame behind the edited header. Positive codes
  // remove bytes (strip, pop), negative ones insert them (push).
  typedef enum logic [2:0] {
    EG_SHIFT_0  = 3'd0,
    EG_SHIFT_4  = 3'd1,
    EG_SHIFT_6  = 3'd2,
    EG_SHIFT_10 = 3'd3,
    EG_SHIFT_M2 = 3'd4,
    EG_SHIFT_M6 = 3'd5
  } eg_shift_e;

  localparam int unsigned EG_WORD_BYTES = SDR_MAC_DATA_W / 8;
  localparam int unsigned EG_WORDS = SDR_BEAT_BYTES / EG_WORD_BYTES;
  localparam int unsigned EG_WORD_W = $clog2(EG_WORDS);
  localparam int unsigned EG_PREFIX_BYTES = 6;

  // ===========================================================================
  // Frame record
  // ===========================================================================

  // One record per frame, kept beside the beat slots of its context. Output
  // word k is the 8 bytes at slot position 8k + shift, taken from a window
  // of the word before and the word read in that step, at byte offset
  // 2 x (offset + 1). An inserting frame starts before its first slot, so
  // the top six bytes of the window's first older word come from prefix.
  typedef struct packed {
    logic [1:0] offset;
    logic [EG_WORD_W-1:0] skip;
    logic insert;
    logic [EG_PREFIX_BYTES-1:0][7:0] prefix;
    logic [SDR_LEN_W-1:0] len_out;
    logic ts_req;
    logic [SDR_COOKIE_W-1:0] cookie;
  } eg_frame_t;

endpackage
