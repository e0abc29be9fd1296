# Mutant m21 against the RTL. Run from build/mutants/m21 with: eqy -f -d eqy ../../../dv/mutants/m21.eqy

[gold]
read_slang -I ../../../rtl --top bw_cmd_plan ../../../rtl/bw_fifo.v ../../../rtl/bw_ram_1r1w.v ../../../rtl/bw_cmd_vmax.v ../../../rtl/bw_cmd_div.v ../../../rtl/bw_cmd_plan.v
prep -top bw_cmd_plan

[gate]
read_slang -I rtl --top bw_cmd_plan rtl/bw_fifo.v rtl/bw_ram_1r1w.v rtl/bw_cmd_vmax.v rtl/bw_cmd_div.v rtl/bw_cmd_plan.v
prep -top bw_cmd_plan

[strategy sat]
use sat
depth 5
