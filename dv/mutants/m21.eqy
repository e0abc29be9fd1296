# Mutant m21 against the RTL, on the planner's cut stage, which holds the always block and all
# of its fan-in. Plant the row first (dv/mutants/run.py --ids m21), then run from
# build/mutants/m21 with: eqy -f -d eqy ../../../dv/mutants/m21.eqy

[gold]
read_slang -I ../../../rtl --top bw_cmd_plan_cut ../../../rtl/bw_cmd_plan_cut.v
prep -top bw_cmd_plan_cut

[gate]
read_slang -I rtl --top bw_cmd_plan_cut rtl/bw_cmd_plan_cut.v
prep -top bw_cmd_plan_cut

[strategy sat]
use sat
depth 1
