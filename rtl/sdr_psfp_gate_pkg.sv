// =============================================================================
// sdr_psfp_gate_pkg.sv : stream gate state and record types
// =============================================================================

package sdr_psfp_gate_pkg;

  import sdr_pkg::*;

  localparam int unsigned SG_ENTRY_W = 6;
  localparam int unsigned SG_LEN_W = 7;
  localparam int unsigned SG_MIN_INTERVAL = 10_000;
  localparam int unsigned SG_NS_PER_SEC = 1_000_000_000;

  // gate state of one interval, with the list entry that gives it
  typedef struct packed {
    logic [SG_ENTRY_W-1:0] entry;
    logic open;
    logic ipv_valid;
    logic [SDR_CLASS_W-1:0] ipv;
  } gstate_t;

  // OPER_CTRL at reset: disabled and open
  localparam gstate_t GSTATE_RESET = '{entry: '0, open: 1'b1, ipv_valid: 1'b0, ipv: '0};

  // admin and oper parameters of one gate
  typedef struct packed {
    logic enable;
    logic open;
    logic ipv_valid;
    logic [SDR_CLASS_W-1:0] ipv;
    logic [SG_LEN_W-1:0] len;
    logic [31:0] cycle;
    logic [31:0] ext;
    logic [SDR_NS_W-1:0] base_ns;
    logic [SDR_SEC_W-1:0] base_sec;
  } gparam_t;

  // OPER_CTRL and ADMIN_CTRL reset to 0x2
  localparam gparam_t GPARAM_RESET = '{
      enable: 1'b0,
      open: 1'b1,
      ipv_valid: 1'b0,
      ipv: '0,
      len: '0,
      cycle: '0,
      ext: '0,
      base_ns: '0,
      base_sec: '0
  };

  typedef struct packed {
    logic open;
    logic ipv_valid;
    logic [SDR_CLASS_W-1:0] ipv;
    logic [31:0] interval;
  } gentry_t;

  // s_prev holds from t_prev, s_cur from t_cur and s_next from t_next until
  // t_after
  typedef struct packed {
    logic stale;
    logic [SDR_TIME_W-1:0] t_prev;
    logic [SDR_TIME_W-1:0] t_cur;
    logic [SDR_TIME_W-1:0] t_next;
    logic [SDR_TIME_W-1:0] t_after;
    gstate_t s_prev;
    gstate_t s_cur;
    gstate_t s_next;
  } grec_t;

  // a record that holds one state for all time
  function automatic grec_t grec_still(input gstate_t state);
    return
    '{
        stale: 1'b0,
        t_prev: '0,
        t_cur: '0,
        t_next: '1,
        t_after: '1,
        s_prev: state,
        s_cur: state,
        s_next: state
    }
    ;
  endfunction

endpackage
