# Netlist reset checks, one per laid-out unit

comma := ,

NETLIST_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
NETLIST_MACROS := $(wildcard syn/macros/fake*.v)

# Register one check: $(1) unit, $(2) control outputs beyond valid, ready, idle and irq
define netlist_bench
NETLIST_BENCHES += netlist_$(1)
netlist_$(1)_TOP      := $(1)
netlist_$(1)_MODULE   := test_netlist_reset
netlist_$(1)_DIR      := dv/netlist
netlist_$(1)_FILES     = $(BUILD)/pnr/$(1)/synth/$(1).v $$(NETLIST_CELLS) $(NETLIST_MACROS)
netlist_$(1)_PLUSARGS  = +netlist=$(BUILD)/pnr/$(1)/synth/$(1).v $(if $(2),+control=$(2)) $$(SIM_NETLIST_OPTIONS)
netlist_$(1)_TIMEOUT  := 1200
endef

$(eval $(call netlist_bench,bw_mpu,m_wd_last))
# m_axi_wlast is left out because AXI reads it only with m_axi_wvalid, as part of the W
# payload, and the write skid buffer holds it with the data word, which has no reset.
$(eval $(call netlist_bench,bw_rob,m_rsp_err))
$(eval $(call netlist_bench,bw_host,cfg_open$(comma)ctx_kill$(comma)cq_room$(comma)m_wd_last))
$(eval $(call netlist_bench,bw_marb,m_w0_last$(comma)m_w1_last$(comma)rd_avail$(comma)wr_debt))
$(eval $(call netlist_bench,bw_cmd,ctx_busy))
$(eval $(call netlist_bench,bw_pipe,half_free))
# The last flag of bw_post's write data is held in a FIFO without reset, with the data word,
# and AXI reads it only with m_wd_valid, so it is left out as for bw_rob.
$(eval $(call netlist_bench,bw_post,))
$(eval $(call netlist_bench,bw_comb,))
$(eval $(call netlist_bench,bw_edge,))
$(eval $(call netlist_bench,bw_gather,))
$(eval $(call netlist_bench,bw_agg,))
