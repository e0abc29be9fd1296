# Read and write tracker at 2 IDs of 2 slots and 2 tracked bursts
# table: slot table and count invariants for any memory behavior, by 8-step induction
# route: routing of every beat, port rules, write responses and faults, bounded at 15 steps
# reach: within 12 steps, a reused slot routes a second beat, a killed beat is dropped, a read error faults
[tasks]
table
route
reach

[options]
table: mode prove
table: depth 8
route: mode bmc
route: depth 15
reach: mode cover
reach: depth 12

[engines]
table: smtbmc yices
route: abc bmc3
reach: smtbmc yices

[script]
table: read_slang -DFORMAL -DROB_TABLE -I rtl -G NUM_IDS=2 -G SLOTS_PER_ID=2 -G WR_DEPTH=2 -G BURST_DEPTH=2 --top bw_rob rtl/bw_fifo.v rtl/bw_skid.v rtl/bw_ram_1r1w.v rtl/bw_rob_write.v rtl/bw_rob.v dv/checkers/bw_rob_checker.sv
route: read_slang -DFORMAL -DROB_ROUTE -I rtl -G NUM_IDS=2 -G SLOTS_PER_ID=2 -G WR_DEPTH=2 -G BURST_DEPTH=2 --top bw_rob rtl/bw_fifo.v rtl/bw_skid.v rtl/bw_ram_1r1w.v rtl/bw_rob_write.v rtl/bw_rob.v dv/checkers/bw_rob_checker.sv
reach: read_slang -DFORMAL -DROB_ROUTE -DROB_COVER -I rtl -G NUM_IDS=2 -G SLOTS_PER_ID=2 -G WR_DEPTH=2 -G BURST_DEPTH=2 --top bw_rob rtl/bw_fifo.v rtl/bw_skid.v rtl/bw_ram_1r1w.v rtl/bw_rob_write.v rtl/bw_rob.v dv/checkers/bw_rob_checker.sv
prep -top bw_rob
flatten
# Data beats are not checked here, so their registers are left free
cutpoint w:r0_data_reg w:r1_data_reg
memory_map
opt -fast

[files]
rtl/bw_defs.vh ../rtl/bw_defs.vh
rtl/bw_fifo.v ../rtl/bw_fifo.v
rtl/bw_skid.v ../rtl/bw_skid.v
rtl/bw_ram_1r1w.v ../rtl/bw_ram_1r1w.v
rtl/bw_rob_write.v ../rtl/bw_rob_write.v
rtl/bw_rob.v ../rtl/bw_rob.v
dv/checkers/bw_rob_checker.sv ../dv/checkers/bw_rob_checker.sv
