// =============================================================================
// sdr_tb_test_cpu.svh : CPU port metadata in both directions
// =============================================================================

class sdr_tb_test_cpu extends sdr_tb_test;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  function sdr_tb_frame ptp_frame(int src, bit has_tag, bit rtag);
    sdr_tb_frame frame = new();
    frame.src_port = src;
    frame.fill(48'h011B_1900_0000, env.station[src], pick_length(60, 200), has_tag, 12'd1,
               3'($urandom), SDR_ETYPE_PTP, rtag, SDR_RTAG_ETYPE_DEFAULT, 16'($urandom));
    return frame;
  endfunction

  virtual task body();
    sdr_tb_frame        frame;
    bit          [47:0] pinned;
    int                 index;

    env.learn_stations();
    env.tx[TB_CPU].backpressure = 30;
    for (int p = 0; p < TB_NPORTS; p++) begin
      int latency = $urandom_range(500, 0);
      env.write_reg(env.port_reg(p, TB_PORT_LATENCY), 32'(latency));
      env.model.rx_latency[p] = latency;
    end

    // directed frames from the CPU, with masks beyond the build and the CPU bit
    for (int i = 0; i < 24; i++) begin
      frame           = env.make(TB_CPU, {8'h02, 40'($urandom)}, pick_length(60, 1518));
      frame.directed  = 1'b1;
      frame.cpu_mask  = i == 0 ? SDR_MAX_PORTS'(1) << TB_CPU : SDR_MAX_PORTS'($urandom);
      frame.cpu_class = $urandom_range(7, 0);
      frame.ts_req    = $urandom_range(1, 0);
      frame.cookie    = 16'($urandom);
      frame.ready_ps  = env.now_ps + longint'(i) * 1500 * TB_PERIOD_PS;
      env.send(frame);
    end
    env.wait_drain();

    // frames from the CPU through the table, and a PTP frame from the CPU
    for (int i = 0; i < 10; i++) env.send(env.make(TB_CPU, env.station[pick_port(TB_CPU)], 100));
    env.send(ptp_frame(TB_CPU, 1'b0, 1'b0));
    env.wait_drain();

    // to the CPU: PTP with and without tags, forwarded, flooded and static
    pinned = {8'h02, 8'h5A, 32'($urandom)};
    index  = env.model.free_way(pinned, 12'd1);
    env.fdb_stage(index,
                  '{
                      valid: 1'b1,
                      is_static: 1'b1,
                      age: 2'd0,
                      vid: 12'd1,
                      mac: pinned,
                      mask: SDR_MAX_PORTS'(1) << TB_CPU
                  });
    env.commit();
    for (int i = 0; i < 40; i++) begin
      int src = pick_port(TB_CPU);
      case (i % 5)
        0: frame = ptp_frame(src, $urandom_range(1, 0), $urandom_range(1, 0));
        1: frame = env.make(src, env.station[TB_CPU], pick_length(60, 1518), 0, 1'b1);
        2: frame = env.make(src, {8'h02, 8'h77, 32'($urandom)}, pick_length(60, 300));
        3: frame = env.make(src, pinned, pick_length(60, 1518));
        default: frame = env.make(src, 48'hFFFF_FFFF_FFFF, 64);
      endcase
      frame.ready_ps = env.now_ps + longint'(i) * 800 * TB_PERIOD_PS;
      env.send(frame);
    end
    env.wait_drain();
  endtask

endclass
