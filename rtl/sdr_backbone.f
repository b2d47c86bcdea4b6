rtl/sdr_pkg.sv
rtl/sdr_gcl_pkg.sv
rtl/sdr_psfp_gate_pkg.sv
rtl/sdr_frer_pkg.sv
rtl/sdr_fifo.sv
rtl/sdr_fifo_ram.sv
rtl/sdr_rr_arb.sv
rtl/sdr_ram_sp.sv
rtl/sdr_ram_1r1w.sv
rtl/sdr_stage_fifo.sv
rtl/sdr_rst_sync.sv
rtl/sdr_rst_ctrl.sv
rtl/macros/sdr_fakeram.sv
rtl/sdr_ing_arb.sv
rtl/sdr_ing_descq.sv
rtl/sdr_ing_bank.sv
rtl/sdr_ing_frame.sv
rtl/sdr_ing_ctx.sv
rtl/sdr_ing_merge.sv
rtl/sdr_ingress.sv
rtl/sdr_table_mode.sv
rtl/sdr_fdb_pipe.sv
rtl/sdr_fdb.sv
rtl/sdr_streamid_cam.sv
rtl/sdr_streamid.sv
rtl/sdr_gate_cc.sv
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
rtl/sdr_frer_lane.sv
rtl/sdr_frer_state.sv
rtl/sdr_frer_scan.sv
rtl/sdr_frer_stat.sv
rtl/sdr_frer_commit.sv
rtl/sdr_frer_host.sv
rtl/sdr_frer_gen.sv
rtl/sdr_frer_out.sv
rtl/sdr_frer.sv
rtl/sdr_join.sv
rtl/sdr_buf_adm.sv
rtl/sdr_buf_queue.sv
rtl/sdr_buf_ref.sv
rtl/sdr_buf_qfree.sv
rtl/sdr_buf_qm.sv
rtl/sdr_buf_port.sv
rtl/sdr_buf_alloc.sv
rtl/sdr_buf_rd.sv
rtl/sdr_buf.sv
rtl/sdr_sched_cbs.sv
rtl/sdr_sched_guard.sv
rtl/sdr_sched_window.sv
rtl/sdr_sched_port.sv
rtl/sdr_sched_txtime.sv
rtl/sdr_sched.sv
rtl/sdr_egress_pkg.sv
rtl/sdr_egress_edit.sv
rtl/sdr_egress_bank.sv
rtl/sdr_egress_ctx.sv
rtl/sdr_egress.sv
rtl/sdr_time.sv
rtl/sdr_regs_axil.sv
rtl/sdr_regs_cnt.sv
rtl/sdr_regs_cnt_bank.sv
rtl/sdr_regs_commit.sv
rtl/sdr_regs_file.sv
rtl/sdr_regs_ts.sv
rtl/sdr_regs.sv
rtl/sdr_gcl_due.sv
rtl/sdr_gcl_walk.sv
rtl/sdr_gcl_close.sv
rtl/sdr_gcl_seek.sv
rtl/sdr_gcl_list.sv
rtl/sdr_gcl_window.sv
rtl/sdr_gcl_host.sv
rtl/sdr_gcl_change.sv
rtl/sdr_gcl_gate.sv
rtl/sdr_gcl_hold.sv
rtl/sdr_gcl_port.sv
rtl/sdr_gcl.sv
rtl/sdr_switch.sv
rtl/sdr_switch_backbone.sv
