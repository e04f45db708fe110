# Test list and recipes, included by the Makefile

MODEL_BUILD := $(BUILD)/model
UNIT_TESTS := tb_dma_sim tb_dma_verilator
TOP_TESTS :=
ALL_TESTS := test_model python_checks $(UNIT_TESTS) $(TOP_TESTS)

# Run one test command into its log and record the exit status
#   $(call run_test,NAME,COMMAND)
define run_test
	@echo "test: $(1)"
	@( $(2) ) > $(LOGS)/$(1).log 2>&1; echo "exit=$$?" >> $(LOGS)/$(1).log; tail -n 3 $(LOGS)/$(1).log
endef

$(LOGS)/expected.txt:
	@mkdir -p $(LOGS)
	@echo $(ALL_TESTS) > $@

# Reference model
test-model: $(LOGS)/expected.txt
	$(call run_test,test_model,$(MAKE) --no-print-directory -C dv/model BUILD=$(abspath $(MODEL_BUILD)) test)

test-python: $(LOGS)/expected.txt
	$(call run_test,python_checks,VOL_BUILD=$(abspath $(MODEL_BUILD)) $(PYTHON) dv/python/run_all.py)

# Unit and top-level testbenches in the simulator and in Verilator
#   $(call bench,NAME,FILELIST,TOP,CSOURCES,PLUSARGS)
define bench
t-$(1)-sim: $$(LOGS)/expected.txt
	$$(call run_test,$(1)_sim,$$(call sim_run,$(2),$(4),$(3),$$(SEED),$(5)))

t-$(1)-verilator: $$(LOGS)/expected.txt
	$$(call run_test,$(1)_verilator,$$(VERILATOR_SIM) -f $(2) $(4) --top-module $(3) --Mdir $$(BUILD)/$(1)_vl -o $(3) \
		&& $$(BUILD)/$(1)_vl/$(3) +verilator+seed+$$(SEED) +verilator+rand+reset+2 $(5))
endef

$(eval $(call bench,tb_dma,dv/unit/dma/tb_dma.f,tb_dma,,))

test-units: t-tb_dma-sim t-tb_dma-verilator

test-top: $(LOGS)/expected.txt
