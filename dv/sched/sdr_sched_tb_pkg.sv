// =============================================================================
// sdr_sched_tb_pkg.sv : records and timing rules of the scheduler testbench
// =============================================================================

package sdr_sched_tb_pkg;

  import sdr_pkg::*;

  // ===========================================================================
  // Timing constants
  // ===========================================================================

  localparam longint CLK_PS = 1739;
  localparam longint DISPATCH_NS = 128;
  localparam longint MARGIN_NS = 28;
  localparam longint NONBLOCK_BYTES = 124;
  localparam longint CBS_SLACK_CYCLES = 40;

  // shaper credit limits in microbits
  localparam longint CBS_CREDIT_MAX = (64'sd1 << 41) - 1;
  localparam longint CBS_CREDIT_MIN = -(64'sd1 << 41);

  // ===========================================================================
  // Records
  // ===========================================================================

  typedef struct {
    int unsigned id;
    int unsigned len;
    bit          vlan_tagged;
    bit          rtag_push;
    bit          rtag_pop;
  } sdr_sched_tb_frame_t;

  // one dispatched frame, from the dequeue to its last byte on the wire
  typedef struct {
    int unsigned id;
    int unsigned queue;
    int unsigned ctx;
    int unsigned cls;
    int unsigned len_e;
    int unsigned seq;
    longint      dispatch_ps;
    longint      present_ps;
    longint      read_ps;
    bit          started;
    bit          paused;
    longint      seg_start_ps;
    longint      end_ps;
    longint      remaining_ps;
    bit          pmac;
    longint      close_ns;
    longint      seg_close_ns;
    bit          done;
  } sdr_sched_tb_flight_t;

  // ===========================================================================
  // Length and time rules
  // ===========================================================================

  function automatic int unsigned edited_len(input sdr_sched_tb_frame_t frame, input bit strip);
    int len;
    len = int'(frame.len);
    if (strip && frame.vlan_tagged) len -= SDR_VLAN_TAG_BYTES;
    if (frame.rtag_pop) len -= SDR_RTAG_BYTES;
    if (frame.rtag_push) len += SDR_RTAG_BYTES;
    if (len < SDR_MIN_FRAME) len = SDR_MIN_FRAME;
    return len;
  endfunction

  function automatic longint tx_ns(input longint len_e, input longint ps_per_byte);
    return ((len_e + SDR_WIRE_OVERHEAD) * ps_per_byte + 999) / 1000;
  endfunction

  function automatic int unsigned rand_range(input int unsigned low, input int unsigned high);
    return low + ($urandom() % (high - low + 1));
  endfunction

endpackage
