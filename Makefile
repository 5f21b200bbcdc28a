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
# -j for a sub-make, unless it runs under a job server that it then shares
SUBMAKE_JOBS = $(if $(filter --jobserver-auth=%,$(MAKEFLAGS)),,-j $(JOBS))
# C++ objects of the Verilator models, shared by their builds
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

# PDK macros behind the RAM wrappers, and the models that declare them
MACRO_MODELS := rtl/common/sim/om_ram_models.f
MACRO_CELLS := fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39 fakeram7_64x256 \
	fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

# shipped builds of om_top
full_PARAMETERS := TILE_BITS=4 WORD_BITS=10 RECORD_BITS=14 BUCKET_BITS=12 GROUP_BITS=12 SLOT_BITS=14 \
	ACL_WORD_BITS=10 ACL_ROW_BITS=10
sim_PARAMETERS := TILE_BITS=4 WORD_BITS=8 RECORD_BITS=14 BUCKET_BITS=12 GROUP_BITS=10 SLOT_BITS=12 \
	ACL_WORD_BITS=8 ACL_ROW_BITS=7
pnr_PARAMETERS := TILE_BITS=1 WORD_BITS=8 RECORD_BITS=10 BUCKET_BITS=8 GROUP_BITS=8 SLOT_BITS=10 \
	ACL_WORD_BITS=6 ACL_ROW_BITS=5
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

.PHONY: lint-format lint elab test cover coverage coverage-all coverage-runs coverage-all-runs coverage-models coverage-model-builds formal model model-test fit synth pnr pnr-gate mutants versions clean print-lint-builds

RTL_SOURCES = $(sort $(wildcard rtl/*/*.v rtl/*/*.sv rtl/*/*.vh rtl/*/sim/*.v))

lint: lint-format $(addprefix lint-,$(LINT_BUILDS))
	$(if $(LINT_BUILDS),,$(error no build to lint))

# every RTL file in Verible's format
lint-format:
	$(if $(RTL_SOURCES),,$(error no RTL source found))
	@status=0; for file in $(RTL_SOURCES); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "$$file is not in Verible's format"; status=1; }; \
	done; exit $$status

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

# Top-level rows of make coverage. With every unit row they cover each line, branch and checker cover point
# that all rows of dv/tests.txt cover (verification document, section Line and branch coverage), which make
# coverage-all checks at each release.
COVERAGE_TOP_ROWS := top_ecc top_ecmp_window_edges

# rows of make coverage and of make coverage-all, the top-level rows first because they run longest
COVERAGE_ROWS = $(COVERAGE_TOP_ROWS) $(filter-out top_%,$(TESTS))
COVERAGE_ALL_ROWS = $(filter top_%,$(TESTS)) $(filter-out top_%,$(TESTS))
COVERAGE_REPORT = $(PYTHON) dv/coverage.py --manifest $(TEST_MANIFEST) --known-issues $(KNOWN_ISSUES) \
	--waivers $(COVERAGE_WAIVERS) --runs $(BUILD)/coverage

# Each row runs on Verilator with coverage and waits for its model, which is built once for all the rows that
# share it. The report fails on a failed row of the run, a missing coverage file or a unit under target.
coverage:
	@$(MAKE) --no-print-directory $(SUBMAKE_JOBS) coverage-runs
	$(COVERAGE_REPORT) --report $(BUILD)/coverage/report --rows $(COVERAGE_ROWS)

# every row, outside CI, with the figures of the rows of make coverage beside and any point that they miss
coverage-all:
	@$(MAKE) --no-print-directory $(SUBMAKE_JOBS) coverage-all-runs
	$(COVERAGE_REPORT) --report $(BUILD)/coverage/report_all --rows $(COVERAGE_ALL_ROWS) --set $(COVERAGE_ROWS)

coverage-runs: $$(addprefix coverage-,$$(COVERAGE_ROWS))
	@true

coverage-all-runs: $$(addprefix coverage-,$$(COVERAGE_ALL_ROWS))
	@true

# Every Verilator model of the coverage runs, the largest first. Under make -j
# the compile jobs of the builds share make's job slots.
COVERAGE_MODELS = $(shell $(COVERAGE_TEST) $(TEST_OPTIONS) --list-models)
# read once, at its first use
COVERAGE_MODEL_OF = $(eval COVERAGE_MODEL_OF := $$(shell $(COVERAGE_TEST) $(TEST_OPTIONS) --list-model-of))$(COVERAGE_MODEL_OF)
# the test whose model build stands for the model of test $(1)
model_of = $(patsubst $(1)=%,%,$(filter $(1)=%,$(COVERAGE_MODEL_OF)))
# the models of make coverage alone, the largest first
COVERAGE_SET_MODELS = $(filter $(foreach row,$(COVERAGE_ROWS),$(call model_of,$(row))),$(COVERAGE_MODELS))

coverage-models:
	@$(MAKE) --no-print-directory $(SUBMAKE_JOBS) coverage-model-builds

coverage-model-builds: $$(addprefix coverage-model-,$$(COVERAGE_MODELS))
	@true

coverage-model-%:
	@MODEL_BUILD_JOBSERVER=1 $(COVERAGE_TEST) $(TEST_OPTIONS) --build $*

# test-plan cover points, merged from the reports of the top-level tests
cover:
	$(PYTHON) dv/cover_merge.py --manifest $(TEST_MANIFEST) --out $(BUILD)/test

coverage-%: coverage-model-$$(call model_of,$$*)
	@rm -f $(BUILD)/coverage/$*/verdict
	@$(COVERAGE_TEST) $(TEST_OPTIONS) --out $(BUILD)/coverage --run $* || true

# every model must pass as committed, and every superseded rule in
# model/refuted.txt must fail with its stated message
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
	@set -e; grep -v '^#' model/refuted.txt | grep . | while read -r name constant message; do \
	  run=$$name-$$constant; \
	  sed "s/^\( *$$constant\) : false;/\1 : true;/" model/$$name.m > $(BUILD)/model/$$run.m; \
	  grep -q "^ *$$constant : true;" $(BUILD)/model/$$run.m \
	    || { echo "model $$name has no constant $$constant"; exit 1; }; \
	  rumur --output $(BUILD)/model/$$run.c $(BUILD)/model/$$run.m; \
	  cc -std=c11 -O2 -mcx16 -o $(BUILD)/model/$$run $(BUILD)/model/$$run.c -lpthread; \
	  echo "model $$name with $$constant, must fail"; \
	  status=0; timeout $(MODEL_TIMEOUT) $(BUILD)/model/$$run > $(BUILD)/model/$$run.log 2>&1 || status=$$?; \
	  if [ $$status -eq 0 ]; then echo "model $$name with $$constant found no counterexample"; exit 1; fi; \
	  if [ $$status -eq 124 ]; then echo "model $$name with $$constant ran past $(MODEL_TIMEOUT) s"; exit 1; fi; \
	  grep -qF -- "$$message" $(BUILD)/model/$$run.log \
	    || { tail -n 30 $(BUILD)/model/$$run.log; echo; echo "model $$name with $$constant failed otherwise than by: $$message"; exit 1; }; \
	  echo "counterexample found: $$message"; \
	  tail -n 4 $(BUILD)/model/$$run.log; \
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
	$(PYTHON) formal/prove.py --out $(BUILD)/formal $(if $(FORMAL_JOBS),--jobs $(FORMAL_JOBS))

# Place and route. The pnr build of om_top has about 720,000 cells after
# synthesis, far past what one layout run takes, so it is laid out unit by unit
# from one config and the constraints above. The glue of om_top and of om_mem
# around its levels is left out.
LAYOUT_CONFIG := syn/pnr/config.mk
LAYOUT_FIGURES := syn/pnr/layout_figures.py
ROUTED_NETS := syn/pnr/routed_nets.tcl
GATE_TESTBENCH := syn/pnr/om_top_gate_tb.sv
GATE_TESTS := dv/tests_netlist.txt
GATE_TEST_NAME := netlist_table
PNR_UNITS := om_kin om_dir om_spt om_eng om_mem_level om_res om_ecmp om_acl om_upd om_csr
om_dir_PARAMETER_NAMES := RECORD_BITS BUCKET_BITS
om_eng_PARAMETER_NAMES := TILE_BITS WORD_BITS
om_mem_level_PARAMETER_NAMES := TILE_BITS WORD_BITS
om_ecmp_PARAMETER_NAMES := GROUP_BITS SLOT_BITS
om_acl_PARAMETER_NAMES := ACL_WORD_BITS ACL_ROW_BITS
om_upd_PARAMETER_NAMES := TILE_BITS WORD_BITS RECORD_BITS BUCKET_BITS GROUP_BITS SLOT_BITS ACL_WORD_BITS ACL_ROW_BITS
om_csr_PARAMETER_NAMES := TILE_BITS WORD_BITS RECORD_BITS BUCKET_BITS GROUP_BITS SLOT_BITS ACL_WORD_BITS ACL_ROW_BITS
unit_parameters = $(filter $(addsuffix =%,$($(1)_PARAMETER_NAMES)),$(pnr_PARAMETERS))
unit_layout = $(BUILD)/pnr/$(1)/flow
unit_reports = $(call unit_layout,$(1))/reports/asap7/$(1)/base
unit_routed = $(call unit_layout,$(1))/results/asap7/$(1)/base/6_final.v
unit_netlist = $(BUILD)/pnr/$(1)/synth/$(1).v
# final DEF read by OpenROAD: $(call routed_nets,unit)
routed_nets = env -u MAKEFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(LAYOUT_CONFIG)) \
	WORK_HOME=$(abspath $(call unit_layout,$(1))) DESIGN_NAME=$(1) SYNTH_NETLIST_FILES=$(abspath $(call unit_netlist,$(1))) NUM_CORES=1 \
	OPENROAD_EXE=$(shell command -v openroad) RUN_SCRIPT=$(abspath $(ROUTED_NETS)) RUN_LOG_NAME_STEM=6_routed_nets run
elapsed = echo "$(1): $$(( $$(date +%s) - $(2) )) s" >> $(BUILD)/pnr/$(3)/times.txt

# Each unit and the gate-level test leave a verdict, and the summary counts them.
pnr:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must name the OpenROAD flow scripts))
	@for unit in $(PNR_UNITS) gate; do $(MAKE) --no-print-directory pnr-$$unit || true; done
	@failed=0; for unit in $(PNR_UNITS) gate; do \
	  verdict=$$(cat $(BUILD)/pnr/$$unit/verdict 2>/dev/null || echo "no verdict"); \
	  echo "$$unit: $$verdict"; \
	  test "$$verdict" = "pass" || failed=$$((failed + 1)); \
	done; \
	test $$failed -eq 0 || { echo "$$failed of the layout checks failed"; exit 1; }

pnr-gate:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must name the OpenROAD flow scripts))
	$(call check_build,pnr)
	@rm -rf $(BUILD)/pnr/gate && mkdir -p $(BUILD)/pnr/gate
	@echo "gate: synthesis of om_top"
	@start=$$(date +%s); \
	$(call SYNTH,om_top,$(pnr_PARAMETERS),$(pnr_DEFINES),$(pnr_LISTS),$(SDC),$(BUILD)/pnr/gate/synth) \
	  > $(BUILD)/pnr/gate/synth.log 2>&1 \
	  || { tail -n 20 $(BUILD)/pnr/gate/synth.log; echo "synthesis failed" > $(BUILD)/pnr/gate/verdict; exit 1; }; \
	$(call elapsed,synthesis,$$start,gate)
	@echo "gate: reset from unknown values"
	@start=$$(date +%s); \
	$(call GATE_SIM,om_top_gate_tb,+incdir+rtl/include -f $(MACRO_MODELS) $(BUILD)/pnr/gate/synth/om_top.v $(GATE_TESTBENCH)) \
	  > $(BUILD)/pnr/gate/reset.log 2>&1; status=$$?; \
	$(call elapsed,reset test,$$start,gate); \
	grep "^gate reset:" $(BUILD)/pnr/gate/reset.log || echo "the reset test printed no result"; \
	if [ $$status -eq 0 ] && grep -q "^gate reset:" $(BUILD)/pnr/gate/reset.log; then \
	  echo pass > $(BUILD)/pnr/gate/reset.verdict; \
	else \
	  tail -n 20 $(BUILD)/pnr/gate/reset.log; echo "reset test failed" > $(BUILD)/pnr/gate/reset.verdict; \
	fi
	@echo "gate: $(GATE_TEST_NAME) through the ports"
	@start=$$(date +%s); \
	{ $(call GATE_FILE_LIST,$(BUILD)/pnr/gate/synth/om_top.v,$(BUILD)/pnr/gate/netlist.f) && \
	  $(GATE_TEST) --manifest $(GATE_TESTS) --known-issues /dev/null --out $(BUILD)/pnr/gate/test \
	    --models $(BUILD)/pnr/gate/models --run $(GATE_TEST_NAME); } > $(BUILD)/pnr/gate/table.log 2>&1; \
	$(call elapsed,$(GATE_TEST_NAME),$$start,gate); \
	cat $(BUILD)/pnr/gate/table.log; \
	verdict=$$(cat $(BUILD)/pnr/gate/test/$(GATE_TEST_NAME)/verdict 2>/dev/null || echo "fail no verdict"); \
	echo "$$verdict" > $(BUILD)/pnr/gate/table.verdict
	@cat $(BUILD)/pnr/gate/times.txt
	@reset=$$(cat $(BUILD)/pnr/gate/reset.verdict); table=$$(cat $(BUILD)/pnr/gate/table.verdict); \
	if [ "$$reset" = pass ] && [ "$$table" = pass ]; then \
	  echo pass > $(BUILD)/pnr/gate/verdict; \
	else \
	  echo "reset test: $$reset; $(GATE_TEST_NAME): $$table" > $(BUILD)/pnr/gate/verdict; cat $(BUILD)/pnr/gate/verdict; exit 1; \
	fi

pnr-%:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must name the OpenROAD flow scripts))
	$(if $(filter $*,$(PNR_UNITS)),,$(error $* is not a layout unit))
	@rm -rf $(BUILD)/pnr/$* && mkdir -p $(BUILD)/pnr/$*
	@echo "$*: synthesis"
	@start=$$(date +%s); \
	$(call SYNTH,$*,$(call unit_parameters,$*),$(pnr_DEFINES),$(pnr_LISTS),$(SDC),$(BUILD)/pnr/$*/synth,$(BUILD)/pnr/$*/synth/stages) \
	  > $(BUILD)/pnr/$*/synth.log 2>&1 \
	  || { tail -n 20 $(BUILD)/pnr/$*/synth.log; echo "synthesis failed" > $(BUILD)/pnr/$*/verdict; exit 1; }; \
	$(call elapsed,synthesis,$$start,$*)
	@echo "$*: place and route"
	@start=$$(date +%s); \
	$(call PNR_FLOW,$*,$(call unit_netlist,$*),$(LAYOUT_CONFIG),$(call unit_layout,$*)) \
	  > $(BUILD)/pnr/$*/flow.log 2>&1 \
	  || { tail -n 20 $(BUILD)/pnr/$*/flow.log; echo "place and route failed" > $(BUILD)/pnr/$*/verdict; exit 1; }; \
	$(call elapsed,place and route,$$start,$*)
	@echo "$*: routed nets of the final layout"
	@start=$$(date +%s); status=0; \
	$(call routed_nets,$*) > $(BUILD)/pnr/$*/routed_nets.log 2>&1 \
	  || { tail -n 20 $(BUILD)/pnr/$*/routed_nets.log; status=1; }; \
	$(call PNR_WIRING,$*,$(call unit_netlist,$*),$(LAYOUT_CONFIG),$(call unit_layout,$*)) \
	  > $(BUILD)/pnr/$*/wiring.log 2>&1 \
	  || { tail -n 20 $(BUILD)/pnr/$*/wiring.log; status=1; }; \
	echo $$status > $(BUILD)/pnr/$*/routed.status; \
	$(call elapsed,routed nets,$$start,$*)
	@$(PYTHON) $(LAYOUT_FIGURES) --require-met $(call unit_reports,$*) > $(BUILD)/pnr/$*/figures.txt; \
	  echo $$? > $(BUILD)/pnr/$*/figures.status; cat $(BUILD)/pnr/$*/figures.txt
	@echo "$*: equivalence of the routed netlist"
	@start=$$(date +%s); \
	($(call EQUIV,$*,$(call unit_parameters,$*),$(pnr_DEFINES),$(pnr_LISTS),$(call unit_routed,$*),$(BUILD)/pnr/$*/synth/stages,$(BUILD)/pnr/$*/equivalence)) \
	  > $(BUILD)/pnr/$*/equivalence.log 2>&1; \
	echo $$? > $(BUILD)/pnr/$*/equivalence.status; \
	$(call elapsed,equivalence,$$start,$*); \
	tail -n 1 $(BUILD)/pnr/$*/equivalence.log
	@cat $(BUILD)/pnr/$*/times.txt
	@routed=$$(cat $(BUILD)/pnr/$*/routed.status); figures=$$(cat $(BUILD)/pnr/$*/figures.status); \
	equivalence=$$(cat $(BUILD)/pnr/$*/equivalence.status); \
	if [ "$$routed" = 0 ] && [ "$$figures" = 0 ] && [ "$$equivalence" = 0 ]; then \
	  echo pass > $(BUILD)/pnr/$*/verdict; \
	else \
	  echo "routed nets exit $$routed, figures exit $$figures, equivalence exit $$equivalence" > $(BUILD)/pnr/$*/verdict; \
	  cat $(BUILD)/pnr/$*/verdict; exit 1; \
	fi

# reference model self-tests and the fit check of the acceptance table
model-test:
	cd dv/model && $(PYTHON) -m pytest -q -p no:cacheprovider tests

fit:
	@mkdir -p $(BUILD)/fit
	cd dv/model && $(PYTHON) -m omodel.fit | tee ../../$(BUILD)/fit/fit.txt
	@grep -q "^result: fits" $(BUILD)/fit/fit.txt

# MUTANT_CLEAN_FROM names make test's folder of this tree, whose passing runs
# then stand for the mutants' clean runs.
mutants:
	$(if $(wildcard dv/mutants/run.py),,$(error dv/mutants/run.py is missing))
	$(PYTHON) dv/mutants/run.py --out $(BUILD)/mutants $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS)) \
	  $(if $(MUTANT_CLEAN_FROM),--clean-from $(MUTANT_CLEAN_FROM))

versions:
	@$(TOOL_VERSIONS); verilator --version; slang --version; rumur --version; openroad -version

print-lint-builds:
	@echo $(LINT_BUILDS)

clean:
	rm -rf $(BUILD)/test $(BUILD)/coverage $(BUILD)/models $(BUILD)/synth $(BUILD)/pnr $(BUILD)/model $(BUILD)/mutants $(BUILD)/formal
