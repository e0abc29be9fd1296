# Command unit: rings, validation, planner and scheduler
CMD_FILES := rtl/bw_fifo.v rtl/bw_ram_1r1w.v rtl/bw_cmd_check.v rtl/bw_cmd_vmax.v rtl/bw_cmd_div.v \
  rtl/bw_cmd_ring.v rtl/bw_cmd_plan_layer.v rtl/bw_cmd_plan_cut.v rtl/bw_cmd_plan_est.v rtl/bw_cmd_plan_fetch.v rtl/bw_cmd_plan.v \
  rtl/bw_cmd_sched.v rtl/bw_cmd.v \
  dv/checkers/bw_leaf_checker.sv dv/checkers/bw_cmd_checker.sv

BENCHES += unit_cmd
unit_cmd_TOP     := bw_cmd
unit_cmd_MODULE  := test_cmd
unit_cmd_DIR     := dv/units/cmd
unit_cmd_FILES   := $(CMD_FILES)
unit_cmd_RANDOM  := 31
unit_cmd_TIMEOUT := 900
unit_cmd_KNOWN_FAIL := test_read_reservation
