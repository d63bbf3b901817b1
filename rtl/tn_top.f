rtl/tn_pkg.sv
rtl/tn_ram_sp.sv
rtl/tn_ram_1r1w.sv
rtl/tn_init_sweep.sv
rtl/tn_arb.sv
rtl/tn_fl_bank.sv
rtl/tn_fl.sv
rtl/tn_buf_link.sv
rtl/tn_buf_bank.sv
rtl/tn_buf.sv
rtl/tn_ing_port.sv
rtl/tn_ing.sv
rtl/tn_adm_alpha.sv
rtl/tn_adm_ing_port.sv
rtl/tn_adm_ing.sv
rtl/tn_adm_pend.sv
rtl/tn_adm_queue.sv
rtl/tn_adm_queue_port.sv
rtl/tn_adm_dec.sv
rtl/tn_adm_pool.sv
rtl/tn_adm.sv
rtl/tn_qm_fifo.sv
rtl/tn_qm_bank.sv
rtl/tn_qm_free.sv
rtl/tn_qm.sv
rtl/tn_sch_bucket.sv
rtl/tn_sch.sv
rtl/tn_wd.sv
rtl/tn_mcr_grp.sv
rtl/tn_mcr_pend.sv
rtl/tn_mcr_ref.sv
rtl/tn_mcr.sv
rtl/tn_egr_port.sv
rtl/tn_egr_rel_lane.sv
rtl/tn_egr_rel.sv
rtl/tn_egr.sv
rtl/tn_csr_cfg.sv
rtl/tn_csr_sch.sv
rtl/tn_csr_cnt.sv
rtl/tn_csr.sv
rtl/tn_top.sv
