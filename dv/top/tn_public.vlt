`verilator_config

// Signals that the testbench writes. Every other signal is read-only, and a write to it
// from a test does not reach the model.
public_flat_rw -module "tn_tb" -var "clk"
public_flat_rw -module "tn_tb" -var "rst_n"
public_flat_rw -module "tn_tb" -var "apb_*"
public_flat_rw -module "tn_tb" -var "rx_tvalid"
public_flat_rw -module "tn_tb" -var "rx_tdata"
public_flat_rw -module "tn_tb" -var "rx_tkeep"
public_flat_rw -module "tn_tb" -var "rx_tlast"
public_flat_rw -module "tn_tb" -var "rx_tuser"
public_flat_rw -module "tn_tb" -var "meta_valid"
public_flat_rw -module "tn_tb" -var "meta_mcast"
public_flat_rw -module "tn_tb" -var "meta_dest"
public_flat_rw -module "tn_tb" -var "meta_tc"
public_flat_rw -module "tn_tb" -var "meta_color"
public_flat_rw -module "tn_tb" -var "meta_ecn"
public_flat_rw -module "tn_tb" -var "meta_pg"
public_flat_rw -module "tn_tb" -var "pause"
public_flat_rw -module "tn_tb" -var "tx_tready"
public_flat_rw -module "tn_assert_quiet" -var "quiet"
