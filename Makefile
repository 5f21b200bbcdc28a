BUILD := build
RESET_PORT := rst_n

include tools/tools.mk

TOP_LIST := rtl/om_top.f
SVA_LIST := rtl/om_sva.f
WAIVERS := rtl/lint_waivers.vlt
SDC := syn/om_top.sdc
TEST_MANIFEST := dv/tests.txt
KNOWN_ISSUES := dv/known_issues.txt
COVERAGE_WAIVERS := dv/coverage_waivers.txt
JOBS := $(shell nproc)
MODEL_TIMEOUT := 300

# PDK macros behind the RAM wrappers, and the models that declare them
MACRO_MODELS := rtl/common/sim/om_ram_models.f
MACRO_CELLS := fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39 fakeram7_64x256 \
	fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

# shipped builds of om_top
full_PARAMETERS := TILE_BITS=4 WORD_BITS=10 RECORD_BITS=14 BUCKET_BITS=12
sim_PARAMETERS := TILE_BITS=4 WORD_BITS=8 RECORD_BITS=14 BUCKET_BITS=12
pnr_PARAMETERS := TILE_BITS=1 WORD_BITS=8 RECORD_BITS=10 BUCKET_BITS=8
full_DEFINES := OM_RAM_MACROS
pnr_DEFINES := OM_RAM_MACROS
full_LINT_EXTRA := $(MACRO_MODELS)
pnr_LINT_EXTRA := $(MACRO_MODELS)
sim_LINT_EXTRA := $(SVA_LIST)
$(foreach build,full sim pnr,$(eval $(build)_TOP := om_top)$(eval $(build)_LISTS := $(TOP_LIST)))

LINT_BUILDS := full sim pnr
ELAB_BUILDS := full

build_options = $(addprefix -G,$($(1)_PARAMETERS)) $(addprefix -D,$($(1)_DEFINES)) \
	$(addprefix -f ,$($(1)_LISTS) $($(1)_LINT_EXTRA))
check_build = @$(if $($(1)_TOP),,echo "$(1) is not a build"; exit 1;) \
	for list in $($(1)_LISTS) $($(1)_LINT_EXTRA); do \
	  test -f $$list || { echo "$$list is missing"; exit 1; }; \
	done

TEST_OPTIONS = --manifest $(TEST_MANIFEST) --known-issues $(KNOWN_ISSUES) --out $(BUILD)/test
TESTS = $(shell $(SIM_TEST) $(TEST_OPTIONS) --list)

.PHONY: lint elab test cover coverage coverage-runs formal model model-test fit synth mutants versions clean print-lint-builds

lint: $(addprefix lint-,$(LINT_BUILDS))
	$(if $(LINT_BUILDS),,$(error no build to lint))

lint-%:
	$(call check_build,$*)
	verilator --lint-only -Wall --top-module $($*_TOP) $(wildcard $(WAIVERS)) $(call build_options,$*)
	slang -q --error-limit 0 -Wextra -Werror --top $($*_TOP) $(call build_options,$*)

elab: $(addprefix elab-,$(ELAB_BUILDS))
	$(if $(ELAB_BUILDS),,$(error no build to elaborate))

elab-%:
	$(call check_build,$*)
	$(call ELAB,$($*_TOP),$($*_PARAMETERS),$($*_DEFINES),$($*_LISTS))

# Each test leaves a verdict, and the summary counts them, so every test runs
# even when others fail.
.SECONDEXPANSION:
test: $$(addprefix test-,$$(TESTS))
	@$(SIM_TEST) $(TEST_OPTIONS) --summary

test-%:
	@rm -f $(BUILD)/test/$*/verdict
	@$(SIM_TEST) $(TEST_OPTIONS) --run $* || true

# Every test runs on Verilator with coverage, the top-level tests first because
# their model takes longest to build. The report fails on a failed test, a
# missing coverage file or a unit under target.
coverage:
	@$(MAKE) --no-print-directory -j $(JOBS) coverage-runs
	$(PYTHON) dv/coverage.py --manifest $(TEST_MANIFEST) --known-issues $(KNOWN_ISSUES) \
	  --waivers $(COVERAGE_WAIVERS) --runs $(BUILD)/coverage

coverage-runs: $$(addprefix coverage-,$$(filter top_%,$$(TESTS)) $$(filter-out top_%,$$(TESTS)))
	@true

# test-plan cover points, merged from the reports of the top-level tests
cover:
	$(PYTHON) dv/cover_merge.py --manifest $(TEST_MANIFEST) --out $(BUILD)/test

coverage-%:
	@rm -f $(BUILD)/coverage/$*/verdict
	@$(COVERAGE_TEST) $(TEST_OPTIONS) --out $(BUILD)/coverage --run $* || true

model:
	$(if $(wildcard model/*.m),,$(error no model in model/))
	@mkdir -p $(BUILD)/model
	@set -e; for source in model/*.m; do \
	  name=$$(basename $$source .m); \
	  rumur --output $(BUILD)/model/$$name.c $$source; \
	  cc -std=c11 -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  echo "model $$name"; \
	  timeout $(MODEL_TIMEOUT) $(BUILD)/model/$$name > $(BUILD)/model/$$name.log 2>&1 \
	    || { tail -n 30 $(BUILD)/model/$$name.log; echo; echo "model $$name failed or ran past $(MODEL_TIMEOUT) s"; exit 1; }; \
	  tail -n 4 $(BUILD)/model/$$name.log; \
	done

synth:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must name the OpenROAD flow scripts))
	$(call check_build,full)
	@mkdir -p $(BUILD)/synth
	$(call SYNTH,om_top,$(full_PARAMETERS),$(full_DEFINES),$(full_LISTS),$(SDC),$(BUILD)/synth) \
	  > $(BUILD)/synth/synth.log 2>&1 || { tail -n 30 $(BUILD)/synth/synth.log; exit 1; }
	@cat $(BUILD)/synth/results.txt
	@grep "worst slack by the estimate" $(BUILD)/synth/synth.log

# proofs of formal/*.sby; a bounded run is reported as bounded, never as proved
formal:
	$(PYTHON) formal/prove.py --out $(BUILD)/formal

# reference model self-tests and the fit check of the acceptance table
model-test:
	cd dv/model && $(PYTHON) -m pytest -q -p no:cacheprovider tests

fit:
	@mkdir -p $(BUILD)/fit
	cd dv/model && $(PYTHON) -m omodel.fit | tee ../../$(BUILD)/fit/fit.txt
	@grep -q "^result: fits" $(BUILD)/fit/fit.txt

mutants:
	$(if $(wildcard dv/mutants/run.py),,$(error dv/mutants/run.py is missing))
	$(PYTHON) dv/mutants/run.py --out $(BUILD)/mutants

versions:
	@$(TOOL_VERSIONS); verilator --version; slang --version; rumur --version

print-lint-builds:
	@echo $(LINT_BUILDS)

clean:
	rm -rf $(BUILD)/test $(BUILD)/coverage $(BUILD)/models $(BUILD)/synth $(BUILD)/model $(BUILD)/mutants $(BUILD)/formal
