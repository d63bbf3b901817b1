[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang --top tn_arb_formal -G NUM_REQ=16 tn_arb.sv tn_arb_formal.sv
prep -top tn_arb_formal

[files]
rtl/tn_arb.sv
dv/formal/tn_arb_formal.sv
