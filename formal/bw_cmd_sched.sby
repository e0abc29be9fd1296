[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 10
prove: mode prove

[engines]
bmc: smtbmc yices
prove: abc pdr

[script]
bmc: read_slang -I . -D BW_FORMAL_EXTRAS -D BW_FORMAL_CORRECTIONS --top bw_cmd_sched_formal bw_cmd_sched.v bw_cmd_sched_formal.sv
prove: read_slang -I . --top bw_cmd_sched_formal bw_cmd_sched.v bw_cmd_sched_formal.sv
prep -top bw_cmd_sched_formal

[files]
../rtl/bw_defs.vh
../rtl/bw_cmd_wu.vh
../rtl/bw_cmd_sched.v
bw_cmd_sched_formal.sv
