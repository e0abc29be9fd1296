# Scheduler wait bound with four contexts, weights 1, 2, 1, 1, a quantum of 2 and charges of 1 or 2
# bmc: every input free, bounded at 10 steps
# prove: kills, layer ends, reservations, progress, row passes and corrections tied off, proved
# for every trace by 2-step induction over the harness's invariants
# reach: the prove configuration reaches waits in which other contexts dispatch, within 12 steps
[tasks]
bmc
prove
reach

[options]
bmc: mode bmc
bmc: depth 10
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 12

[engines]
smtbmc yices

[script]
bmc: read_slang -I . -D BW_FORMAL_EXTRAS -D BW_FORMAL_CORRECTIONS --top bw_cmd_sched_formal bw_cmd_sched.v bw_cmd_sched_formal.sv
prove: read_slang -I . --top bw_cmd_sched_formal bw_cmd_sched.v bw_cmd_sched_formal.sv
reach: read_slang -I . -D BW_FORMAL_REACH --top bw_cmd_sched_formal bw_cmd_sched.v bw_cmd_sched_formal.sv
prep -top bw_cmd_sched_formal

[files]
../rtl/bw_defs.vh
../rtl/bw_cmd_wu.vh
../rtl/bw_cmd_sched.v
bw_cmd_sched_formal.sv
