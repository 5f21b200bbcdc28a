# The checks of .ci/run under one make -j: the proofs, the tests, the model builds' compile jobs, the coverage
# runs and the mutants all take their slots from its job server, so the machine is neither idle nor overloaded
# whatever its number of cores. Each check leaves its log, exit status and times in build/ci.
include Makefile

SHELL := /bin/bash
CI := $(BUILD)/ci
CI_CHECKS := formal test lint-format $(addprefix lint-,$(LINT_BUILDS)) elab model-test coverage cover mutants
# the models of om_top that the rows of make coverage run; the model at the place-and-route geometry is built
# only when one of those rows needs it
TOP_MODELS = $(filter top_%,$(COVERAGE_SET_MODELS))

.PHONY: ci print-ci-checks

# The proofs start first, the longest first, then the models of om_top that make coverage needs, because they and the
# coverage runs of its top-level rows are the longest chain; the tests follow, the longest first.
ci: ci-formal $$(addprefix coverage-model-,$$(TOP_MODELS)) $(addprefix ci-,$(filter-out formal,$(CI_CHECKS)))
	@true

ci-coverage: $$(addprefix coverage-model-,$$(TOP_MODELS))

# the mutants take their clean runs from the tests just run, and the cover points are read from them
ci-cover ci-mutants: ci-test
ci-mutants: CHECK_OPTIONS := MUTANT_CLEAN_FROM=$(BUILD)/test
# The proofs run one at a time in one slot: a pool of them that took further slots of the job server kept make
# from starting any other job until the last proof was done, in one run on 6 cores for 16 minutes.
ci-formal: CHECK_OPTIONS := FORMAL_JOBS=1

ci-%:
	@mkdir -p $(CI); start=$$(date +%s); TIMEFORMAT='%R %U %S'; \
	{ time $(MAKE) --no-print-directory $* $(CHECK_OPTIONS) > $(CI)/$*.log 2>&1; } 2> $(CI)/$*.time; \
	echo $$? > $(CI)/$*.status; echo "$$start $$(date +%s)" >> $(CI)/$*.time; \
	echo "$* done: exit $$(cat $(CI)/$*.status)"

print-ci-checks:
	@echo $(CI_CHECKS)
