// =============================================================================
// sdr_tb_test_mcast_pool.svh : multicast to both sides at the pool limit
// =============================================================================

class sdr_tb_test_mcast_pool extends sdr_tb_test_mcast_threshold;

  localparam int FRAME_CELLS = (LENGTH + SDR_CELL_BYTES - 1) / SDR_CELL_BYTES;
  localparam int ADMITTED = 4;
  // cells that the spares held by receive contexts may move the count by
  localparam int MARGIN = 2;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // Cells in use while idle are the spares of the receive contexts and the
  // allocation cache. The limit lies MARGIN cells above what ADMITTED frames
  // use, so the next frame finds more cells in use than the limit at every
  // member, whichever side its class leaves on.
  virtual task body();
    bit [SDR_MAX_PORTS-1:0] members;
    bit [             47:0] group;
    bit [             31:0] free;
    int                     src;
    int                     index;
    int                     spare;

    env.learn_stations();
    src     = pick_port(TB_CPU);
    members = '0;
    for (int p = 0; p < TB_NMAC; p++) if (p != src) members[p] = 1'b1;
    do begin
      group = {8'h01, 8'h00, 8'h5E, 8'h12, 16'($urandom)};
      index = env.model.free_way(group, 12'd1);
    end while (index < 0);
    env.fdb_stage(
        index,
        '{valid: 1'b1, is_static: 1'b1, age: 2'd0, vid: 12'd1, mac: group, mask: members});
    for (int p = 0; p < TB_NMAC; p++) begin
      env.set_preempt_map(p, 8'h0F);
      env.tx[p].pmac = p % 2 == 0;
      env.rx[p].split_preemptable = 1'b1;
    end
    env.commit();
    env.wait_drain();

    for (int round = 0; round < 2; round++) begin
      env.read_reg(TB_REG_FREE_CELLS, free);
      spare = SDR_NUM_CELLS - int'(free[13:0]);
      env.model.used_base = spare;
      env.model.adm_exact = 1'b1;
      for (int p = 0; p < TB_NMAC; p++) if (members[p]) env.tx[p].blocked = 1'b1;
      env.set_pool_limit(spare + ADMITTED * FRAME_CELLS + MARGIN);
      spaced(src, group, ADMITTED + 3);
      for (int p = 0; p < TB_NMAC; p++) env.tx[p].blocked = 1'b0;
      env.wait_drain();
      env.model.adm_exact = 1'b0;
      env.set_pool_limit(SDR_NUM_CELLS);
      env.report.figure($sformatf("mcast_pool_spare_cells_round%0d", round), real'(spare));
    end
    env.model.used_base = 0;
  endtask

endclass
