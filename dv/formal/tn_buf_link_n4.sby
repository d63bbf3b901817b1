[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top tn_buf_link_formal -G NUM_PORTS=4 tn_pkg.sv tn_ram_1r1w.sv tn_buf_link.sv tn_buf_link_formal.sv
prep -top tn_buf_link_formal

[files]
rtl/tn_pkg.sv
rtl/tn_ram_1r1w.sv
rtl/tn_buf_link.sv
dv/formal/tn_buf_link_formal.sv
