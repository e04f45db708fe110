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
# marking its two outputs old with -o, so they must be in place first. A
# fourth argument names flow targets to make after finish, in a make call of
# their own, such as do-generate_abstract, which writes the LEF and the timing
# models of a block for the top above it. PNR_TARGETS names targets to make in
# place of finish, such as floorplan for a first look at a floorplan. The
# flow's make runs one job at a time, also where the blocks of a unit run side
# by side under make -j, because a parallel make of the flow looks for the
# constraints of a step before the step has written them.
#   $(call pnr_run,TOP,NETLIST,WORKDIR[,TARGETS])
pnr_results = $(abspath $(3))/results/asap7/$(1)/base
pnr_flow = $(MAKE) --no-print-directory -j1 -C $(3) -f $(PNR_FLOW) \
	DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$(1) WORK_HOME=$(abspath $(3)) \
	OPENROAD_EXE=$(PNR_EXE) SYNTH_NETLIST_FILES=$(abspath $(2)) NUM_CORES=$(PNR_CORES) \
	-o $(call pnr_results,$(1),$(2),$(3))/1_2_yosys.v \
	-o $(call pnr_results,$(1),$(2),$(3))/1_2_yosys.sdc
pnr_run = { rm -rf $(foreach kind,results logs reports objects,$(abspath $(3))/$(kind)/asap7/$(1)) && \
	mkdir -p $(call pnr_results,$(1),$(2),$(3)) && \
	cp $(2) $(call pnr_results,$(1),$(2),$(3))/1_2_yosys.v && \
	cp $(PNR_SDC) $(call pnr_results,$(1),$(2),$(3))/1_2_yosys.sdc && \
	$(call pnr_flow,$(1),$(2),$(3)) $(or $(PNR_TARGETS),finish) \
	$(if $(and $(4),$(if $(PNR_TARGETS),,yes)),&& $(call pnr_flow,$(1),$(2),$(3)) $(4)); }

# Equivalence checker
EQCHECK ?= eqcheck
EQCHECK_LIBS = $(SLOW_CORNER_LIBS) $(ADDITIONAL_LIBS)
EQCHECK_THREADS ?= 4
EQCHECK_WALL_S ?= 1800

# Prove a routed netlist equal to the RTL of its top, with the stages of its
# synthesis as hints and the top's parameters of its synthesis. The checker
# refuses inputs in its working folder, so they go one folder below it, and
# only its exit 0 is a pass. Unknown reference values are always held free, so
# the proof passes only where the netlist agrees whatever they hold. The
# findings that name one (kind x) and the reads past an end are printed.
# Units named in a seventh argument stay black boxes in the reference, as in
# the top of a partitioned layout, and are compared at their pins.
#   $(call pnr_equivalence,TOP,FILELIST,STAGES,NETLIST,DIR[,PARAMETERS[,BOXES]])
pnr_equivalence = { rm -rf $(5) && mkdir -p $(5)/in && \
	cp $(4) $(5)/in/net.v && cp -r $(3) $(5)/in/stages && \
	$(SYNTH) ref --top $(1) $(foreach setting,$(6),-G $(setting)) $(foreach box,$(7),--blackbox $(box)) \
		$(foreach lib,$(EQCHECK_LIBS),--lib $(lib)) -D VOL_RAM_MACROS -f $(2) \
		-o $(5)/in/ref.v --findings $(5)/in/findings.txt > $(5)/ref.log 2>&1 && \
	{ grep -h '^x \|can pass the end' $(5)/in/findings.txt | sed 's/^/equivalence: $(1) finding /'; true; } && \
	printf '%s\n' \
		"input_paths:" \
		"  - ['in/ref.v', 'in/ref.v.boxes']" \
		"  - ['in/net.v', 'in/ref.v.boxes']" \
		"verilog_design1_top: '$(1)'" \
		"verilog_design2_top: '$(1)'" \
		"liberty_files: [$(subst $(space),$(comma)$(space),$(foreach lib,$(EQCHECK_LIBS),'$(lib)'))]" \
		"mode: replace" \
		"golden_x: free" \
		"coarse_cells: true" \
		"clock: ['clk_i']" \
		"hints: ['in/stages']" \
		"threads: $(EQCHECK_THREADS)" \
		"budget_wall_s: $(EQCHECK_WALL_S)" \
		"report_json: report.json" > $(5)/job.yaml && \
	( cd $(5) && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; status=$$?; \
		grep -h 'Verdict:' eqcheck.log | sed 's/^.*Verdict:/equivalence: $(1)/'; exit $$status ); }

comma := ,
empty :=
space := $(empty) $(empty)
