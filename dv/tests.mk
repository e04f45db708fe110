# Test list and recipes, included by the Makefile

MODEL_BUILD := $(BUILD)/model
UNIT_TESTS :=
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
$(MODEL_BUILD)/libvol_model.so: $(MODEL_C) $(wildcard dv/model/*.h)
	@mkdir -p $(MODEL_BUILD)
	$(CC) $(CFLAGS_MODEL) -shared -o $@ $(MODEL_C) -lm

$(MODEL_BUILD)/test_model: $(MODEL_C) dv/model/test_model.c $(wildcard dv/model/*.h)
	@mkdir -p $(MODEL_BUILD)
	$(CC) $(CFLAGS_MODEL) -o $@ $(MODEL_C) dv/model/test_model.c -lm

test-model: $(LOGS)/expected.txt
	$(call run_test,test_model,$(MAKE) --no-print-directory $(MODEL_BUILD)/test_model && $(MODEL_BUILD)/test_model)

test-python: $(LOGS)/expected.txt
	$(call run_test,python_checks,$(MAKE) --no-print-directory $(MODEL_BUILD)/libvol_model.so && VOL_MODEL_LIB=$(MODEL_BUILD)/libvol_model.so $(PYTHON) dv/python/run_all.py)

test-units: $(LOGS)/expected.txt

test-top: $(LOGS)/expected.txt
