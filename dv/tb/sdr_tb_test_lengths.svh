// =============================================================================
// sdr_tb_test_lengths.svh : every client length with ingress drops mixed in
// =============================================================================

class sdr_tb_test_lengths extends sdr_tb_test;

  localparam int LIMITED_CELLS = 20;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int          lengths [        $];
    int          share   [TB_NPORTS];
    int          limited;
    int          weight;
    int          port;
    sdr_tb_frame frame;

    env.watchdog = 600_000;
    env.set_max_frame_len(2048);
    env.learn_stations();
    limited = peer(TB_CPU);
    env.set_ingress_limit(limited, LIMITED_CELLS);

    // Lengths up to 131 go to every port. Longer ones are dealt out in
    // proportion to line rate, so that every port finishes at about the
    // same time.
    for (int p = 0; p < TB_NPORTS; p++) begin
      for (int length = 60; length < 132; length++) lengths.push_back(length);
      lengths.shuffle();
      foreach (lengths[i]) send_one(p, lengths[i]);
      lengths.delete();
    end
    for (int length = 132; length <= SDR_MAX_FRAME; length++) lengths.push_back(length);
    lengths.shuffle();
    port   = 0;
    weight = 0;
    foreach (lengths[i]) begin
      send_one(port, lengths[i]);
      weight++;
      if (weight >= (TB_CFG.port_10g[port] ? 10 : 1)) begin
        weight = 0;
        port   = (port + 1) % TB_NPORTS;
      end
    end

    // every ingress drop reason on every port
    for (int p = 0; p < TB_NPORTS; p++) begin
      frame = env.make(p, env.station[peer(p)], pick_length(60, 2048));
      frame.mac_err = 1'b1;
      env.send(frame);
      env.send(env.make(p, env.station[peer(p)], $urandom_range(59, 1)));
      env.send(env.make(p, env.station[peer(p)], $urandom_range(2100, 2049)));
      frame = env.make(p, env.station[peer(p)], pick_length(200, 1500));
      frame.abort_beats = $urandom_range(frame.beats() - 1, 1);
      env.send(frame);
      env.send(env.make(p, env.station[peer(p)], 60));
    end
    env.wait_drain();
  endtask

  function void send_one(int port, int length);
    env.send(env.make(
             port, env.station[peer(port)], length, $urandom_range(7, 0), $urandom_range(1, 0)));
  endfunction

endclass
