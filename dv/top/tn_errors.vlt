`verilator_config

// registers that test_errors.py holds for one cycle
forceable -module "tn_buf_link" -var "count_r"
forceable -module "tn_qm" -var "desc_count_r"
forceable -module "tn_qm_free" -var "stored_r"
