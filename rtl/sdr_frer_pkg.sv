// =============================================================================
// sdr_frer_pkg.sv : FRER table words and field widths
// =============================================================================

package sdr_frer_pkg;

  import sdr_pkg::*;

  localparam int unsigned FRER_FUNC_W = 8;
  localparam int unsigned FRER_HIST_MAX = 32;
  localparam int unsigned FRER_HIST_W = 6;
  localparam int unsigned FRER_PATHS_W = 4;
  localparam int unsigned FRER_TIMEOUT_W = 24;
  localparam int unsigned FRER_TIMEOUT_NS_W = 34;
  localparam int unsigned FRER_COUNT_W = 32;
  localparam int unsigned FRER_MS_W = 17;
  localparam int unsigned FRER_REFS_W = 11;
  localparam int unsigned FRER_LOST_W = 6;

  // FRER map entry, one per stream handle
  typedef struct packed {
    logic gen_en;
    logic [FRER_FUNC_W-1:0] gen;
    logic pop;
    logic ind_en;
    logic [FRER_FUNC_W-1:0] ind;
    logic rcvy_en;
    logic [FRER_FUNC_W-1:0] rcvy;
    logic split_en;
    logic [SDR_MAX_PORTS-1:0] split_mask;
  } frer_map_t;

  // Recovery function: parameters as written and the state that frames
  // change. Bits of seen at HISTORY and above are kept set.
  typedef struct packed {
    logic valid;
    logic match;
    logic latent_en;
    logic [FRER_HIST_W-1:0] history;
    logic [FRER_PATHS_W-1:0] paths;
    logic [FRER_TIMEOUT_W-1:0] reset_timeout;
    logic [15:0] latent_diff;
    logic [15:0] latent_period;
    logic [SDR_SEQ_W-1:0] recov_seq;
    logic take_any;
    logic [FRER_HIST_MAX-1:0] seen;
    logic [SDR_TIME_W-1:0] last_pass;
    logic [FRER_COUNT_W-1:0] passed;
    logic [FRER_COUNT_W-1:0] discarded;
  } frer_func_t;

  // latent test baselines and the millisecond of the next test, owned by
  // the scan
  typedef struct packed {
    logic [FRER_COUNT_W-1:0] passed_base;
    logic [FRER_COUNT_W-1:0] discarded_base;
    logic [FRER_MS_W-1:0] due;
  } frer_scan_t;

  // positions at and above the history length
  function automatic logic [FRER_HIST_MAX-1:0] frer_above(input logic [FRER_HIST_W-1:0] history);
    return (history >= FRER_HIST_W'(FRER_HIST_MAX)) ? '0 : ('1 << history);
  endfunction

  // RESET_TIMEOUT in ns: x 1000 = x 1024 - x 32 + x 8
  function automatic logic [FRER_TIMEOUT_NS_W-1:0] frer_timeout_ns(
      input logic [FRER_TIMEOUT_W-1:0] timeout_us);
    logic [FRER_TIMEOUT_NS_W-1:0] t;
    t = FRER_TIMEOUT_NS_W'(timeout_us);
    return (t << 10) - (t << 5) + (t << 3);
  endfunction

endpackage
