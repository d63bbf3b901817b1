# tn_top at the small size as a generic gate netlist for make gate
set out $::env(TN_GATE_NETLIST)

# the RAM wrappers stay behavioral models, the packet banks alone are 4 Mbit
yosys read_slang --ignore-assertions --top tn_top \
  -G NUM_PORTS=4 -G NUM_CELLS=4096 -G NUM_CLASSES=4 -G NUM_GROUPS=256 \
  --blackboxed-module tn_ram_sp --blackboxed-module tn_ram_1r1w -f rtl/tn_top.f
yosys proc

# every flop starts at X in simulation, so no initial value survives
yosys setattr -unset init

# The hierarchy pass is never run, in synth either, because it would resize the ports of
# every RAM to those of the first one, which slang gives as the black box of them all.
yosys synth -top tn_top -flatten -noabc -run coarse:check
yosys opt_clean -purge
yosys tee -o [file rootname $out].stat stat

# localparams of the RAM models, which the simulator refuses to override
yosys setparam -unset ADDR_W -unset MACROS -unset SLICE_W t:tn_ram_sp t:tn_ram_1r1w
yosys write_verilog -noattr $out
