# Gate-level runs, included by the Makefile

GATE := $(BUILD)/gate
GATE_TOP := vol_top_layout

# Netlist files of the top. The synthesized netlist of make synth-layout is the
# default, and a netlist stitched from routed units can be named instead.
GATE_NETLIST ?= $(BUILD)/synth/$(GATE_TOP)/$(GATE_TOP).v

# The PDK's cell models where they lie, and the RAM macros as RTL models
GATE_CELL_DIR ?= $(PLATFORM_DIR)/verilog/stdcell
GATE_CELLS = $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
GATE_MACROS := $(shell grep '^rtl/macros/.*\.sv$$' rtl/macros/vol_macros.f)

GATE_TEST ?= modes
GATE_SEED ?= $(SEED)
GATE_PLUSARGS = +seed=$(GATE_SEED) +test=$(GATE_TEST)

# Run a command into a log, print its progress lines and time, and pass only
# on exit 0 with a summary of no failed check
#   $(call gate_step,NAME,LOG,COMMAND)
define gate_step
	@echo "gate: $(1), log in $(2)"
	@start=$$(date +%s); ( $(3) ) > $(2) 2>&1; status=$$?; seconds=$$(( $$(date +%s) - start )); \
	grep -E '^(\[[0-9]+\]|FAIL|tb_|tb summary|testbench)' $(2); \
	if [ $$status = 0 ] && grep -Eq '^tb summary: [1-9][0-9]* passed, 0 failed' $(2); then \
		echo "gate: $(1) PASS in $$seconds s"; \
	else \
		echo "gate: $(1) FAIL (exit $$status) after $$seconds s"; exit 1; \
	fi
endef

.PHONY: gate-level gate-level-routed

# Run the test on the RTL of the layout build, then on the netlist from an
# unknown state with every reset register and control output checked after
# each reset release. The netlist run must show the reset check.
gate-level:
	@test -n "$(wildcard $(GATE_CELL_DIR)/*RVT*.v)" || { echo "gate: no RVT cell models in $(GATE_CELL_DIR)"; exit 1; }
	@for file in $(GATE_NETLIST) $(GATE_CELLS) $(GATE_MACROS); do \
		test -f $$file || { echo "gate: $$file is missing (make synth-layout writes the netlist)"; exit 1; }; \
	done
	@mkdir -p $(GATE)
	$(call gate_step,RTL of $(GATE_TOP) with test $(GATE_TEST) at seed $(GATE_SEED),$(GATE)/rtl.log,\
		$(call sim_run,$(TOP_F),dv/model/vol_model_all.c,tb,$(GATE_SEED),-GLayout=1 $(GATE_PLUSARGS)))
	$(PYTHON) scripts/gate_registers.py --top $(GATE_TOP) --scope u_dut --out $(GATE)/vol_gate_registers.svh \
		$(GATE_NETLIST)
	$(call gate_step,netlist of $(GATE_TOP) with test $(GATE_TEST) at seed $(GATE_SEED),$(GATE)/netlist.log,\
		$(call sim_gate,dv/tb/tb_gate.f,$(GATE_NETLIST) $(GATE_MACROS) $(GATE_CELLS) dv/model/vol_model_all.c,tb,\
		$(GATE_SEED),VOL_GATE VOL_GATE_RESETS,$(GATE),Layout=1,$(GATE_PLUSARGS)))
	@grep -Eq '^tb_gate_reset: [1-9][0-9]* passed, 0 failed' $(GATE)/netlist.log || \
		{ echo "gate: the reset check of the netlist did not run"; exit 1; }

# Routed units of make pnr, stitched into the glue of the top. The top hands
# type parameters to vol_csr and vol_dma, which a black box cannot take, so the
# glue synthesis builds these two with the ports of the text and the stitch
# takes them out again. The other units stay black boxes.
GATE_ROUTED ?= $(BUILD)/pnr/results/asap7
GATE_STITCH := $(BUILD)/gate_routed
GATE_UNITS := $(SYNTH_UNITS)
GATE_KEPT := vol_csr vol_dma
GATE_BOXES := $(filter-out $(GATE_KEPT),$(GATE_UNITS))
GATE_UNIT_FILES := $(foreach unit,$(GATE_UNITS),$(GATE_STITCH)/units/$(unit).v)

# A folder of synthesized unit netlists (UNIT/UNIT.v, as make pnr writes them
# before the layout) can stand in for units that are not routed yet. The run
# names the source of every unit and ends with a line that says whether every
# unit was routed.
GATE_FALLBACK ?=

# Netlists of one unit, routed or synthesized. A unit laid out in blocks
# (PNR_BLOCKS_UNIT) has the netlist of its top, whose synthesized copy has the
# parameters of the boxes dropped, and one netlist per block, and all of them go
# into the unit's file.
gate_routed = $(foreach design,$(1) $(PNR_BLOCKS_$(1)),$(GATE_ROUTED)/$(design)/base/6_final.v)
gate_synthesized = $(if $(PNR_BLOCKS_$(1)),$(GATE_FALLBACK)/$(1)/$(1)_layout.v \
	$(foreach block,$(PNR_BLOCKS_$(1)),$(GATE_FALLBACK)/$(block)/$(block).v),$(GATE_FALLBACK)/$(1)/$(1).v)

# Copy the netlists of one unit, so that a layout run cannot change them under
# the simulator
#   $(call gate_copy,UNIT)
gate_copy = routed="$(call gate_routed,$(1))"; synthesized="$(if $(GATE_FALLBACK),$(call gate_synthesized,$(1)))"; \
	if ls $$routed > /dev/null 2>&1; then \
		cat $$routed > $(GATE_STITCH)/units/$(1).v && echo "$(1) routed $$routed" >> $(GATE_STITCH)/sources.txt && \
		echo "gate: $(1): routed netlist $$routed" || exit 1; \
	elif [ -n "$$synthesized" ] && ls $$synthesized > /dev/null 2>&1; then \
		cat $$synthesized > $(GATE_STITCH)/units/$(1).v && \
		echo "$(1) synthesized $$synthesized" >> $(GATE_STITCH)/sources.txt && \
		echo "gate: $(1): SYNTHESIZED netlist $$synthesized, no routed netlist in $(GATE_ROUTED)" || exit 1; \
	else \
		echo "gate: $(1): no routed netlist in $(GATE_ROUTED)$(if $(GATE_FALLBACK), and no synthesized one in $(GATE_FALLBACK))"; \
		exit 1; \
	fi

# Copy the netlists, then synthesize the glue, stitch and check every unit
# port, and run the gate-level test on the result
gate-level-routed:
	@rm -rf $(GATE_STITCH) && mkdir -p $(GATE_STITCH)/units
	@$(foreach unit,$(GATE_UNITS),$(call gate_copy,$(unit));) true
	@start=$$(date +%s); status=0; \
	echo "gate: glue of $(GATE_TOP) with $(words $(GATE_BOXES)) units as boxes"; \
	$(call synth_glue,$(GATE_TOP),$(LAYOUT_F),$(GATE_STITCH)/glue,$(GATE_BOXES),$(GATE_KEPT)) && \
	$(PYTHON) scripts/gate_stitch.py --top $(GATE_TOP) --glue $(GATE_STITCH)/glue/$(GATE_TOP).v \
		--units "$(GATE_UNITS)" --out $(GATE_STITCH)/$(GATE_TOP).v $(GATE_UNIT_FILES) && \
	$(MAKE) --no-print-directory gate-level GATE=$(GATE_STITCH) \
		GATE_NETLIST="$(GATE_STITCH)/$(GATE_TOP).v $(GATE_UNIT_FILES)" || status=1; \
	seconds=$$(( $$(date +%s) - start )); \
	routed=$$(awk '$$2 == "routed" { printf "%s%s", sep, $$1; sep = " " }' $(GATE_STITCH)/sources.txt); \
	synthesized=$$(awk '$$2 == "synthesized" { printf "%s%s", sep, $$1; sep = " " }' $(GATE_STITCH)/sources.txt); \
	result=$$( [ $$status = 0 ] && echo PASS || echo FAIL ); \
	if [ -z "$$synthesized" ]; then \
		echo "gate-level-routed: $$result in $$seconds s, all $(words $(GATE_UNITS)) units routed"; \
	else \
		echo "gate-level-routed: $$result in $$seconds s, NOT all units routed:" \
			"$$(echo $$routed | wc -w) of $(words $(GATE_UNITS)) routed ($${routed:-none}), synthesized:" $$synthesized; \
	fi; \
	exit $$status
