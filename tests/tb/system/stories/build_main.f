--top-module tb_system
--timescale 1ns/1ps
--output-split 20000
--output-split-cfuncs 1000
rtl/puf_pkg.sv
rtl/puf_ram_1r1w.sv
rtl/puf_host_if.sv
rtl/puf_csr.sv
rtl/puf_prog_mem.sv
rtl/puf_sequencer.sv
rtl/puf_stage_ctrl.sv
rtl/puf_lfsr.sv
rtl/puf_mixer.sv
rtl/puf_eval_ctrl.sv
rtl/puf_tlri.sv
rtl/puf_resp_asm.sv
rtl/puf_resp_fifo.sv
rtl/puf_resp_stream.sv
rtl/sojourn_puf.sv
rtl/checkers/puf_csr_chk.sv
rtl/checkers/puf_eval_ctrl_chk.sv
rtl/checkers/puf_host_if_chk.sv
rtl/checkers/puf_lfsr_chk.sv
rtl/checkers/puf_mixer_chk.sv
rtl/checkers/puf_prog_mem_chk.sv
rtl/checkers/puf_resp_asm_chk.sv
rtl/checkers/puf_resp_fifo_chk.sv
rtl/checkers/puf_resp_stream_chk.sv
rtl/checkers/puf_sequencer_chk.sv
rtl/checkers/puf_stage_ctrl_chk.sv
rtl/checkers/puf_tlri_chk.sv
rtl/checkers/puf_top_chk.sv
rtl/checkers/puf_bind.sv
rtl/checkers/puf_eval_ctrl_prop.sv
rtl/checkers/puf_stage_ctrl_prop.sv
rtl/checkers/puf_resp_fifo_prop.sv
rtl/checkers/puf_host_if_prop.sv
rtl/checkers/puf_sequencer_prop.sv
rtl/checkers/puf_prop_bind.sv
rtl/selftest/puf_selftest_pkg.sv
rtl/selftest/puf_selftest_host_if.sv
rtl/selftest/puf_selftest_csr.sv
rtl/selftest/puf_selftest_lfsr.sv
rtl/selftest/puf_selftest_seq.sv
rtl/selftest/puf_selftest_count.sv
rtl/selftest/puf_selftest_mux.sv
rtl/selftest/puf_selftest.sv
rtl/selftest/checkers/puf_selftest_top_chk.sv
rtl/selftest/checkers/puf_selftest_seq_chk.sv
rtl/selftest/checkers/puf_selftest_host_if_chk.sv
rtl/selftest/checkers/puf_selftest_csr_chk.sv
rtl/selftest/checkers/puf_selftest_count_chk.sv
rtl/selftest/checkers/puf_selftest_bind.sv
rtl/health/puf_health_pkg.sv
rtl/health/puf_health_host_if.sv
rtl/health/puf_health_csr.sv
rtl/health/puf_health_tap.sv
rtl/health/puf_health_run.sv
rtl/health/puf_health_window.sv
rtl/health/puf_health_group.sv
rtl/health/puf_health_alarm.sv
rtl/health/puf_health.sv
rtl/health/checkers/puf_health_host_if_chk.sv
rtl/health/checkers/puf_health_csr_chk.sv
rtl/health/checkers/puf_health_tap_chk.sv
rtl/health/checkers/puf_health_run_chk.sv
rtl/health/checkers/puf_health_window_chk.sv
rtl/health/checkers/puf_health_group_chk.sv
rtl/health/checkers/puf_health_alarm_chk.sv
rtl/health/checkers/puf_health_top_chk.sv
rtl/health/checkers/puf_health_bind.sv
rtl/health/checkers/puf_health_cfg_prop.sv
rtl/health/checkers/puf_health_alarm_prop.sv
rtl/health/checkers/puf_health_window_prop.sv
rtl/health/checkers/puf_health_run_prop.sv
rtl/health/checkers/puf_health_group_prop.sv
rtl/health/checkers/puf_health_prop_bind.sv
rtl/sha256/puf_sha256_pkg.sv
rtl/sha256/puf_sha256.sv
rtl/sha256/checkers/puf_sha256_chk.sv
rtl/sha256/checkers/puf_sha256_bind.sv
rtl/keygen/puf_keygen_pkg.sv
rtl/keygen/puf_kg_rep.sv
rtl/keygen/puf_kg_bch_enc.sv
rtl/keygen/puf_kg_bch_syn.sv
rtl/keygen/puf_kg_bch_bm.sv
rtl/keygen/puf_kg_bch_chien.sv
rtl/keygen/puf_kg_bch_dec.sv
rtl/keygen/puf_kg_kdf.sv
rtl/keygen/puf_kg_host_if.sv
rtl/keygen/puf_kg_csr.sv
rtl/keygen/puf_kg_fsm.sv
rtl/keygen/puf_kg_helper_buf.sv
rtl/keygen/puf_kg_keyreg.sv
rtl/keygen/puf_keygen.sv
rtl/keygen/checkers/puf_kg_rep_chk.sv
rtl/keygen/checkers/puf_kg_bch_enc_chk.sv
rtl/keygen/checkers/puf_kg_bch_syn_chk.sv
rtl/keygen/checkers/puf_kg_bch_bm_chk.sv
rtl/keygen/checkers/puf_kg_bch_chien_chk.sv
rtl/keygen/checkers/puf_kg_bch_dec_chk.sv
rtl/keygen/checkers/puf_kg_kdf_chk.sv
rtl/keygen/checkers/puf_kg_host_if_chk.sv
rtl/keygen/checkers/puf_kg_csr_chk.sv
rtl/keygen/checkers/puf_kg_fsm_chk.sv
rtl/keygen/checkers/puf_kg_helper_buf_chk.sv
rtl/keygen/checkers/puf_kg_keyreg_chk.sv
rtl/keygen/checkers/puf_keygen_top_chk.sv
rtl/keygen/checkers/puf_keygen_bind.sv
rtl/keygen/checkers/puf_kg_fsm_prop.sv
rtl/keygen/checkers/puf_kg_csr_prop.sv
rtl/keygen/checkers/puf_kg_bch_dec_prop.sv
rtl/keygen/checkers/puf_kg_keyreg_prop.sv
rtl/keygen/checkers/puf_keygen_prop_bind.sv
rtl/auth/puf_auth_pkg.sv
rtl/auth/puf_auth_host_if.sv
rtl/auth/puf_auth_csr.sv
rtl/auth/puf_auth_keyreg.sv
rtl/auth/puf_auth_hmac.sv
rtl/auth/puf_auth_lock.sv
rtl/auth/puf_auth_skreg.sv
rtl/auth/puf_auth_fsm.sv
rtl/auth/puf_auth.sv
rtl/auth/checkers/puf_auth_host_if_chk.sv
rtl/auth/checkers/puf_auth_hmac_chk.sv
rtl/auth/checkers/puf_auth_keyreg_chk.sv
rtl/auth/checkers/puf_auth_skreg_chk.sv
rtl/auth/checkers/puf_auth_fsm_chk.sv
rtl/auth/checkers/puf_auth_top_chk.sv
rtl/auth/checkers/puf_auth_bind.sv
rtl/link/puf_link_pkg.sv
rtl/link/puf_link_host_if.sv
rtl/link/puf_link_csr.sv
rtl/link/puf_link_line.sv
rtl/link/puf_link_rx.sv
rtl/link/puf_link_tx.sv
rtl/link/puf_link_arq.sv
rtl/link/puf_link_txbuf.sv
rtl/link/puf_link_rxbuf.sv
rtl/link/puf_link.sv
rtl/link/checkers/puf_link_top_chk.sv
rtl/link/checkers/puf_link_host_if_chk.sv
rtl/link/checkers/puf_link_csr_chk.sv
rtl/link/checkers/puf_link_line_chk.sv
rtl/link/checkers/puf_link_tx_chk.sv
rtl/link/checkers/puf_link_rx_chk.sv
rtl/link/checkers/puf_link_arq_chk.sv
rtl/link/checkers/puf_link_txbuf_chk.sv
rtl/link/checkers/puf_link_rxbuf_chk.sv
rtl/link/checkers/puf_link_bind.sv
tests/tb/common/puf_sync_2ff_sim.sv
tests/tb/top/tb_top_pkg.sv
tests/tb/top/tb_wb_master.sv
tests/tb/top/tb_puf_macro.sv
tests/tb/selftest/common/tb_st_pkg.sv
tests/tb/selftest/common/tb_st_macro.sv
tests/tb/keygen/common/tb_kg_pkg.sv
tests/tb/keygen/top/tb_kg_stream_src.sv
tests/tb/health/common/tb_health_pkg.sv
tests/tb/health/common/tb_health_check.sv
tests/tb/link/common/tb_link_pkg.sv
tests/tb/link/common/tb_link_line.sv
tests/tb/system/stories/tb_sys_pkg.sv
tests/tb/system/stories/tb_sys_mon.sv
tests/tb/system/stories/tb_sys_att.sv
tests/tb/system/stories/tb_system.sv
tests/model/puf_model.c
tests/model/puf_dpi.c
tests/model/selftest/st_fault.c
tests/model/selftest/st_model.c
tests/model/selftest/st_dpi.c
tests/model/health/health_model.c
tests/model/health/health_dpi.c
tests/model/keygen/kg_model.c
tests/model/keygen/kg_dpi.c
tests/model/auth/auth_ref.c
tests/model/auth/auth_dpi.c
-LDFLAGS -lm
