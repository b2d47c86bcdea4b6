// =============================================================================
// sdr_tb_test_gate_rest.svh : steps shared by the parked rest tests
// =============================================================================

class sdr_tb_test_gate_rest extends sdr_tb_test_sched;

  localparam int LEAD_BYTES = 256;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // ===========================================================================
  // Setup
  // ===========================================================================

  // The MAC merge model takes beats while fewer than 256 bytes wait for its
  // wire and cuts at the earliest legal byte, also after the last beat.
  task setup_port(int port, sdr_tb_gate_list list, bit [7:0] preempt_map);
    write_bank(port, list);
    set_tx_latency(port, 0);
    env.set_preempt_map(port, preempt_map);
    env.tx[port].pmac            = 1'b1;
    env.tx[port].wire_lead_bytes = LEAD_BYTES;
  endtask

  // one frame whose last byte reaches its source port at a schedule time
  function sdr_tb_frame arrive(int src, int dst, int length, int cls, bit preemptable,
                               longint at_ns);
    sdr_tb_frame frame = env.make(src, env.station[dst], length, cls, 1'b1, 12'd1, preemptable);
    frame.ready_ps = env.now_ps + (at_ns - now_sched()) * 1000 -
        longint'(length + 20) * byte_ps(src);
    env.send(frame);
    return frame;
  endfunction

  task wait_sched(longint at_ns);
    while (now_sched() < at_ns) env.wait_cycles(16);
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Every fragment is judged by the gate model. A run in which no rest
  // fragment was judged, or a port parked no rest of the class under test,
  // did not reach its case and fails.
  function void finish_rest_checks(int cls);
    int parked = 0;
    finish_gate_checks();
    report_express_wait();
    for (int p = 0; p < TB_NMAC; p++) begin
      if (!TB_CFG.port_10g[p]) continue;
      parked += env.tx[p].parked_class[cls];
      env.report.figure($sformatf("parked_rests_port%0d", p), real'(env.tx[p].parked_rests));
      env.report.figure($sformatf("park_cycles_port%0d", p), real'(env.tx[p].park_cycles_max));
      if (env.tx[p].parked_class[cls] == 0) begin
        env.report.error($sformatf("port %0d: no rest of a class %0d frame was parked", p, cls));
      end
    end
    env.report.figure("gate_fragments_checked", real'(env.gm.fragments_checked));
    env.report.figure("gate_rest_fragments_checked", real'(env.gm.rest_fragments_checked));
    env.report.figure("parked_rests_class", real'(parked));
    if (env.gm.rest_fragments_checked == 0) begin
      env.report.error("no fragment of a preempted frame was judged against its gate");
    end
  endfunction

  // the wire spans of the frames of some classes, by phase in the cycle
  function void show_frames(bit [7:0] classes, longint cycle_ns);
    for (int p = 0; p < TB_NMAC; p++) begin
      foreach (env.gm.sent_class[p][k]) begin
        longint start = env.gm.sched_of_cycle(env.gm.sent_wire_start[p][k]);
        longint stop = env.gm.sched_of_cycle(env.gm.sent_end[p][k]);
        longint arrival = env.gm.sched_of_cycle(env.gm.sent_arrival[p][k]);
        longint present = env.gm.sched_of_cycle(env.gm.sent_present[p][k]);
        longint base = (start / cycle_ns) * cycle_ns;
        if (!classes[env.gm.sent_class[p][k]]) continue;
        $display(
            "NOTE port %0d class %0d %s %0d bytes: cycle at %0d ns, arrival %0d, first beat %0d, wire %0d to %0d ns into it",
            p, env.gm.sent_class[p][k], env.gm.sent_pre[p][k] ? "preemptable" : "express",
            env.gm.sent_length[p][k], base, arrival - base, present - base, start - base,
            stop - base);
      end
    end
  endfunction

endclass
