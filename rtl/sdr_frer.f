rtl/sdr_pkg.sv
rtl/sdr_frer_pkg.sv
rtl/sdr_fifo.sv
rtl/sdr_ram_sp.sv
rtl/sdr_ram_1r1w.sv
rtl/macros/sdr_fakeram.sv
rtl/sdr_stage_fifo.sv
rtl/sdr_table_mode.sv
rtl/sdr_frer_lane.sv
rtl/sdr_frer_state.sv
rtl/sdr_frer_scan.sv
rtl/sdr_frer_stat.sv
rtl/sdr_frer_commit.sv
rtl/sdr_frer_host.sv
rtl/sdr_frer_gen.sv
rtl/sdr_frer_out.sv
rtl/sdr_frer.sv
