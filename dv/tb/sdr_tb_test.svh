// =============================================================================
// sdr_tb_test.svh : base of every top-level test
// =============================================================================

class sdr_tb_test;

  sdr_tb_env env;

  function new(sdr_tb_env env);
    this.env = env;
  endfunction

  virtual task body();
  endtask

  task run();
    env.start();
    env.reset_all();
    body();
    env.finish();
  endtask

  // ===========================================================================
  // Helpers shared by tests
  // ===========================================================================

  function int pick_port(int except = -1);
    int port;
    do port = $urandom_range(TB_NPORTS - 1, 0); while (port == except);
    return port;
  endfunction

  // the next port of the same speed, so a permutation never oversubscribes
  function int peer(int port, int step = 1);
    int group [$];
    int index;
    for (int p = 0; p < TB_NPORTS; p++) begin
      if (TB_CFG.port_10g[p] == TB_CFG.port_10g[port]) group.push_back(p);
    end
    foreach (group[i]) if (group[i] == port) index = i;
    return group[(index+step)%group.size()];
  endfunction

  function longint byte_ps(int port);
    return TB_CFG.port_10g[port] ? 800 : 8000;
  endfunction

  // frames from src to the station of dst at a share of the line rate
  function void offer(int src, int dst, int count, int load_percent, int low = 60, int high = 1518,
                      bit preemptable_low = 1'b0);
    longint at = env.now_ps;
    for (int i = 0; i < count; i++) begin
      int length = pick_length(low, high);
      int pcp = $urandom_range(7, 0);
      sdr_tb_frame frame = env.make(
          src, env.station[dst], length, pcp, 1'b1, 12'd1, preemptable_low && pcp < 4
      );
      frame.ready_ps = at;
      at += longint'(length + SDR_WIRE_OVERHEAD) * byte_ps(src) * 100 / load_percent;
      env.send(frame);
    end
  endfunction

  function int pick_length(int low = 60, int high = 1518);
    case ($urandom_range(
        3, 0
    ))
      0:       return low;
      1:       return high;
      default: return $urandom_range(high, low);
    endcase
  endfunction

endclass
