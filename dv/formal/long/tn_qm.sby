[tasks]
free
banks
heads
design
input
writes_lanes
writes_queues
writes_pool
writes_entries
writes_rows
shadow_free
shadow_ends
shadow_links
shadow_members
shadow_chain

# Each task asserts one invariant group or part of one and assumes the groups of the cycle
# before, each of which another task proves. design proves the unit's own assertions from the
# groups of the same cycle, so the other tasks take those assertions one cycle back
# (assume_early off), which keeps the argument from closing on itself.

[options]
mode prove
depth 1
assume_early off
timeout 3600

[engines]
smtbmc bitwuzla

[script]
free: read_slang -D FORMAL --top tn_qm_formal -G NUM_PORTS=1 -G NUM_CELLS=16 -G NUM_CLASSES=4 -G CHECK=1 tn_pkg.sv tn_ram_1r1w.sv tn_qm_fifo.sv tn_qm_bank.sv tn_qm_free.sv tn_qm.sv tn_qm_fifo_order.sv tn_qm_env.sv tn_qm_free_copies.sv tn_qm_formal.sv
banks: read_slang -D FORMAL --top tn_qm_formal -G NUM_PORTS=1 -G NUM_CELLS=16 -G NUM_CLASSES=4 -G CHECK=6 tn_pkg.sv tn_ram_1r1w.sv tn_qm_fifo.sv tn_qm_bank.sv tn_qm_free.sv tn_qm.sv tn_qm_fifo_order.sv tn_qm_env.sv tn_qm_free_copies.sv tn_qm_formal.sv
heads: read_slang -D FORMAL --top tn_qm_formal -G NUM_PORTS=1 -G NUM_CELLS=16 -G NUM_CLASSES=4 -G CHECK=4 tn_pkg.sv tn_ram_1r1w.sv tn_qm_fifo.sv tn_qm_bank.sv tn_qm_free.sv tn_qm.sv tn_qm_fifo_order.sv tn_qm_env.sv tn_qm_free_copies.sv tn_qm_formal.sv
design: read_slang -D FORMAL --top tn_qm_formal -G NUM_PORTS=1 -G NUM_CELLS=16 -G NUM_CLASSES=4 -G CHECK=7 tn_pkg.sv tn_ram_1r1w.sv tn_qm_fifo.sv tn_qm_bank.sv tn_qm_free.sv tn_qm.sv tn_qm_fifo_order.sv tn_qm_env.sv tn_qm_free_copies.sv tn_qm_formal.sv
input: read_slang -D FORMAL --top tn_qm_formal -G NUM_PORTS=1 -G NUM_CELLS=16 -G NUM_CLASSES=4 -G CHECK=5 -G ASSUMED=36 tn_pkg.sv tn_ram_1r1w.sv tn_qm_fifo.sv tn_qm_bank.sv tn_qm_free.sv tn_qm.sv tn_qm_fifo_order.sv tn_qm_env.sv tn_qm_free_copies.sv tn_qm_formal.sv
writes_lanes: read_slang -D FORMAL --top tn_qm_formal -G NUM_PORTS=1 -G NUM_CELLS=16 -G NUM_CLASSES=4 -G CHECK=3 -G ASSUMED=76 -G PART=1 tn_pkg.sv tn_ram_1r1w.sv tn_qm_fifo.sv tn_qm_bank.sv tn_qm_free.sv tn_qm.sv tn_qm_fifo_order.sv tn_qm_env.sv tn_qm_free_copies.sv tn_qm_formal.sv
writes_queues: read_slang -D FORMAL --top tn_qm_formal -G NUM_PORTS=1 -G NUM_CELLS=16 -G NUM_CLASSES=4 -G CHECK=3 -G ASSUMED=76 -G PART=2 tn_pkg.sv tn_ram_1r1w.sv tn_qm_fifo.sv tn_qm_bank.sv tn_qm_free.sv tn_qm.sv tn_qm_fifo_order.sv tn_qm_env.sv tn_qm_free_copies.sv tn_qm_formal.sv
writes_pool: read_slang -D FORMAL --top tn_qm_formal -G NUM_PORTS=1 -G NUM_CELLS=16 -G NUM_CLASSES=4 -G CHECK=3 -G ASSUMED=76 -G PART=3 tn_pkg.sv tn_ram_1r1w.sv tn_qm_fifo.sv tn_qm_bank.sv tn_qm_free.sv tn_qm.sv tn_qm_fifo_order.sv tn_qm_env.sv tn_qm_free_copies.sv tn_qm_formal.sv
writes_entries: read_slang -D FORMAL --top tn_qm_formal -G NUM_PORTS=1 -G NUM_CELLS=16 -G NUM_CLASSES=4 -G CHECK=3 -G ASSUMED=76 -G PART=4 tn_pkg.sv tn_ram_1r1w.sv tn_qm_fifo.sv tn_qm_bank.sv tn_qm_free.sv tn_qm.sv tn_qm_fifo_order.sv tn_qm_env.sv tn_qm_free_copies.sv tn_qm_formal.sv
writes_rows: read_slang -D FORMAL --top tn_qm_formal -G NUM_PORTS=1 -G NUM_CELLS=16 -G NUM_CLASSES=4 -G CHECK=3 -G ASSUMED=76 -G PART=5 tn_pkg.sv tn_ram_1r1w.sv tn_qm_fifo.sv tn_qm_bank.sv tn_qm_free.sv tn_qm.sv tn_qm_fifo_order.sv tn_qm_env.sv tn_qm_free_copies.sv tn_qm_formal.sv
shadow_free: read_slang -D FORMAL --top tn_qm_formal -G NUM_PORTS=1 -G NUM_CELLS=16 -G NUM_CLASSES=4 -G CHECK=2 -G ASSUMED=22 -G PART=1 tn_pkg.sv tn_ram_1r1w.sv tn_qm_fifo.sv tn_qm_bank.sv tn_qm_free.sv tn_qm.sv tn_qm_fifo_order.sv tn_qm_env.sv tn_qm_free_copies.sv tn_qm_formal.sv
shadow_ends: read_slang -D FORMAL --top tn_qm_formal -G NUM_PORTS=1 -G NUM_CELLS=16 -G NUM_CLASSES=4 -G CHECK=2 -G ASSUMED=22 -G PART=2 tn_pkg.sv tn_ram_1r1w.sv tn_qm_fifo.sv tn_qm_bank.sv tn_qm_free.sv tn_qm.sv tn_qm_fifo_order.sv tn_qm_env.sv tn_qm_free_copies.sv tn_qm_formal.sv
shadow_links: read_slang -D FORMAL --top tn_qm_formal -G NUM_PORTS=1 -G NUM_CELLS=16 -G NUM_CLASSES=4 -G CHECK=2 -G ASSUMED=22 -G PART=3 tn_pkg.sv tn_ram_1r1w.sv tn_qm_fifo.sv tn_qm_bank.sv tn_qm_free.sv tn_qm.sv tn_qm_fifo_order.sv tn_qm_env.sv tn_qm_free_copies.sv tn_qm_formal.sv
shadow_members: read_slang -D FORMAL --top tn_qm_formal -G NUM_PORTS=1 -G NUM_CELLS=16 -G NUM_CLASSES=4 -G CHECK=2 -G ASSUMED=22 -G PART=4 tn_pkg.sv tn_ram_1r1w.sv tn_qm_fifo.sv tn_qm_bank.sv tn_qm_free.sv tn_qm.sv tn_qm_fifo_order.sv tn_qm_env.sv tn_qm_free_copies.sv tn_qm_formal.sv
shadow_chain: read_slang -D FORMAL --top tn_qm_formal -G NUM_PORTS=1 -G NUM_CELLS=16 -G NUM_CLASSES=4 -G CHECK=2 -G ASSUMED=22 -G PART=5 tn_pkg.sv tn_ram_1r1w.sv tn_qm_fifo.sv tn_qm_bank.sv tn_qm_free.sv tn_qm.sv tn_qm_fifo_order.sv tn_qm_env.sv tn_qm_free_copies.sv tn_qm_formal.sv
prep -top tn_qm_formal
~design: chformal -assert2assume c:u_qm.*
~design: chformal -remove c:a_slots_conserved

[files]
rtl/tn_pkg.sv
rtl/tn_ram_1r1w.sv
rtl/tn_qm_fifo.sv
rtl/tn_qm_bank.sv
rtl/tn_qm_free.sv
rtl/tn_qm.sv
dv/formal/tn_qm_fifo_order.sv
dv/formal/tn_qm_env.sv
dv/formal/tn_qm_free_copies.sv
dv/formal/tn_qm_formal.sv
