// =============================================================================
// sdr_tb_release_log.svh : release waits seen by the release probe
// =============================================================================

class sdr_tb_release_log;

  static bit     bound;
  static longint last_read[SDR_NUM_CELLS];
  static longint worst;
  static longint worst_cycle;
  static longint count;

  static function void attach();
    bound = 1'b1;
    reset();
  endfunction

  static function void reset();
    foreach (last_read[i]) last_read[i] = -1;
  endfunction

  // the last beat of a copy whose frame starts at head has been read
  static function void read_done(int head, longint cycle);
    last_read[head] = cycle;
  endfunction

  // the cells of the frame at head joined the free list
  static function void released(int head, longint cycle);
    if (last_read[head] < 0) return;
    count++;
    if (cycle - last_read[head] > worst) begin
      worst       = cycle - last_read[head];
      worst_cycle = cycle;
    end
    last_read[head] = -1;
  endfunction

  // worst wait since the last call, and start a new window
  static function longint take_worst();
    longint result = worst;
    worst = 0;
    count = 0;
    return result;
  endfunction

endclass
