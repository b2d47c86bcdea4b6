// =============================================================================
// sdr_tb_test_preempt_threshold.svh : repeated preemption and a refused copy
// =============================================================================

class sdr_tb_test_preempt_threshold extends sdr_tb_test_sched;

  localparam int LONG_LENGTH = 1500;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // A flooded class 1 frame is preempted again and again by express frames
  // on one 10 GbE port, while another port refuses its copy at the class
  // threshold. The MAC merge cuts at random legal points.
  virtual task body();
    int          egress = TB_NMAC > 4 ? 8 : 0;
    int          refusing = TB_NMAC > 4 ? 0 : 1;
    int          long_source = TB_NMAC > 4 ? 1 : 2;
    int          express_sources[2];
    sdr_tb_frame long_frame;

    express_sources = '{peer(egress, 1), peer(egress, 2)};
    env.watchdog = 1_000_000;
    env.learn_stations();
    env.model.adm_exact = 1'b1;
    env.set_preempt_map(egress, 8'h0F);
    env.tx[egress].pmac          = 1'b1;
    env.tx[egress].add_frag_size = $urandom_range(3, 0);
    env.tx[egress].cut_delay_max = $urandom_range(40, 0);
    env.set_class_limit(refusing, 1, 8);
    env.commit();

    for (int round = 0; round < 4; round++) begin
      int earlier = env.tx[egress].preemptions;
      long_frame = env.make(long_source, {8'h02, 8'h99, 32'($urandom)}, LONG_LENGTH, 1, 1'b1);
      env.send(long_frame);
      foreach (express_sources[s]) begin
        offer_classes(express_sources[s], egress, 50, 25, 60, 160, 8'h40,
                      env.now_ps + longint'(LONG_LENGTH) * byte_ps(long_source) - 4_000_000);
      end
      env.wait_drain();
      env.report.figure($sformatf("preemptions_round%0d", round),
                        real'(env.tx[egress].preemptions - earlier));
    end
    env.report.figure("most_fragments", real'(env.tx[egress].max_fragments));
    if (env.tx[egress].max_fragments < 3) begin
      env.report.error($sformatf("the long frames were cut into at most %0d fragments",
                                 env.tx[egress].max_fragments));
    end
    env.set_class_limit(refusing, 1, SDR_NUM_CELLS);
  endtask

endclass
