[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top tn_fl_formal -G NUM_CELLS=64 tn_pkg.sv tn_ram_1r1w.sv tn_init_sweep.sv tn_fl_bank.sv tn_fl.sv tn_fl_formal.sv
prep -top tn_fl_formal

[files]
rtl/tn_pkg.sv
rtl/tn_ram_1r1w.sv
rtl/tn_init_sweep.sv
rtl/tn_fl_bank.sv
rtl/tn_fl.sv
dv/formal/tn_fl_formal.sv
