// =============================================================================
// sdr_psfp_gate_pkg.sv : stream gate state and record types
// =============================================================================

package sdr_psfp_gate_pkg;

  import sdr_pkg::*;

  localparam int unsigned SG_ENTRY_W = 6;
  localparam int unsigned SG_LEN_W = 7;
  localparam int unsigned SG_MIN_INTERVAL = 10_000;
  localparam int unsigned SG_NS_PER_SEC = 1_000_000_000;

  // walk lanes, each with the gates whose index ends in its own number
  localparam int unsigned SG_LANES = 8;
  localparam int unsigned SG_LANE_W = $clog2(SG_LANES);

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

  // List position at t_after of the record, and the n_ copy at t_next, from
  // which a change time that comes late recomputes the next interval. fresh
  // marks a position in the list that takes over, and tc_at places the
  // change time in the record (2 at t_after, 1 at t_next).
  typedef struct packed {
    logic still;
    logic fresh;
    logic [1:0] tc_at;
    logic [SG_ENTRY_W-1:0] entry;
    logic [SDR_TIME_W-1:0] cycle_end;
    logic n_still;
    logic n_fresh;
    logic [SG_ENTRY_W-1:0] n_entry;
    logic [SDR_TIME_W-1:0] n_cycle_end;
  } front_t;

  localparam front_t FRONT_STILL = '{
      still: 1'b1,
      fresh: 1'b0,
      tc_at: '0,
      entry: '0,
      cycle_end: '1,
      n_still: 1'b1,
      n_fresh: 1'b0,
      n_entry: '0,
      n_cycle_end: '1
  };

  // states of the stream gate walk
  typedef enum logic [5:0] {
    W_IDLE,
    W_ALU,
    W_V_READ,
    W_V_CAP,
    W_V_CMP,
    W_A_PARAM,
    W_A_ENTRY,
    W_A_CALC,
    W_A_CAND,
    W_A_CUT,
    W_A_EXT,
    W_A_FRONT,
    W_A_NEWP,
    W_A_NEWC,
    W_A_NEWF,
    W_A_WRITE,
    W_T_READ,
    W_T_AP,
    W_T_APRD,
    W_T_CAP,
    W_T_NXT,
    W_T_OPRD,
    W_T_OPCAP,
    W_T_EXT,
    W_T_STILL,
    W_T_FR,
    W_T_WRITE,
    W_R_BEGIN,
    W_R_WALK,
    W_R_T0,
    W_R_T1,
    W_R_T2,
    W_R_PACK,
    W_R_WRITE
  } walk_e;

  // a realignment job from the phase unit to the walk
  typedef struct packed {
    logic stepped;
    logic still;
    gstate_t state;
    logic [SG_LEN_W-1:0] len;
    logic [31:0] cycle;
    logic [31:0] phase;
    logic [SDR_TIME_W-1:0] ref_time;
    logic [SDR_TIME_W-1:0] cycle_end;
    logic [SDR_TIME_W-1:0] next_end;
  } job_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic gstate_t ctrl_state(input gparam_t p);
    return '{entry: '0, open: p.open, ipv_valid: p.ipv_valid, ipv: p.ipv};
  endfunction

  function automatic gstate_t entry_state(input gentry_t e, input logic [SG_ENTRY_W-1:0] index);
    return '{entry: index, open: e.open, ipv_valid: e.ipv_valid, ipv: e.ipv};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Change time arithmetic
  // ===========================================================================

  // B = sec x 10^9 + ns is a sum of shifted copies of sec and ns, one per one
  // bit of 10^9, lowest first.
  localparam logic [SDR_NS_W-1:0] SG_NS_PER_SEC_BITS = SDR_NS_W'(SG_NS_PER_SEC);
  localparam int unsigned SG_SEC_TERMS = $countones(SG_NS_PER_SEC_BITS);
  localparam int unsigned SG_TERMS = SG_SEC_TERMS + 1;

  typedef int unsigned sg_shift_list_t[SG_SEC_TERMS];

  function automatic sg_shift_list_t sg_sec_shifts();
    sg_shift_list_t list;
    int unsigned n;
    n = 0;
    for (int b = 0; b < int'(SDR_NS_W); b++) begin
      if (SG_NS_PER_SEC_BITS[b]) begin
        list[n] = b;
        n++;
      end
    end
    return list;
  endfunction

  localparam sg_shift_list_t SG_SHIFTS = sg_sec_shifts();

  // R - B is R plus the inverse of every term plus one per term, so no carry
  // runs until the final add.
  function automatic logic [SDR_TIME_W-1:0] sg_term(
      input int unsigned index, input logic [SDR_SEC_W-1:0] sec, input logic [SDR_NS_W-1:0] ns);
    logic [SDR_TIME_W-1:0] value;
    value = '0;
    for (int k = 0; k < int'(SG_SEC_TERMS); k++) begin
      if (index == k) begin
        value = SDR_TIME_W'(sec) << SG_SHIFTS[k];
      end
    end
    if (index == SG_SEC_TERMS) begin
      value = SDR_TIME_W'(ns);
    end
    if (index < SG_TERMS) begin
      value = ~value;
    end
    return value;
  endfunction

  // One radix-4 step of the remainder modulo C, with 3 x C precomputed. A
  // difference that is taken is below C, so its bits 33 and 32 are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] sg_rem_step(input logic [33:0] shifted, input logic [31:0] cycle,
                                              input logic [33:0] cycle3);
    logic [34:0] less1;
    logic [34:0] less2;
    logic [34:0] less3;
    less1 = {1'b0, shifted} - {3'b000, cycle};
    less2 = {1'b0, shifted} - {2'b00, cycle, 1'b0};
    less3 = {1'b0, shifted} - {1'b0, cycle3};
    if (!less3[34]) begin
      return less3[31:0];
    end else if (!less2[34]) begin
      return less2[31:0];
    end else if (!less1[34]) begin
      return less1[31:0];
    end
    return shifted[31:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
