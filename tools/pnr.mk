# Place and route commands, included by the Makefile after synth.mk

# The stock OpenROAD flow, with laypnr in place of openroad
PNR_FLOW ?= $(FLOW_HOME)/Makefile
PNR_EXE ?= $(shell command -v laypnr)
PNR_CONFIG := syn/config.mk
PNR_SDC := syn/layout.sdc
# Two cores keep a shared machine usable
PNR_CORES ?= 2

# Place and route one synthesized top in its own folder, from a copy of the
# netlist and the layout constraints. The flow's own synthesis is skipped by
# marking its two outputs old with -o, so they must be in place first.
#   $(call pnr_run,TOP,NETLIST,WORKDIR)
pnr_results = $(abspath $(3))/results/asap7/$(1)/base
pnr_run = { rm -rf $(foreach kind,results logs reports objects,$(abspath $(3))/$(kind)/asap7/$(1)) && \
	mkdir -p $(call pnr_results,$(1),$(2),$(3)) && \
	cp $(2) $(call pnr_results,$(1),$(2),$(3))/1_2_yosys.v && \
	cp $(PNR_SDC) $(call pnr_results,$(1),$(2),$(3))/1_2_yosys.sdc && \
	$(MAKE) --no-print-directory -C $(3) -f $(PNR_FLOW) \
		DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$(1) WORK_HOME=$(abspath $(3)) \
		OPENROAD_EXE=$(PNR_EXE) SYNTH_NETLIST_FILES=$(abspath $(2)) NUM_CORES=$(PNR_CORES) \
		-o $(call pnr_results,$(1),$(2),$(3))/1_2_yosys.v \
		-o $(call pnr_results,$(1),$(2),$(3))/1_2_yosys.sdc \
		finish; }

pnr_version = $(PNR_EXE) -version
