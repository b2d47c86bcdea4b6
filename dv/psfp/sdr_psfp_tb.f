rtl/sdr_pkg.sv
rtl/sdr_psfp_gate_pkg.sv
rtl/sdr_fifo.sv
rtl/sdr_ram_sp.sv
rtl/sdr_ram_1r1w.sv
rtl/macros/sdr_fakeram.sv
rtl/sdr_stage_fifo.sv
rtl/sdr_table_mode.sv
rtl/sdr_psfp_mul.sv
rtl/sdr_psfp_mcolour.sv
rtl/sdr_psfp_meter.sv
rtl/sdr_psfp_galu.sv
rtl/sdr_psfp_gtime.sv
rtl/sdr_psfp_grec.sv
rtl/sdr_psfp_gphase.sv
rtl/sdr_psfp_glane.sv
rtl/sdr_psfp_gchange.sv
rtl/sdr_psfp_grealign.sv
rtl/sdr_psfp_gflags.sv
rtl/sdr_psfp_grefill.sv
rtl/sdr_psfp_gtake.sv
rtl/sdr_psfp_gstep.sv
rtl/sdr_psfp_gseq.sv
rtl/sdr_psfp_gengine.sv
rtl/sdr_psfp_gwalk.sv
rtl/sdr_psfp_ghost.sv
rtl/sdr_psfp_gate.sv
rtl/sdr_psfp.sv
dv/psfp/sdr_psfp_tb.sv
