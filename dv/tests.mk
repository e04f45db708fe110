# Test list and recipes, included by the Makefile

MODEL_BUILD := $(BUILD)/model
comma := ,
UNIT_BENCHES := tb_dma tb_lanes tb_lanes64 tb_trellis tb_trellis64 tb_select tb_select64 tb_chol tb_chbuf \
	tb_whiten
TOP_VL_TESTS := outer_points malformed_timing trellis_jobs trellis_shapes trellis_invariant linear whiten stress faults \
	dense prior_ceiling prior_own end_order mode_history

# The lane-array benches at 256 lanes run in Verilator outside make test, because
# the simulator runs them at that size and Verilator at 64 lanes
VL_256_BENCHES := tb_lanes tb_trellis tb_select
VL_BENCHES := $(filter-out $(VL_256_BENCHES),$(UNIT_BENCHES))
COV_BENCHES := $(VL_BENCHES)
UNIT_TESTS := $(UNIT_BENCHES:%=%_sim) $(VL_BENCHES:%=%_verilator) chol_accuracy
TOP_TESTS := tb_top_sim tb_top_random tb_throughput tb_short_streams tb_outer_points tb_malformed_timing tb_trellis_jobs \
	tb_trellis_shapes tb_trellis_invariant tb_trellis_throughput tb_linear_sim tb_whiten tb_stress tb_faults tb_dense \
	tb_recoveries_wide tb_prior_ceiling tb_prior_own tb_end_order tb_mode_history tb_top_verilator $(TOP_VL_TESTS:%=tb_top_verilator_%)
ALL_TESTS := reg_header test_model python_checks factor_bound review_cases $(UNIT_TESTS) $(TOP_TESTS) mutants

# Run one test command into its log and record the exit status and the wall
# clock seconds. The mutant runner orders its runs by these seconds.
#   $(call run_test,NAME,COMMAND)
define run_test
	@echo "test: $(1)"
	@start=$$(date +%s); ( $(2) ) > $(LOGS)/$(1).log 2>&1; echo "exit=$$?" >> $(LOGS)/$(1).log; \
		echo "seconds=$$(($$(date +%s) - start))" >> $(LOGS)/$(1).log; tail -n 4 $(LOGS)/$(1).log
endef

$(LOGS)/expected.txt:
	@mkdir -p $(LOGS)
	@echo $(ALL_TESTS) > $@

# Register header matches the package and compiles with the version it gives
test-header: $(LOGS)/expected.txt
	$(call run_test,reg_header,$(PYTHON) scripts/gen_reg_header.py $(BUILD)/vol_regs.h && diff sw/vol_regs.h $(BUILD)/vol_regs.h && \
		gcc -std=c11 -pedantic -Wall -Wextra -Werror -Isw -o $(BUILD)/vol_regs_check dv/sw/vol_regs_check.c && \
		$(BUILD)/vol_regs_check && echo reg_header: 2 passed$(comma) 0 failed)

# Reference model. Its library and programs are built here once, and every
# later user of the model build folder depends on this target, so that a
# parallel make never relinks a binary while another target runs it.
test-model: $(LOGS)/expected.txt
	$(call run_test,test_model,$(MAKE) --no-print-directory -C dv/model BUILD=$(abspath $(MODEL_BUILD)) all lib test)

test-python: test-model
	$(call run_test,python_checks,VOL_BUILD=$(abspath $(MODEL_BUILD)) $(PYTHON) dv/python/run_all.py)
	$(call run_test,factor_bound,VOL_BUILD=$(abspath $(MODEL_BUILD)) $(PYTHON) dv/python/check_factor.py --bound)
	$(call run_test,review_cases,$(MAKE) --no-print-directory -C dv/model BUILD=$(abspath $(MODEL_BUILD)) \
		$(abspath $(MODEL_BUILD))/libvol_model.so && VOL_BUILD=$(abspath $(MODEL_BUILD)) \
		$(PYTHON) dv/python/check_review.py)

# Build a Verilator model in its own folder, with the log beside it. Verilator
# skips a build whose inputs are unchanged, so the model keeps its date and the
# coverage data of its runs stays current. A failed build removes the model, so
# that no test runs a stale one.
#   $(call vl_build,MODEL,COMMAND)
define vl_build
	@echo "build: $(1)"
	@mkdir -p $(dir $(1))
	@MAKEFLAGS= $(2) > $(dir $(1))build.log 2>&1 || { rm -f $(1); tail -n 20 $(dir $(1))build.log; exit 1; }
endef

# Unit and top-level testbenches in the simulator and in Verilator. The
# benches of COV_BENCHES are built once in Verilator, with coverage, and their
# runs in make test leave coverage data beside their logs, which make coverage
# takes. Coverage changes the draws of their random generators, so their
# stimulus is that of the coverage build. The other benches have a plain build.
# The token @RUN@ in the plusargs becomes sim or verilator, so that the two
# runs of a bench never write one file.
#   $(call bench,NAME,FILELIST,TOP,CSOURCES,OPTIONS,PLUSARGS)
define bench
t-$(1)-sim: $$(LOGS)/expected.txt
	$$(call run_test,$(1)_sim,$$(call sim_run,$(2),$(4),$(3),$$(SEED),--timescale 1ns/1ps $(5) $(subst @RUN@,sim,$(6))))
$(if $(filter $(1),$(COV_BENCHES)),$(call bench_coverage,$(1),$(2),$(3),$(4),$(5),$(6)),$(call bench_plain,$(1),$(2),$(3),$(4),$(5),$(6)))
endef

define bench_plain
$$(BUILD)/$(1)_vl/$(3): FORCE
	$$(call vl_build,$$@,$$(VERILATOR_SIM) --timescale 1ns/1ps -CFLAGS -I$$(CURDIR)/dv/model -f $(2) $(4) $(5) \
		--top-module $(3) --Mdir $$(BUILD)/$(1)_vl -o $(3))

t-$(1)-verilator: $$(BUILD)/$(1)_vl/$(3) | $$(LOGS)/expected.txt
	$$(call run_test,$(1)_verilator,$$(BUILD)/$(1)_vl/$(3) +verilator+seed+$$(SEED) +verilator+rand+reset+2 $(subst @RUN@,verilator,$(6)))
endef

define bench_coverage
$$(BUILD)/$(1)_cov/$(3): FORCE
	$$(call vl_build,$$@,$$(COV_VERILATOR) --timescale 1ns/1ps -CFLAGS -I$$(CURDIR)/dv/model -f $(2) $(4) $(5) \
		--top-module $(3) --Mdir $$(BUILD)/$(1)_cov -o $(3))

t-$(1)-verilator $$(LOGS)/$(1)_verilator.dat: $$(BUILD)/$(1)_cov/$(3) | $$(LOGS)/expected.txt
	$$(call run_test,$(1)_verilator,rm -f $$(LOGS)/$(1)_verilator.dat && $$(BUILD)/$(1)_cov/$(3) \
		+verilator+seed+$$(SEED) +verilator+rand+reset+2 +verilator+coverage+file+$$(LOGS)/$(1)_verilator.dat $(subst @RUN@,verilator,$(6)))
endef

MODEL_DPI_C := dv/model/vol_fixed.c dv/model/vol_stages.c dv/model/vol_trellis.c dv/model/vol_model_dpi.c
CHOL_C := dv/model/vol_fixed.c dv/model/vol_stages.c dv/model/vol_trellis.c dv/model/vol_linear.c \
	dv/model/vol_memory.c dv/model/vol_model.c dv/unit/chol/tb_chol_dpi.c
CHOL_DUMP := $(abspath $(BUILD))/chol_factors_@RUN@.txt

$(eval $(call bench,tb_dma,dv/unit/dma/tb_dma.f,tb_dma,,))
$(eval $(call bench,tb_lanes,dv/unit/lanes/tb_lanes.f,tb_lanes,$(MODEL_DPI_C),))
$(eval $(call bench,tb_lanes64,dv/unit/lanes/tb_lanes.f,tb_lanes,$(MODEL_DPI_C),-GLayout=1))
$(eval $(call bench,tb_chol,dv/unit/chol/tb_chol.f,tb_chol,$(CHOL_C),,+groups=60 +seed=$(SEED) +dump=$(CHOL_DUMP)))
$(eval $(call bench,tb_chbuf,dv/unit/chbuf/tb_chbuf.f,tb_chbuf,,))
$(eval $(call bench,tb_trellis,dv/unit/trellis/tb_trellis.f,tb_trellis,$(MODEL_DPI_C),))
$(eval $(call bench,tb_trellis64,dv/unit/trellis/tb_trellis.f,tb_trellis,$(MODEL_DPI_C),-GLayout=1))
$(eval $(call bench,tb_select,dv/unit/select/tb_select.f,tb_select,,,+seed=$(SEED)))
$(eval $(call bench,tb_whiten,dv/unit/whiten/tb_whiten.f,tb_whiten,,))
$(eval $(call bench,tb_select64,dv/unit/select/tb_select.f,tb_select,,-GLayout=1,+seed=$(SEED)))

# Accuracy of the factors against double precision, from the Verilator run's dump
t-chol-accuracy: t-tb_chol-verilator
	$(call run_test,chol_accuracy,$(PYTHON) dv/unit/chol/check_factors.py $(subst @RUN@,verilator,$(CHOL_DUMP)))

test-units: $(UNIT_BENCHES:%=t-%-sim) $(VL_BENCHES:%=t-%-verilator) t-chol-accuracy

test-verilator-256:
	@rm -rf $(BUILD)/logs_256 && mkdir -p $(BUILD)/logs_256
	@echo $(VL_256_BENCHES:%=%_verilator) > $(BUILD)/logs_256/expected.txt
	-@$(MAKE) --no-print-directory -k -j$(JOBS) LOGS=$(BUILD)/logs_256 $(VL_256_BENCHES:%=t-%-verilator)
	@$(PYTHON) scripts/summarize.py $(BUILD)/logs_256 dv/known_failures.txt

# Top-level testbench: the default tests in the simulator and from a random
# start state, throughput and the single directed tests on their own
TOP_F := dv/tb/tb.f

t-tb_top-sim: $(LOGS)/expected.txt
	$(call run_test,tb_top_sim,$(call sim_run,$(TOP_F),dv/model/vol_model_all.c,tb,$(SEED),+seed=$(SEED)))

t-tb_top-random: $(LOGS)/expected.txt
	$(call run_test,tb_top_random,$(call sim_run_random,$(TOP_F),dv/model/vol_model_all.c,tb,$(SEED),vol_top,+seed=$(SEED)))

# One directed top-level test in the simulator, with its own seed
#   $(call top_test,NAME,SEED,PLUSARGS)
define top_test
t-$(subst _,-,$(1)): $$(LOGS)/expected.txt
	$$(call run_test,$(1),$$(call sim_run,$$(TOP_F),dv/model/vol_model_all.c,tb,$(2),+seed=$(2) $(3)))
endef

$(eval $(call top_test,tb_throughput,$$(SEED),+test=throughput))
$(eval $(call top_test,tb_short_streams,$$(SEED),+test=short_streams))
$(eval $(call top_test,tb_outer_points,3,+test=outer_points))
$(eval $(call top_test,tb_malformed_timing,5,+test=malformed_timing))

# Trellis search and whitening at the top level
$(eval $(call top_test,tb_trellis_jobs,$$(SEED),+test=trellis$$(comma)trellis_exhaustive$$(comma)trellis_recovery))
$(eval $(call top_test,tb_trellis_shapes,$$(SEED),+test=trellis_shapes))
$(eval $(call top_test,tb_trellis_invariant,$$(SEED),+test=trellis_invariant))
$(eval $(call top_test,tb_trellis_throughput,$$(SEED),+test=trellis_throughput))
$(eval $(call top_test,tb_whiten,$$(SEED),+test=whiten))

# Hostile input in every mode, and the job after each fault
$(eval $(call top_test,tb_stress,$$(SEED),+test=stress))
$(eval $(call top_test,tb_faults,$$(SEED),+test=faults))

# Densest shape in every mode back to back, and recoveries past 16 bits
$(eval $(call top_test,tb_dense,$$(SEED),+test=dense))
$(eval $(call top_test,tb_recoveries_wide,$$(SEED),+test=recoveries_wide))

# A priori input at the metric ceiling and of one bit alone, and job ends at fixed memory timing
$(eval $(call top_test,tb_prior_ceiling,7,+test=prior_ceiling))
$(eval $(call top_test,tb_prior_own,17,+test=prior_own))
$(eval $(call top_test,tb_end_order,11,+test=end_order))
$(eval $(call top_test,tb_mode_history,13,+test=mode_history))

# Deliberate test bugs of dv/mutants/mutants.csv, each against its own test,
# and the proof of each surviving row that has one, on the row's own copy.
# The runs of make test stand for the unmutated runs of the tests that the
# table names, and a test stops at its first failed check or simulator error,
# which already kills its mutant.
MUTANT_TESTS := tb_top tb_dma tb_chol tb_chbuf tb_lanes tb_trellis tb_linear tb_whiten tb_streams tb_trellis_top \
	tb_trellis_macros
MUTANT_STOP := FAIL |\[[0-9]+\] FAIL: |tb_[a-z0-9]+: (MISMATCH|error:|FAILED)|$(SIM_ERROR_LINE)

test-mutants: $(LOGS)/expected.txt $(MUTANT_TESTS:%=t-%-sim)
	$(call run_test,mutants,$(PYTHON) scripts/mutants.py --build $(abspath $(BUILD))/mutants run \
		--jobs $(JOBS) --seed $(SEED) --waivers dv/mutants/waivers.txt --known-failures dv/known_failures.txt \
		--baseline-logs $(abspath $(LOGS)) --stop-on '$(MUTANT_STOP)')

# The linear test is also a bench, so that mutants of linear mode can name it
$(eval $(call bench,tb_linear,dv/tb/tb.f,tb,dv/model/vol_model_all.c,,+seed=$(SEED) +test=linear))

# The trellis jobs are also a bench, so that mutants of the trellis tables can name it
$(eval $(call bench,tb_trellis_top,dv/tb/tb.f,tb,dv/model/vol_model_all.c,,+seed=$(SEED) \
	+test=trellis$$(comma)trellis_exhaustive$$(comma)trellis_recovery))

# The short streams are also a bench, so that mutants of the preparation rate can name it
$(eval $(call bench,tb_streams,dv/tb/tb.f,tb,dv/model/vol_model_all.c,,+seed=$(SEED) +test=short_streams))

# Trellis unit bench on the RAM macro models, which leave the read data unknown after a
# write to a single-port macro. It catches a stage that takes a memory word past the read
# that fetched it.
$(eval $(call bench,tb_trellis_macros,dv/unit/trellis/tb_trellis_macros.f,tb_trellis,$(MODEL_DPI_C),))

# Top-level testbench in Verilator at 64 lanes, from a random start state. It
# is built once with coverage, and every run writes its data beside its log.
# Its model library is built in a folder of its own, so that this build never
# relinks the library that test-model is writing.
TOP_VL := $(BUILD)/tb_top_vl
TOP_VL_MODEL := $(BUILD)/tb_top_vl_model
TOP_VL_RUN = rm -f $(2) && $(TOP_VL)/tb +verilator+seed+$(1) +verilator+rand+reset+2 +seed=$(1) +cover \
	+verilator+coverage+file+$(2)

# Relink the testbench when the model library changes, because Verilator does
# not track a library named on its command line.
$(TOP_VL)/tb: FORCE
	@$(MAKE) --no-print-directory -C dv/model BUILD=$(abspath $(TOP_VL_MODEL)) lib > /dev/null
	@if [ $(TOP_VL_MODEL)/libvol_model.a -nt $@ ]; then rm -f $@; fi
	$(call vl_build,$@,$(VERILATOR_TOP) --timescale 1ns/1ps -f $(TOP_F) \
		$(abspath $(TOP_VL_MODEL))/libvol_model.a -LDFLAGS -lm -GLayout=1 --top-module tb --Mdir $(TOP_VL) -o tb)

t-tb_top-verilator $(LOGS)/tb_top_verilator.dat: $(TOP_VL)/tb | $(LOGS)/expected.txt
	$(call run_test,tb_top_verilator,$(call TOP_VL_RUN,$(SEED),$(LOGS)/tb_top_verilator.dat))

# One directed top-level test in the Verilator build above
#   $(call top_test_verilator,NAME,SEED,PLUSARGS)
define top_test_verilator
t-tb_top-verilator-$(subst _,-,$(1)) $$(LOGS)/tb_top_verilator_$(1).dat: $$(TOP_VL)/tb | $$(LOGS)/expected.txt
	$$(call run_test,tb_top_verilator_$(1),$$(call TOP_VL_RUN,$(2),$$(LOGS)/tb_top_verilator_$(1).dat) $(3))
endef

$(eval $(call top_test_verilator,outer_points,3,+test=outer_points))
$(eval $(call top_test_verilator,malformed_timing,5,+test=malformed_timing))
$(eval $(call top_test_verilator,trellis_jobs,$$(SEED),+test=trellis$$(comma)trellis_exhaustive$$(comma)trellis_recovery))
$(eval $(call top_test_verilator,trellis_shapes,$$(SEED),+test=trellis_shapes))
$(eval $(call top_test_verilator,trellis_invariant,$$(SEED),+test=trellis_invariant))
$(eval $(call top_test_verilator,linear,$$(SEED),+test=linear))
$(eval $(call top_test_verilator,whiten,$$(SEED),+test=whiten))
$(eval $(call top_test_verilator,stress,$$(SEED),+test=stress))
$(eval $(call top_test_verilator,faults,$$(SEED),+test=faults))
$(eval $(call top_test_verilator,dense,$$(SEED),+test=dense))
$(eval $(call top_test_verilator,prior_ceiling,7,+test=prior_ceiling))
$(eval $(call top_test_verilator,prior_own,17,+test=prior_own))
$(eval $(call top_test_verilator,end_order,11,+test=end_order))
$(eval $(call top_test_verilator,mode_history,13,+test=mode_history))

test-top: t-tb_top-sim t-tb_top-random t-tb-throughput t-tb-short-streams t-tb-outer-points t-tb-malformed-timing \
	t-tb-trellis-jobs t-tb-trellis-shapes t-tb-trellis-invariant t-tb-trellis-throughput t-tb_linear-sim \
	t-tb-whiten t-tb-stress t-tb-faults t-tb-dense t-tb-recoveries-wide t-tb-prior-ceiling t-tb-prior-own t-tb-end-order \
	t-tb-mode-history t-tb_top-verilator \
	$(foreach t,$(TOP_VL_TESTS),t-tb_top-verilator-$(subst _,-,$(t)))

# The top-level testbench in Verilator alone
test-verilator-top:
	@rm -rf $(LOGS)
	@mkdir -p $(LOGS)
	@echo tb_top_verilator $(TOP_VL_TESTS:%=tb_top_verilator_%) > $(LOGS)/expected.txt
	-@$(MAKE) --no-print-directory -k -j$(JOBS) t-tb_top-verilator \
		$(foreach t,$(TOP_VL_TESTS),t-tb_top-verilator-$(subst _,-,$(t)))
	@$(PYTHON) scripts/summarize.py $(LOGS) dv/known_failures.txt
