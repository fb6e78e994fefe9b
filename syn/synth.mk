FLOW_HOME ?= /opt/orfs/flow
BUILD ?= build
SYN_BUILD := $(abspath $(BUILD))/syn
SYN_CORES ?= 3
SYN_UNITS := lane ring sched dma seq rev fwd keys fetch csr spill
# the submodules of the spill unit are synthesized on their own too, and laid out where they fit
SPILL_BLOCKS := spill_aes spill_aes_rounds spill_ghash spill_gcm spill_key spill_keyexp \
  spill_table spill_ctrl spill_block spill_gcm_mode
# blocks that are a unit laid out at a reduced size or one part of a unit (syn/config.mk)
PNR_PARTS := spill_aes_back seq_reduced fetch_reduced fwd_reduced csr_reduced
PNR_UNITS := lane ring ring_seg sched dma keys rev seq_reduced fetch_reduced fwd_reduced csr_reduced spill_aes_rounds spill_aes_back spill_ghash \
  spill_key spill_keyexp spill_table spill_ctrl spill_block spill_gcm_mode
SYN_BLOCKS := $(SYN_UNITS) ring_seg ram_sp ram_1r1w $(SPILL_BLOCKS) $(PNR_PARTS)
GATE_UNITS := $(patsubst dv/unit/%/gate/tb_gate.v,%,$(wildcard dv/unit/*/gate/tb_gate.v))

syn_flow = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(SYN_BUILD) WDW_BLOCK=$(1) NUM_CORES=$(SYN_CORES)
syn_report = $(SYN_BUILD)/reports/asap7/$(1)/base/wdw_$(2).rpt
syn_netlist = $(SYN_BUILD)/results/asap7/$(1)/$(2)/1_2_yosys.v

syn_check = python3 syn/report.py $(1) $(2)

.PHONY: synth synth-top pnr $(addprefix gate-,$(GATE_UNITS)) $(addprefix synth-,$(SYN_BLOCKS)) $(addprefix pnr-,$(PNR_UNITS))

synth: synth-top

# The full design is timed hierarchically. The 64 lanes hold most of its cells, so the lane is
# timed once on its own and replaced by a timing model of its ports, and the top level is timed
# with the netlists of the other units.
SYN_MODELS := lane

syn_sta = $(call syn_flow,top) WDW_UNITS="$(1)" WDW_MODELS="$(SYN_MODELS)" FLOW_VARIANT=shell run \
  OPENROAD_EXE=$(shell command -v sta) WDW_RESULTS=$(SYN_BUILD)/results/asap7 \
  WDW_REPORTS=$(SYN_BUILD)/reports/asap7 RUN_SCRIPT=$(CURDIR)/syn/$(2) RUN_LOG_NAME_STEM=$(3)

synth-top: $(addprefix synth-,$(SYN_UNITS))
	rm -f $(call syn_report,top,synth) $(SYN_BUILD)/reports/asap7/top/shell/wdw_synth.rpt
	$(call syn_flow,top) WDW_UNITS="$(SYN_UNITS)" FLOW_VARIANT=shell $(call syn_netlist,top,shell)
	$(call syn_sta,$(SYN_MODELS),model.tcl,wdw_model)
	$(call syn_sta,$(SYN_UNITS),sta_top.tcl,wdw_synth)
	$(call syn_check,top,$(SYN_BUILD)/reports/asap7/top/shell/wdw_synth.rpt)

$(addprefix synth-,$(SYN_BLOCKS)): synth-%:
	rm -f $(call syn_report,$*,synth)
	$(call syn_flow,$*) synth
	$(call syn_flow,$*) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=wdw_synth WDW_STAGE=synth
	$(call syn_check,synth,$(call syn_report,$*,synth))

pnr: $(addprefix pnr-,$(PNR_UNITS))
	$(call syn_check,final,$(foreach unit,$(PNR_UNITS),$(call syn_report,$(unit),final)))

# the routed netlist goes through the gate-level check of its unit
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	rm -f $(call syn_report,$*,final)
	$(call syn_flow,$*) finish
	$(call syn_flow,$*) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=wdw_final WDW_STAGE=final
	$(call syn_check,final,$(call syn_report,$*,final))
	sh syn/gate.sh $* $(SYN_BUILD)/results/asap7/$*/base/6_final.v $(abspath $(BUILD))

# a unit's synthesized netlist from X in Icarus, or another netlist of it named by GATE_NETLIST
$(addprefix gate-,$(GATE_UNITS)): gate-%: $(if $(GATE_NETLIST),,synth-%)
	sh syn/gate.sh $* $(abspath $(or $(GATE_NETLIST),$(call syn_netlist,$*,base))) $(abspath $(BUILD))
