# Top-level smoke test on the reduced RTL and on its synthesized netlist, outside CI

NETLIST_TOP_SYNTH    = $(BUILD)/netlist_top_synth
NETLIST_TOP_NETLIST  = $(NETLIST_TOP_SYNTH)/bw_gnn.v

# The same layer on the synthesized netlist, from unknown values and without cell timing
netlist_top_TOP      := bw_gnn
netlist_top_MODULE   := test_netlist_top
netlist_top_DIR      := dv/netlist
netlist_top_FILES     = $(NETLIST_TOP_NETLIST) $(NETLIST_CELLS) $(NETLIST_MACROS)
netlist_top_PLUSARGS  = $(NETLIST_TOP_PLUSARGS) $(SIM_NETLIST_OPTIONS)
netlist_top_TIMEOUT  := 7200

# Synthesize the reduced bw_gnn, then run the test on the RTL and on the netlist
.PHONY: netlist-top
netlist-top:
	@$(call tool_check,$(SYNTHESIS))
	@test -n "$$FLOW_HOME" || { echo "netlist-top: FLOW_HOME does not name the flow scripts"; exit 1; }
	@rm -rf $(NETLIST_TOP_SYNTH) && mkdir -p $(NETLIST_TOP_SYNTH)
	@echo "netlist-top: synthesis of the reduced bw_gnn, log in $(NETLIST_TOP_SYNTH)/synth.log"
	@start=$$(date +%s); \
	if ! $(call pnr_synth,bw_gnn,$(PNR_REDUCED_LIST),$(PNR_SDC),$(NETLIST_TOP_SYNTH)) \
	    > $(NETLIST_TOP_SYNTH)/synth.log 2>&1; then \
	  tail -n 5 $(NETLIST_TOP_SYNTH)/synth.log; echo "netlist-top: synthesis failed"; exit 1; \
	fi; \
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
