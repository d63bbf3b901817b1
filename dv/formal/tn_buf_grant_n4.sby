[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top tn_buf_grant_formal -G NUM_PORTS=4 tn_pkg.sv tn_ram_sp.sv tn_ram_1r1w.sv tn_buf_link.sv tn_buf_bank.sv tn_buf.sv tn_buf_grant_formal.sv
prep -top tn_buf_grant_formal

[files]
rtl/tn_pkg.sv
rtl/tn_ram_sp.sv
rtl/tn_ram_1r1w.sv
rtl/tn_buf_link.sv
rtl/tn_buf_bank.sv
rtl/tn_buf.sv
dv/formal/tn_buf_grant_formal.sv
