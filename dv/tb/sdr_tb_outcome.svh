// =============================================================================
// sdr_tb_outcome.svh : one allowed forwarding outcome of a frame
// =============================================================================

class sdr_tb_outcome;

  bit          [SDR_MAX_PORTS-1:0] dest;
  bit          [SDR_MAX_PORTS-1:0] deliver;
  int                              cls;
  sdr_reason_e                     reason;
  sdr_drop_e                       drop;
  sdr_drop_e                       refused [SDR_MAX_PORTS];
  bit                              handle_valid;
  bit          [ SDR_HANDLE_W-1:0] handle;
  bit                              rtag_push;
  bit                              rtag_pop;
  bit                              rtag_rewrite;
  bit          [             15:0] seq;
  bit                              split;

  function sdr_tb_outcome copy();
    sdr_tb_outcome other = new();
    other.dest         = dest;
    other.deliver      = deliver;
    other.cls          = cls;
    other.reason       = reason;
    other.drop         = drop;
    other.refused      = refused;
    other.handle_valid = handle_valid;
    other.handle       = handle;
    other.rtag_push    = rtag_push;
    other.rtag_pop     = rtag_pop;
    other.rtag_rewrite = rtag_rewrite;
    other.seq          = seq;
    other.split        = split;
    return other;
  endfunction

  function bit same(sdr_tb_outcome other);
    if (dest != other.dest || deliver != other.deliver || cls != other.cls) return 1'b0;
    if (reason != other.reason || drop != other.drop) return 1'b0;
    if (handle_valid != other.handle_valid || handle != other.handle) return 1'b0;
    if ({rtag_push, rtag_pop, rtag_rewrite, seq} !=
        {other.rtag_push, other.rtag_pop, other.rtag_rewrite, other.seq}) begin
      return 1'b0;
    end
    for (int p = 0; p < SDR_MAX_PORTS; p++) begin
      if (refused[p] != other.refused[p]) return 1'b0;
    end
    return 1'b1;
  endfunction

endclass
