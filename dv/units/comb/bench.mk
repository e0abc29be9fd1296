# Combination engine against NumPy matrix products
COMB_FILES := rtl/bw_fifo.v rtl/bw_ram_sp.v rtl/bw_ram_1r1w.v rtl/bw_comb_pe.v rtl/bw_comb_module.v \
  rtl/bw_comb_array.v rtl/bw_comb_recip.v rtl/bw_comb_lane.v rtl/bw_comb_input.v rtl/bw_comb_fetch.v \
  rtl/bw_comb_out.v rtl/bw_comb.v dv/checkers/bw_comb_checker.sv

BENCHES += comb_unit
comb_unit_TOP     := bw_comb
comb_unit_MODULE  := test_comb
comb_unit_DIR     := dv/units/comb
comb_unit_FILES   := $(COMB_FILES)
comb_unit_RANDOM  := 31
comb_unit_TIMEOUT := 900

VERILATOR_BENCHES += comb_unit
