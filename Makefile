# Volery-MIMO build and test

BUILD ?= build
LOGS := $(BUILD)/logs
SEED ?= 1
JOBS ?= $(shell nproc)
PYTHON ?= python3

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk

RTL_F := rtl/vol.f
LAYOUT_F := rtl/vol_layout.f
RTL_SV := $(shell grep -h '^rtl/.*\.sv$$' $(RTL_F) $(LAYOUT_F))
FORMAT_SV := $(RTL_SV) $(wildcard dv/tb/*.sv dv/tests/*.sv dv/unit/*/*.sv dv/formal/*.sv dv/mutants/*.sv)


VERILATOR ?= verilator
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall
VERILATOR_BUILD := $(VERILATOR) --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
	-O2 -j $(JOBS)

# The unit benches run for seconds, so their C++ is built without optimization
# to shorten the build. They also treat the random start values as edges. The top-level testbench does not, because a rising clock edge at
# time 0 would run the design's assertions on random state before its reset
# falls.
VERILATOR_SIM := $(VERILATOR_BUILD) -CFLAGS -O0 --x-initial-edge

# The top-level testbench is built once, with coverage. Its hot code is
# compiled at -O1, which takes a third of the processor time of Verilator's
# default -Os and runs as fast. The code run once at start-up stays at
# Verilator's -O0, because its coverage tables form one function that gcc had
# not compiled at -O1 after half an hour.
VERILATOR_TOP := $(VERILATOR_BUILD) --coverage-line --coverage-user -MAKEFLAGS OPT_FAST=-O1

.PHONY: all check-tools pnr pnr-report pnr-equivalence test-verilator-top mutants mutants-equivalence formal lint lint-verilator lint-slang lint-format test elab clean synth synth-layout synth-units \
	test-header test-model test-python test-units test-top test-mutants seeds test-verilator-256

all: lint test elab formal coverage

# Every tool that the checks call must be on the path
check-tools:
	@for tool in $(VERILATOR) slang verible-verilog-format gcc $(PYTHON) $(SIM) $(SYNTH) sby yosys yosys-abc yices-smt2 z3 bitwuzla; do \
		command -v $$tool >/dev/null || { echo "check-tools: missing $$tool"; exit 1; }; \
		echo "check-tools: $$tool found"; \
	done

# ---------------------------------------------------------------------------
# Lint: Verilator and slang on each shipped build, Verible format
# ---------------------------------------------------------------------------

lint: lint-verilator lint-slang lint-format

lint-verilator:
	@echo "lint: Verilator on the full build"
	$(VERILATOR_LINT) lint/verilator.vlt -f $(RTL_F) --top-module vol_top
	@echo "lint: Verilator on the layout build"
	$(VERILATOR_LINT) lint/verilator.vlt -f $(LAYOUT_F) --top-module vol_top_layout
	@echo "lint: Verilator on the layout build without assertions, for synchronous uses of the reset"
	$(VERILATOR) --lint-only -Wno-lint -Wno-style -Wwarn-SYNCASYNCNET -DSYNTHESIS -f $(LAYOUT_F) --top-module vol_top_layout

lint-slang:
	@echo "lint: slang on the full build"
	slang -q -f $(RTL_F) --top vol_top
	@echo "lint: slang on the layout build"
	slang -q -f $(LAYOUT_F) --top vol_top_layout

lint-format:
	@echo "lint: Verible format of $(words $(FORMAT_SV)) files"
	verible-verilog-format --verify --inplace $(FORMAT_SV)

# ---------------------------------------------------------------------------
# Elaboration by the synthesis front end
# ---------------------------------------------------------------------------

elab:
	@echo "elab: full build"
	$(call elab_run,vol_top,$(RTL_F))
	@echo "elab: layout build"
	$(call elab_run,vol_top_layout,$(LAYOUT_F))

# ---------------------------------------------------------------------------
# Synthesis at the slow corner, outside the per-landing checks
# ---------------------------------------------------------------------------

SYNTH_UNITS := vol_csr vol_mon vol_seq vol_dma vol_ingest vol_gram vol_chol \
	vol_chbuf vol_mf vol_llr vol_sweep vol_trellis

synth:
	@echo "synth: full build"
	$(call synth_run,vol_top,$(RTL_F),$(BUILD)/synth/vol_top)
	$(call synth_summary,$(BUILD)/synth,vol_top)

synth-layout:
	@echo "synth: layout build"
	$(call synth_run,vol_top_layout,$(LAYOUT_F),$(BUILD)/synth/vol_top_layout)
	$(call synth_summary,$(BUILD)/synth,vol_top_layout)

synth-units:
	$(foreach unit,$(SYNTH_UNITS),$(call synth_run,$(unit),$(RTL_F),$(BUILD)/synth/$(unit)) &&) true
	$(call synth_summary,$(BUILD)/synth,$(SYNTH_UNITS))

# ---------------------------------------------------------------------------
# Layout of units, outside the per-landing checks
# ---------------------------------------------------------------------------

# Each unit is synthesized as its own top in the configuration of the 64-lane
# layout build and then placed and routed at the slow and fast corners, one
# unit after the other. A unit that fails does not stop the units after it.
PNR_UNITS ?= vol_csr vol_dma vol_ingest vol_gram vol_chbuf vol_mf vol_llr vol_chol vol_sweep \
	vol_trellis vol_seq vol_mon
PNR_PARAMETERS := Cfg=vol_pkg::VolCfgLayout
PNR := $(BUILD)/pnr
PNR_SYNTH := $(PNR)/synth

# A unit with blocks is laid out in parts. Its blocks are laid out side by
# side, each with its LEF abstract and timing models, and then the unit's own
# top, synthesized with the blocks as black boxes, is laid out with the blocks
# in place, so that the nets between them are routed too.
PNR_BLOCKS_vol_trellis := vol_trellis_search vol_trellis_array
PNR_JOBS ?= 2
PNR_DESIGNS = $(foreach unit,$(PNR_UNITS),$(PNR_BLOCKS_$(unit)) $(unit))

# Lay out one unit as a whole
#   $(call pnr_whole,UNIT)
pnr_whole = echo "pnr: synthesis of $(1)"; \
	if $(call synth_run,$(1),$(RTL_F),$(PNR_SYNTH)/$(1),$(PNR_SYNTH)/$(1)/stages,$(PNR_PARAMETERS)) && \
		echo "pnr: layout of $(1)" && \
		$(call pnr_run,$(1),$(PNR_SYNTH)/$(1)/$(1).v,$(PNR)) > $(PNR)/$(1).log 2>&1; \
	then echo "pnr: $(1) routed"; else echo "pnr: $(1) failed"; status=1; fi

# Lay out the blocks of one unit, then its top. The flow's netlist reader takes
# no parameters on an instance, so they are dropped from the boxes in the
# copy that the layout reads. PNR_KEEP_BLOCKS=1 keeps the blocks of an
# earlier run, with their abstracts, and lays out the top alone.
#   $(call pnr_parts,UNIT)
pnr_blocks = $(if $(PNR_KEEP_BLOCKS),\
	ls $(foreach block,$(PNR_BLOCKS_$(1)),$(foreach file,$(block).lef $(block)_WC.lib $(block)_BC.lib 6_final.v,\
		$(PNR)/results/asap7/$(block)/base/$(file))) > /dev/null && echo "pnr: blocks of $(1) kept from an earlier run",\
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(foreach block,$(PNR_BLOCKS_$(1)),pnr-block-$(block)))
pnr_parts = echo "pnr: blocks of $(1): $(PNR_BLOCKS_$(1))"; \
	if $(call pnr_blocks,$(1)); then \
		echo "pnr: synthesis of $(1) with its blocks as boxes"; \
		if $(call synth_boxed,$(1),$(RTL_F),$(PNR_SYNTH)/$(1),$(PNR_SYNTH)/$(1)/stages,$(PNR_PARAMETERS),$(PNR_BLOCKS_$(1))) && \
			sed -E 's/^( *($(subst $(space),|,$(PNR_BLOCKS_$(1))))) \#\(.*\)( .*\($$)/\1\3/' \
				$(PNR_SYNTH)/$(1)/$(1).v > $(PNR_SYNTH)/$(1)/$(1)_layout.v && \
			echo "pnr: layout of the top of $(1)" && \
			$(call pnr_run,$(1),$(PNR_SYNTH)/$(1)/$(1)_layout.v,$(PNR)) > $(PNR)/$(1).log 2>&1; \
		then echo "pnr: $(1) routed"; else echo "pnr: $(1) failed"; status=1; fi; \
	else echo "pnr: a block of $(1) failed, so its top is not laid out"; status=1; fi

pnr:
	@mkdir -p $(PNR)
	@status=0; $(foreach unit,$(PNR_UNITS),$(if $(PNR_BLOCKS_$(unit)),$(call pnr_parts,$(unit)),$(call pnr_whole,$(unit)));) \
	$(PYTHON) scripts/pnr_report.py $(PNR) $(PNR_DESIGNS) && test $$status = 0

# One block of a partitioned unit, with its abstract
pnr-block-%:
	@echo "pnr: synthesis of $*"
	@if $(call synth_run,$*,$(RTL_F),$(PNR_SYNTH)/$*,$(PNR_SYNTH)/$*/stages,$(PNR_PARAMETERS)) && \
		echo "pnr: layout of $*" && \
		$(call pnr_run,$*,$(PNR_SYNTH)/$*/$*.v,$(PNR),do-generate_abstract) > $(PNR)/$*.log 2>&1; \
	then echo "pnr: $* routed"; else echo "pnr: $* failed"; exit 1; fi

pnr-report:
	$(PYTHON) scripts/pnr_report.py $(PNR) $(PNR_DESIGNS)

# Prove each routed netlist of make pnr equal to the RTL of its unit, in the
# same configuration. The top of a partitioned unit is compared with its RTL
# with the blocks as boxes.
pnr-equivalence:
	@status=0; $(foreach design,$(PNR_DESIGNS),echo "pnr: equivalence of $(design)"; \
		$(call pnr_equivalence,$(design),$(RTL_F),$(PNR_SYNTH)/$(design)/stages,$(PNR)/results/asap7/$(design)/base/6_final.v,$(abspath $(PNR))/equivalence/$(design),$(PNR_PARAMETERS),$(PNR_BLOCKS_$(design))) || \
		{ echo "pnr: $(design) not proved"; status=1; };) \
	test $$status = 0

# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------

include dv/tests.mk
include dv/coverage.mk
include dv/gate.mk

# Name the top-level Verilator build first, so that it starts at once. It and
# its runs are the longest chain of the test, and make would otherwise start
# it after most of the other jobs.
test:
	@rm -rf $(LOGS)
	@mkdir -p $(LOGS)
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(TOP_VL)/tb test-header test-model test-python test-units \
		test-top test-mutants
	@$(PYTHON) scripts/summarize.py $(LOGS) dv/known_failures.txt

# ---------------------------------------------------------------------------
# Long runs outside the per-landing checks
# ---------------------------------------------------------------------------

# Unit and top-level tests at more seeds, each seed with its own logs
SEEDS ?= 2 3 4 5

seeds:
	@status=0; for seed in $(SEEDS); do \
		echo "seeds: seed $$seed"; \
		rm -rf $(BUILD)/seeds/$$seed && mkdir -p $(BUILD)/seeds/$$seed; \
		echo $(UNIT_TESTS) $(TOP_TESTS) > $(BUILD)/seeds/$$seed/expected.txt; \
		$(MAKE) --no-print-directory -k -j$(JOBS) LOGS=$(BUILD)/seeds/$$seed SEED=$$seed test-units test-top; \
		$(PYTHON) scripts/summarize.py $(BUILD)/seeds/$$seed dv/known_failures.txt || status=1; \
	done; exit $$status

# Mutants: deliberate test bugs applied to copies, every row with its own test

MUTANT_UNITS ?= csr seq dma ingest gram chol chbuf mf trellis sweep llr mon

mutants:
	@echo "mutants: units $(MUTANT_UNITS)"
	$(PYTHON) scripts/mutants.py --build $(BUILD)/mutants run --units $(MUTANT_UNITS) \
		--jobs $(JOBS) --seed $(SEED) --waivers dv/mutants/waivers.txt

# Proofs with the open formal tools, outside the per-landing checks. A bounded
# proof carries its depth in the name of its file, and make -j runs the proofs
# side by side. The longest proofs are listed first, so that the last ones to
# finish are short.
FORMAL := $(BUILD)/formal
FORMAL_PROOFS := trellis_ctx_order gram_bound trellis_ctx_cover llr_pack_order seq_end_order dma_wr_bmc14 \
	sweep_grid_layout dma_rd_order sweep_grid_full sweep_grid_cover llr_pack_bytes_bmc4 chbuf_owner mf_fifo_order \
	dma_fifo_order dma_fifo_cover mf_fifo_cover
FORMAL_WHAT_gram_bound := Gram sum bound of vol_gram_prep, unbounded (k-induction, depth 3)
FORMAL_WHAT_dma_fifo_order := order, loss and duplication in vol_dma_fifo at depth 4, unbounded (k-induction, depth 8)
FORMAL_WHAT_dma_fifo_cover := push into the full vol_dma_fifo with a pop, cover (depth 8)
FORMAL_WHAT_mf_fifo_order := order, loss and duplication in vol_mf_fifo at depth 4, unbounded (pdr)
FORMAL_WHAT_mf_fifo_cover := pop from the full vol_mf_fifo, cover (depth 10)
FORMAL_WHAT_dma_rd_order := read order, outstanding limit and arbitration of vol_dma_rd, unbounded (k-induction, depth 4)
FORMAL_WHAT_seq_end_order := in-order job end and status write order of vol_seq_end, unbounded (k-induction, depth 3)
FORMAL_WHAT_chbuf_owner := entry ownership of vol_chbuf with four estimates a group, unbounded (k-induction, depth 6)
FORMAL_WHAT_trellis_ctx_order := RE contexts of vol_trellis_drive at 64 lanes, unbounded (k-induction, depth 6)
FORMAL_WHAT_trellis_ctx_cover := final step of a second RE after a release in vol_trellis_drive, cover (depth 20)
FORMAL_WHAT_llr_pack_order := strobes, chunk ends and byte counts of vol_llr_pack, unbounded (k-induction, depth 2)
FORMAL_WHAT_llr_pack_bytes_bmc4 := byte order of vol_llr_pack, bounded at depth 4
FORMAL_WHAT_dma_wr_bmc14 := burst, beat and status write order of vol_dma_wr, bounded at depth 14
FORMAL_WHAT_sweep_grid_layout := grid point of every lane that vol_sweep may drive, 64 lanes, unbounded (pdr)
FORMAL_WHAT_sweep_grid_full := grid point of every lane that vol_sweep may drive, 256 lanes, unbounded (pdr)
FORMAL_WHAT_sweep_grid_cover := last lane of the last pass of both depths in vol_sweep at 64 lanes, cover (depth 20)

formal: $(addprefix formal-,$(FORMAL_PROOFS))

# Pass a proof only on PASS. The run leaves a file named after its result in its
# folder, and an induction that neither closes nor fails ends as UNKNOWN with a
# nonzero exit, as does a TIMEOUT from the file's own limit.
formal-%:
	@mkdir -p $(FORMAL)
	@echo "formal: $(FORMAL_WHAT_$*)"
	@sby -f -d $(FORMAL)/$* dv/formal/$*.sby; status=$$?; \
	result=$$(cd $(FORMAL)/$* 2>/dev/null && ls PASS FAIL UNKNOWN TIMEOUT ERROR CANCELLED 2>/dev/null | head -n 1); \
	if [ $$status -eq 0 ] && [ "$$result" = PASS ]; then \
		echo "formal: $* PASS"; \
	else \
		echo "formal: $* ended with $${result:-no result} (exit $$status)"; exit 1; \
	fi

# Proofs of the surviving rows alone, each run by the mutant runner after its test on
# the row's own copy, as in make test
MUTANT_PROOF_IDS := $(sort $(basename $(notdir $(wildcard dv/mutants/m*.ys dv/mutants/m*.sby dv/mutants/m*.formal))))

mutants-equivalence:
	@echo "mutants: proofs of $(MUTANT_PROOF_IDS)"
	$(PYTHON) scripts/mutants.py --build $(BUILD)/mutants run --ids $(MUTANT_PROOF_IDS) \
		--jobs $(JOBS) --seed $(SEED) --waivers dv/mutants/waivers.txt

clean:
	rm -rf $(BUILD)
