# Line, branch and cover-point coverage with Verilator, included by the Makefile

COV_DIR := $(BUILD)/coverage

# Keep Verilator's default C++ optimization, which leaves the code run once at
# start-up at -O0. The coverage tables of the top level form one function that
# gcc had not compiled at -O1 after half an hour.
COV_VERILATOR := $(filter-out -CFLAGS -O1,$(VERILATOR_SIM)) --coverage-line --coverage-user
COV_VERILATOR_TOP := $(filter-out -CFLAGS -O1,$(VERILATOR_TOP)) --coverage-line --coverage-user
COV_RUN_ARGS := +verilator+seed+$(SEED) +verilator+rand+reset+2 +cover
COV_MODEL := $(abspath $(COV_DIR))/model/libvol_model.a
COV_RUNS :=

.PHONY: coverage

# Build one bench with coverage into a folder of its own. Verilator's own make
# runs outside the job server of this make, so that its -j applies to every
# build.
#   $(call cov_build,NAME,FILELIST,TOP,CSOURCES,OPTIONS[,VERILATOR])
define cov_build
$$(COV_DIR)/$(1)/$(3): $(RTL_SV) $(2) $(wildcard $(dir $(2))*.sv*)
	@echo "coverage: build $(1)"
	@mkdir -p $$(COV_DIR)/logs
	$(if $(findstring $(COV_MODEL),$(4)),@$$(MAKE) --no-print-directory -C dv/model \
		BUILD=$$(abspath $$(COV_DIR))/model lib > /dev/null)
	@MAKEFLAGS= $$(or $(6),$$(COV_VERILATOR)) --timescale 1ns/1ps -CFLAGS -I$$(CURDIR)/dv/model -f $(2) $(4) $(5) \
		--top-module $(3) --Mdir $$(COV_DIR)/$(1) -o $(3) > $$(COV_DIR)/logs/$(1)_build.log 2>&1 \
		|| { tail -n 20 $$(COV_DIR)/logs/$(1)_build.log; exit 1; }
endef

# Run one build into its own data file. A run that fails writes no data,
# and the summary then names it.
#   $(call cov_run,RUN,BUILD,TOP,PLUSARGS)
define cov_run
COV_RUNS += $(1)
$$(COV_DIR)/$(1).dat: $$(COV_DIR)/$(2)/$(3)
	@echo "coverage: run $(1)"
	@rm -f $$@
	-@$$(COV_DIR)/$(2)/$(3) $$(COV_RUN_ARGS) +verilator+coverage+file+$$@ $(4) \
		> $$(COV_DIR)/logs/$(1).log 2>&1; echo "exit=$$$$?" >> $$(COV_DIR)/logs/$(1).log
endef

# Top-level testbench at 64 lanes, whose lines are those of the full build.
# The throughput tests are left out, because their targets hold at 256 lanes
# only and a failing run writes no data.
$(eval $(call cov_build,tb_top64,dv/tb/tb.f,tb,$(COV_MODEL) -LDFLAGS -lm,-GLayout=1,$(COV_VERILATOR_TOP)))

$(eval $(call cov_run,top_default,tb_top64,tb,+seed=$(SEED)))
$(eval $(call cov_run,top_outer_points,tb_top64,tb,+seed=3 +test=outer_points))
$(eval $(call cov_run,top_malformed_timing,tb_top64,tb,+seed=5 +test=malformed_timing))
$(eval $(call cov_run,top_trellis_jobs,tb_top64,tb,+seed=$(SEED) \
	+test=trellis$(comma)trellis_exhaustive$(comma)trellis_recovery))
$(eval $(call cov_run,top_trellis_shapes,tb_top64,tb,+seed=$(SEED) +test=trellis_shapes))
$(eval $(call cov_run,top_trellis_invariant,tb_top64,tb,+seed=$(SEED) +test=trellis_invariant))
$(eval $(call cov_run,top_linear,tb_top64,tb,+seed=$(SEED) +test=linear))
$(eval $(call cov_run,top_whiten,tb_top64,tb,+seed=$(SEED) +test=whiten))
$(eval $(call cov_run,top_stress,tb_top64,tb,+seed=$(SEED) +test=stress))
$(eval $(call cov_run,top_faults,tb_top64,tb,+seed=$(SEED) +test=faults))

# Unit benches, the lane-array ones at 64 lanes
$(eval $(call cov_build,tb_dma,dv/unit/dma/tb_dma.f,tb_dma,,))
$(eval $(call cov_build,tb_lanes64,dv/unit/lanes/tb_lanes.f,tb_lanes,$(MODEL_DPI_C),-GLayout=1))
$(eval $(call cov_build,tb_chol,dv/unit/chol/tb_chol.f,tb_chol,$(CHOL_C),))
$(eval $(call cov_build,tb_chbuf,dv/unit/chbuf/tb_chbuf.f,tb_chbuf,,))
$(eval $(call cov_build,tb_trellis64,dv/unit/trellis/tb_trellis.f,tb_trellis,$(MODEL_DPI_C),-GLayout=1))
$(eval $(call cov_build,tb_select64,dv/unit/select/tb_select.f,tb_select,,-GLayout=1))
$(eval $(call cov_build,tb_whiten,dv/unit/whiten/tb_whiten.f,tb_whiten,,))

$(eval $(call cov_run,tb_dma,tb_dma,tb_dma,))
$(eval $(call cov_run,tb_lanes64,tb_lanes64,tb_lanes,))
$(eval $(call cov_run,tb_chol,tb_chol,tb_chol,+groups=60 +seed=$(SEED) \
	+dump=$(abspath $(COV_DIR))/chol_factors.txt))
$(eval $(call cov_run,tb_chbuf,tb_chbuf,tb_chbuf,))
$(eval $(call cov_run,tb_trellis64,tb_trellis64,tb_trellis,))
$(eval $(call cov_run,tb_select64,tb_select64,tb_select,+seed=$(SEED)))
$(eval $(call cov_run,tb_whiten,tb_whiten,tb_whiten,))

coverage: $(COV_RUNS:%=$(COV_DIR)/%.dat)
	@$(PYTHON) scripts/coverage.py --dir $(COV_DIR) --exclusions dv/coverage_exclusions.txt \
		--runs $(COV_RUNS)
