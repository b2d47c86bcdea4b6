// =============================================================================
// sdr_tb_test_burst.svh : broadcast and multicast bursts of minimum frames
// =============================================================================

class sdr_tb_test_burst extends sdr_tb_test;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [47:0] groups[$];

    env.learn_stations();
    for (int i = 0; i < 2; i++) begin
      bit [47:0] mac = {8'h01, 8'h00, 8'h5E, 8'h7F, 16'($urandom)};
      groups.push_back(mac);
      env.fdb_stage(env.model.free_way(mac, 12'd1),
                    '{
                        valid: 1'b1,
                        is_static: 1'b1,
                        age: 2'd0,
                        vid: 12'd1,
                        mac: mac,
                        mask: SDR_MAX_PORTS'($urandom) | 11'h1
                    });
    end
    env.commit();

    // every port at full rate: broadcast, known groups and an unknown group
    for (int round = 0; round < 2; round++) begin
      for (int p = 0; p < TB_NPORTS; p++) begin
        for (int i = 0; i < 12; i++) begin
          bit [47:0] da;
          case ($urandom_range(
              2, 0
          ))
            0:       da = 48'hFFFF_FFFF_FFFF;
            1:       da = groups[$urandom_range(1, 0)];
            default: da = 48'h0100_5E00_0001;
          endcase
          env.send(env.make(p, da, 60, $urandom_range(7, 0)));
        end
      end
      env.wait_drain();
      env.check_idle_cells();
    end
  endtask

endclass
