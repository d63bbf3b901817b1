[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top tn_mcr_ref_formal -G NUM_CELLS=64 -G NUM_PORTS=4 tn_pkg.sv tn_ram_1r1w.sv tn_init_sweep.sv tn_mcr_ref.sv tn_mcr_ref_formal.sv
prep -top tn_mcr_ref_formal

[files]
rtl/tn_pkg.sv
rtl/tn_ram_1r1w.sv
rtl/tn_init_sweep.sv
rtl/tn_mcr_ref.sv
dv/formal/tn_mcr_ref_formal.sv
