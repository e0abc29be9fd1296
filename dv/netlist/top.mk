# Top-level smoke test on the reduced RTL and on its synthesized netlist, outside CI

NETLIST_TOP_SYNTH    = $(BUILD)/netlist_top_synth

# Synthesize each unit alone and the top level with the units as black boxes, so the peak
# memory is that of the largest unit rather than of the whole block. bw_host takes
# parameters from the top level, so it is synthesized with it.
NETLIST_TOP_UNITS   := bw_cmd bw_edge bw_gather bw_agg bw_pipe bw_comb bw_post bw_mpu bw_marb bw_rob
NETLIST_TOP_NETLIST  = $(NETLIST_TOP_SYNTH)/bw_gnn/bw_gnn.v \
  $(foreach unit,$(NETLIST_TOP_UNITS),$(NETLIST_TOP_SYNTH)/$(unit)/$(unit).v)

# The same layer on the synthesized netlist, from unknown values and without cell timing
netlist_top_TOP      := bw_gnn
netlist_top_MODULE   := test_netlist_top
netlist_top_DIR      := dv/netlist
netlist_top_FILES     = $(NETLIST_TOP_NETLIST) $(NETLIST_CELLS) $(NETLIST_MACROS)
netlist_top_PLUSARGS  = $(NETLIST_TOP_PLUSARGS) $(SIM_NETLIST_OPTIONS)
netlist_top_TIMEOUT  := 7200

# Print the cells and peak memory of one synthesis: $(1) folder
netlist_top_figures = awk '/^cells/ {cells = $$2} /^peak memory/ {memory = $$3} \
  END {printf "netlist-top: %s cells, peak %s MB\n", cells, memory}' $(1)/results.rpt

# Synthesize the reduced bw_gnn, then run the test on the RTL and on the netlist
.PHONY: netlist-top
netlist-top:
	@$(call tool_check,$(SYNTHESIS))
	@test -n "$$FLOW_HOME" || { echo "netlist-top: FLOW_HOME does not name the flow scripts"; exit 1; }
	@rm -rf $(NETLIST_TOP_SYNTH)
	@start=$$(date +%s); \
	for unit in $(NETLIST_TOP_UNITS); do \
	  dir=$(NETLIST_TOP_SYNTH)/$$unit; mkdir -p $$dir; \
	  echo "netlist-top: $$unit synthesis at reduced size, log in $$dir/synth.log"; \
	  if ! $(call top_synth,$$unit,$(PNR_REDUCED_LIST),$(PNR_SDC),$$dir,) > $$dir/synth.log 2>&1; then \
	    tail -n 5 $$dir/synth.log; echo "netlist-top: $$unit synthesis failed"; exit 1; \
	  fi; \
	  $(call netlist_top_figures,$$dir); \
	done; \
	dir=$(NETLIST_TOP_SYNTH)/bw_gnn; mkdir -p $$dir; \
	echo "netlist-top: bw_gnn synthesis with the units as black boxes, log in $$dir/synth.log"; \
	if ! $(call top_synth,bw_gnn,$(PNR_REDUCED_LIST),$(PNR_SDC),$$dir,$(NETLIST_TOP_UNITS)) > $$dir/synth.log 2>&1; then \
	  tail -n 5 $$dir/synth.log; echo "netlist-top: bw_gnn synthesis failed"; exit 1; \
	fi; \
	$(call netlist_top_figures,$$dir); \
	echo "netlist-top: synthesis took $$(( $$(date +%s) - start )) s"
	@$(MAKE) --no-print-directory bench-top_smoke
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory bench-netlist_top; \
	echo "netlist-top: netlist test took $$(( $$(date +%s) - start )) s"
	@$(PYTHON) dv/results.py top_smoke=$(BUILD)/top_smoke netlist_top=$(BUILD)/netlist_top

# The same layer on the reduced RTL with one unit replaced by its synthesized netlist from make pnr
# $(1) unit laid out at reduced size
define netlist_top_unit
netlist_top_$(1)_TOP      := bw_gnn
netlist_top_$(1)_MODULE   := test_netlist_top
netlist_top_$(1)_DIR      := dv/netlist
netlist_top_$(1)_FILES     = +incdir+syn \
  $$(filter-out rtl/$(1).v rtl/$(1)_%.v,$$(shell cat rtl/bw_gnn.f)) \
  $$(filter-out dv/checkers/$(1)_%.sv,$$(shell cat dv/checkers/checkers.f)) \
  $(BUILD)/pnr/$(1)/synth/$(1).v $$(NETLIST_CELLS) $$(NETLIST_MACROS)
netlist_top_$(1)_DEFINES  := BW_SIZE_REDUCED
netlist_top_$(1)_PLUSARGS  = $$(NETLIST_TOP_PLUSARGS) $$(SIM_NETLIST_OPTIONS)
netlist_top_$(1)_TIMEOUT  := 3600
endef

$(foreach unit,$(PNR_REDUCED),$(eval $(call netlist_top_unit,$(unit))))
