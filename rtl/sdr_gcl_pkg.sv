// =============================================================================
// sdr_gcl_pkg.sv : port gate engine records
// =============================================================================

package sdr_gcl_pkg;

  import sdr_pkg::*;

  // ===========================================================================
  // Widths and codes
  // ===========================================================================

  localparam int unsigned GCL_IDX_W = 8;
  localparam int unsigned GCL_LEN_W = 9;
  localparam int unsigned GCL_ADDR_W = GCL_IDX_W + 1;
  localparam int unsigned GCL_DEPTH = 2 ** GCL_ADDR_W;
  // offsets within one cycle, signed so that times before the cycle start fit
  localparam int unsigned GCL_OFF_W = 35;

  localparam logic [1:0] GCL_OP_SET = 2'd0;
  localparam logic [1:0] GCL_OP_HOLD = 2'd1;

  localparam int unsigned GCL_MIN_INTERVAL = 32;
  localparam int unsigned GCL_MIN_CYCLE = 1000;
  localparam int unsigned GCL_MAX_ADVANCE = 5000;
  // hold events that the hold walker may queue ahead of their time
  localparam int unsigned GCL_HOLD_QUEUE = 192;

  // ===========================================================================
  // Records
  // ===========================================================================

  // one list entry as stored in the list RAM, op 0 set, 1 set-and-hold,
  // 2 set-and-release
  typedef struct packed {
    logic [1:0] op;
    logic [SDR_NUM_CLASSES-1:0] gates;
    logic [31:0] interval;
  } gcl_entry_t;

  // admin or oper parameters of one port
  typedef struct packed {
    logic enable;
    logic [SDR_NUM_CLASSES-1:0] gates;
    logic [GCL_LEN_W-1:0] len;
    logic [31:0] cycle;
    logic [31:0] ext;
    logic [SDR_NS_W-1:0] base_ns;
    logic [SDR_SEC_W-1:0] base_sec;
    logic [31:0] hold_adv;
    logic [31:0] release_adv;
  } gcl_params_t;

  localparam gcl_params_t GCL_PARAMS_RESET = '{
      enable: 1'b0,
      gates: '1,
      len: '0,
      cycle: '0,
      ext: '0,
      base_ns: '0,
      base_sec: '0,
      hold_adv: '0,
      release_adv: '0
  };

  // Place of a walker: entry idx of the list in RAM bank bank starts at
  // cycle start + off. wrap marks an entry 0 reached at a cycle end, and
  // takeover the first entry of a new list at the change time.
  typedef struct packed {
    logic bank;
    logic [GCL_IDX_W-1:0] idx;
    logic [SDR_TIME_W-1:0] start;
    logic [GCL_OFF_W-1:0] off;
    logic wrap;
    logic takeover;
  } gcl_pos_t;

  // entry start met by a walker
  typedef struct packed {
    logic [SDR_TIME_W-1:0] at;
    logic [SDR_NUM_CLASSES-1:0] gates;
    logic [1:0] op;
    gcl_pos_t pos;
  } gcl_event_t;

  // hold or release event waiting for its time, the start of its entry less
  // the advance
  typedef struct packed {
    logic [SDR_TIME_W-1:0] due;
    logic set;
    gcl_pos_t pos;
  } gcl_hold_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // a 64-bit difference given as high and low words, clipped to GCL_OFF_W
  // bits signed, for two times less than 2^63 ns apart
  function automatic logic [GCL_OFF_W-1:0] gcl_clip(input logic [31:0] high,
                                                    input logic [31:0] low);
    logic [63:0] value;
    value = {high, low};
    if (value[63] && !(&value[62:GCL_OFF_W-1])) begin
      return {1'b1, {(GCL_OFF_W - 1) {1'b0}}};
    end else if (!value[63] && (|value[62:GCL_OFF_W-1])) begin
      return {1'b0, {(GCL_OFF_W - 1) {1'b1}}};
    end
    return value[GCL_OFF_W-1:0];
  endfunction

  // The exact difference of two schedule times, as a signed high part of 34
  // bits and the low word, clipped to GCL_OFF_W bits signed. Schedule times
  // are unsigned, so the sign comes from the borrow of the subtraction and
  // not from bit 63, which a time 2^63 ns or more ahead would set.
  function automatic logic [GCL_OFF_W-1:0] gcl_clip_diff(input logic [33:0] high,
                                                         input logic [31:0] low);
    if (high[33] && !(&high[32:GCL_OFF_W-33])) begin
      return {1'b1, {(GCL_OFF_W - 1) {1'b0}}};
    end else if (!high[33] && (|high[32:GCL_OFF_W-33])) begin
      return {1'b0, {(GCL_OFF_W - 1) {1'b1}}};
    end
    return {high[GCL_OFF_W-33:0], low};
  endfunction

  // high part of a - b for gcl_clip_diff, from the high words and the
  // borrow of the low words
  function automatic logic [33:0] gcl_high_diff(input logic [31:0] a, input logic [31:0] b,
                                                input logic borrow);
    logic [32:0] diff;
    diff = {1'b0, a} - {1'b0, b} - 33'(borrow);
    return {diff[32], diff};
  endfunction

  function automatic logic gcl_le(input logic [GCL_OFF_W-1:0] a, input logic [GCL_OFF_W-1:0] b);
    return $signed(a) <= $signed(b);
  endfunction

endpackage
