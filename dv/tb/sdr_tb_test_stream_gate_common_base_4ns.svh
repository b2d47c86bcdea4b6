// =============================================================================
// sdr_tb_test_stream_gate_common_base_4ns.svh : one base at 4 ns per cycle
// =============================================================================

// At 4 ns per cycle the 2,048 cycles of a record refresh take 8.2 us, still
// inside one 10,000 ns interval, while a slower refresh no longer is.
class sdr_tb_test_stream_gate_common_base_4ns extends sdr_tb_test_stream_gate_common_base;

  function new(sdr_tb_env env);
    super.new(env);
    whole_incr_ns = 4;
  endfunction

endclass
