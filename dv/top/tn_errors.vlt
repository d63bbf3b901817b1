`verilator_config

// registers that test_errors.py holds for one cycle
forceable -module "tn_buf_link" -var "count_r"
forceable -module "tn_qm" -var "desc_count_r"
forceable -module "tn_qm_free" -var "stored_r"
forceable -module "tn_adm_queue" -var "dused_r"
forceable -module "tn_fl_bank" -var "full_r"
forceable -module "tn_fl" -var "i_free"
forceable -module "tn_mcr_pend" -var "held_r"
forceable -module "tn_mcr" -var "i_pend"
forceable -module "tn_mcr" -var "i_ref_upd"
forceable -module "tn_egr" -var "i_rd_ret"

// the same registers are written back after the hold
public_flat_rw -module "tn_buf_link" -var "count_r"
public_flat_rw -module "tn_qm" -var "desc_count_r"
public_flat_rw -module "tn_qm_free" -var "stored_r"
public_flat_rw -module "tn_adm_queue" -var "dused_r"
public_flat_rw -module "tn_fl_bank" -var "full_r"
public_flat_rw -module "tn_fl" -var "i_free"
public_flat_rw -module "tn_mcr_pend" -var "held_r"
public_flat_rw -module "tn_mcr" -var "i_pend"
public_flat_rw -module "tn_mcr" -var "i_ref_upd"
public_flat_rw -module "tn_egr" -var "i_rd_ret"
