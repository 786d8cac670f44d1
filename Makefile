# Coleraine-MIMO build, check and test targets.

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
# A wall-clock guard against a hung run, per test. The tests share the machine with the coverage builds and
# the mutants in make ci, so a UL64 sounding test can take more than twice its time alone.
TEST_TIMEOUT ?= 1800
SOAK_TIMEOUT ?= 5400

TOP := cm_top
RTL_F := rtl/cm_top.f
MACRO_F := rtl/cm_macros_sim.f
CHK_F := rtl/cm_chk.f
BUILDS := ul64 ul16 trx64
PARAMS_ul64 := N_ANT=64 N_BEAM=16 TRX_EN=0
PARAMS_trx64 := N_ANT=64 N_BEAM=16 TRX_EN=1
PARAMS_ul16 := N_ANT=16 N_BEAM=4 TRX_EN=0

include tools/sim.mk
include dv/tests.mk
include dv/formal/formal.mk
include tools/synth.mk
include dv/coverage/coverage.mk

# The includes define targets of their own, so the first one would otherwise be the default
.DEFAULT_GOAL := all

.PHONY: all ci ci-run mutants mutants-report mutants-equivalence lint lint-report lint-verilator lint-slang elab \
  elab-report test test-groups test-report regress soak clean versions ci-durations

all: lint elab test

LINT_DIR := $(BUILD)/lint
ELAB_DIR := $(BUILD)/elab
TEST_DIR := $(BUILD)/test
MUTANT_DIR := $(BUILD)/mutants
CI_DIR := $(BUILD)/ci

# Under a parallel make a sub-make takes its job slots from the caller, otherwise it runs JOBS jobs
PARALLEL = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

# $(1) result stem, $(2) command. The command's output goes to stem.log and its exit code to stem.rc, so a
# failed job never stops the others and its report still sees it.
run_job = { $(2); } > $(1).log 2>&1; echo $$? > $(1).rc

# LINT
LINT_VERILATOR = verilator --lint-only -Wall --top-module $(TOP) $(addprefix -G,$(PARAMS_$(1))) rtl/lint.vlt \
  -f $(MACRO_F) -f $(RTL_F) -f $(CHK_F)
LINT_SLANG = slang -q --top $(TOP) $(addprefix -G ,$(PARAMS_$(1))) -f $(MACRO_F) -f $(RTL_F) -f $(CHK_F)
LINT_RESULTS := $(foreach b,$(BUILDS),$(LINT_DIR)/verilator-$(b).rc $(LINT_DIR)/slang-$(b).rc)

lint:
	@rm -rf $(LINT_DIR)
	@$(MAKE) --no-print-directory -k $(PARALLEL) $(LINT_RESULTS) || true
	@$(MAKE) --no-print-directory lint-report

lint-report:
	@dv/scripts/job_summary.sh lint $(LINT_RESULTS)

$(LINT_DIR)/verilator-%.rc:
	@mkdir -p $(@D)
	@echo "lint  verilator $*"
	@$(call run_job,$(basename $@),$(call LINT_VERILATOR,$*))

$(LINT_DIR)/slang-%.rc:
	@mkdir -p $(@D)
	@echo "lint  slang $*"
	@$(call run_job,$(basename $@),$(call LINT_SLANG,$*))

lint-verilator: $(addprefix lint-verilator-,$(BUILDS))

lint-verilator-%:
	$(call LINT_VERILATOR,$*)

lint-slang: $(addprefix lint-slang-,$(BUILDS))

lint-slang-%:
	$(call LINT_SLANG,$*)

# ELABORATION
ELAB_RESULTS := $(addprefix $(ELAB_DIR)/,$(addsuffix .rc,$(BUILDS)))

elab:
	@rm -rf $(ELAB_DIR)
	@$(MAKE) --no-print-directory -k $(PARALLEL) $(ELAB_RESULTS) || true
	@$(MAKE) --no-print-directory elab-report

elab-report:
	@dv/scripts/job_summary.sh elab $(ELAB_RESULTS)

$(ELAB_DIR)/%.rc:
	@mkdir -p $(@D)
	@echo "elab  $*"
	@$(call run_job,$(basename $@),$(call ELAB_CHECK,$(TOP),$(RTL_F),$(PARAMS_$*),$(shell cat $(MACRO_F))))

elab-%:
	$(call ELAB_CHECK,$(TOP),$(RTL_F),$(PARAMS_$*),$(shell cat $(MACRO_F)))

# SIMULATION REGRESSION
# make test runs the CI list and make regress the whole regression, each with its own build folder. The tests of
# one testbench run in groups of about TEST_GROUP_SECONDS by their recorded durations. The simulator builds each
# distinct build of a group once and runs its tests one after another. A top-level test took more CPU time as a
# later row of a batch than on its own, so a test of more than TEST_GROUP_SECONDS gets a group of its own and only
# the short unit tests share their builds.
TEST_SET ?= ci
TEST_LIST := $(if $(filter regress,$(TEST_SET)),$(REGRESS_TESTS),$(CI_TESTS))
TEST_GROUP_SECONDS ?= 30
TEST_RESULTS := $(addprefix $(TEST_DIR)/,$(addsuffix .rc,$(TEST_LIST)))
comma := ,

ifneq ($(filter test-groups ci-run,$(MAKECMDGOALS)),)
TEST_GROUPS := $(shell python3 dv/scripts/ci_order.py groups $(BUILD) --durations dv/ci_durations.txt \
  --group-seconds $(TEST_GROUP_SECONDS) --tests $(foreach t,$(TEST_LIST),$(t)@$($(t)_FILES):$($(t)_TOP)))
$(foreach group,$(TEST_GROUPS),$(eval test_group_$(firstword $(subst =, ,$(group))) := \
  $(subst $(comma), ,$(word 2,$(subst =, ,$(group))))))
TEST_BATCHES := $(foreach group,$(TEST_GROUPS),$(TEST_DIR)/$(firstword $(subst =, ,$(group))).batch)
endif

test:
	@rm -rf $(TEST_DIR) && mkdir -p $(TEST_DIR)
	@$(MAKE) --no-print-directory -k $(PARALLEL) test-groups || true
	@$(MAKE) --no-print-directory test-report

# Longest groups first, as in make ci
test-groups: $(if $(filter test-groups,$(MAKECMDGOALS)),$(shell python3 dv/scripts/ci_order.py order $(BUILD) \
  --durations dv/ci_durations.txt --group-seconds $(TEST_GROUP_SECONDS) $(TEST_BATCHES) \
  --tests $(foreach t,$(TEST_LIST),$(t)@$($(t)_FILES):$($(t)_TOP))))

# Every test of the regression in its present form, outside CI
regress:
	@$(MAKE) --no-print-directory test BUILD=$(BUILD)/regress TEST_SET=regress

test-report:
	@missing=$$(for result in $(TEST_RESULTS); do [ -f $$result ] || echo $$result; done); \
	  [ -z "$$missing" ] || { echo "test: no result in" $$missing; exit 1; }
	@dv/scripts/regress_summary.sh $(TEST_DIR) dv/known_failures.txt

# A group is named after its first test. The checks that follow a run are made once the group is done.
$(TEST_DIR)/%.batch:
	@mkdir -p $(@D)
	@echo "run   $(test_group_$*)"
	@printf '%s\n' $(foreach t,$(test_group_$*),'$(call SIM_LANE,$($(t)_SEED),$($(t)_ARGS))') > $(TEST_DIR)/$*.lanes
	@$(call SIM_BATCH,$(TEST_TIMEOUT),$(TEST_DIR)/$*.lanes,$(TEST_DIR)/$*.rows,$(TEST_DIR),$($*_FILES),$($*_TOP),\
	  $(test_group_$*))
	@$(foreach t,$(test_group_$*),$(if $($(t)_POST),if [ "$$(cat $(TEST_DIR)/$(t).rc)" = 0 ]; then \
	  $($(t)_POST) >> $(TEST_DIR)/$(t).log 2>&1; echo $$? > $(TEST_DIR)/$(t).rc; fi;)) touch $@

# One test on its own, as a group of one. A batch of one row costs less CPU time than a plain run of the
# simulator, which starts build threads of its own, and the mutants run their tests this way.
$(TEST_DIR)/%.rc:
	@$(if $($*_FILES),,echo "unknown test $*: dv/tests.mk does not define it" >&2; exit 1)
	@mkdir -p $(@D)
	@echo "run   $*"
	@printf '%s\n' '$(call SIM_LANE,$($*_SEED),$($*_ARGS))' > $(TEST_DIR)/$*.lanes
	@$(call SIM_BATCH,$(TEST_TIMEOUT),$(TEST_DIR)/$*.lanes,$(TEST_DIR)/$*.rows,$(TEST_DIR),$($*_FILES),$($*_TOP),$*)
	@if [ "$$(cat $@)" = 0 ] && [ -n "$($*_POST)" ]; then \
	  $($*_POST) >> $(TEST_DIR)/$*.log 2>&1; echo $$? > $@; fi

# Long random activation runs, outside CI
soak:
	@rm -rf $(BUILD)/soak && mkdir -p $(BUILD)/soak
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix $(BUILD)/soak/,$(addsuffix .rc,$(SOAK_TESTS))) || true
	@dv/scripts/regress_summary.sh $(BUILD)/soak dv/known_failures.txt

$(BUILD)/soak/%.rc:
	@mkdir -p $(@D)
	@echo "run   $*"
	@timeout $(SOAK_TIMEOUT) $(call SIM_RUN,$($*_FILES),$($*_TOP),$($*_SEED),$($*_ARGS)) > $(BUILD)/soak/$*.log 2>&1; \
	  echo $$? > $@

test-%:
	@mkdir -p $(BUILD)/test
	@rm -f $(BUILD)/test/$*.rc
	@$(MAKE) --no-print-directory $(BUILD)/test/$*.rc
	@tail -n 5 $(BUILD)/test/$*.log

# MUTANTS (deliberate test bugs, each applied to its own copy of the tree)
mutants:
	@MUTANT_DIR=$(abspath $(MUTANT_DIR)) dv/mutants/run.sh

mutants-report:
	@MUTANT_DIR=$(abspath $(MUTANT_DIR)) dv/mutants/run.sh report

$(MUTANT_DIR)/%.result:
	@mkdir -p $(@D)
	@echo "mutant $*"
	+@MUTANT_DIR=$(abspath $(MUTANT_DIR)) dv/mutants/run.sh one $*

# Equivalence proofs of the surviving mutants listed in dv/mutants/equivalent.txt (minutes each, outside CI)
mutants-equivalence:
	@MUTANT_DIR=$(abspath $(MUTANT_DIR)) dv/mutants/prove_equivalent.sh

# CONTINUOUS INTEGRATION
# One make runs every job of the seven targets, longest first by the durations recorded in dv/ci_durations.txt.
# Each target's report runs once its own jobs are done and its summary is printed at the end.
CI_TARGETS := lint elab test coverage formal mutants timing-selftest

ci:
	@rm -rf $(LINT_DIR) $(ELAB_DIR) $(TEST_DIR) $(FORMAL_DIR) $(MUTANT_DIR) $(COV_DIR)/run $(CI_DIR)
	@mkdir -p $(CI_DIR) $(COV_DIR)/run && date +%s > $(CI_DIR)/start
	@$(MAKE) --no-print-directory -k $(PARALLEL) ci-run; rc=$$?; \
	  dv/scripts/ci_rollup.sh $(CI_DIR) $(CI_TARGETS) || rc=1; \
	  exit $$rc

ifneq ($(filter ci-run ci-durations,$(MAKECMDGOALS)),)
MUTANT_RESULTS := $(addprefix $(MUTANT_DIR)/,$(addsuffix .result,$(shell dv/mutants/run.sh list)))
COV_RESULTS := $(addprefix $(COV_DIR)/run/,$(addsuffix .rc,$(COV_RUNS)))
CI_OTHER_JOBS := $(LINT_RESULTS) $(ELAB_RESULTS) $(addprefix $(COV_DIR)/,$(addsuffix /sim,$(COV_BUILDS))) \
  $(COV_RESULTS) $(FORMAL_RESULTS) $(MUTANT_RESULTS)
endif

ci-run: $(if $(filter ci-run,$(MAKECMDGOALS)),$(shell python3 dv/scripts/ci_order.py order $(BUILD) \
  --durations dv/ci_durations.txt --group-seconds $(TEST_GROUP_SECONDS) $(TEST_BATCHES) $(CI_OTHER_JOBS) \
  --tests $(foreach t,$(TEST_LIST),$(t)@$($(t)_FILES):$($(t)_TOP)))) \
  $(addprefix $(CI_DIR)/,$(addsuffix .status,$(CI_TARGETS)))

$(CI_DIR)/lint.status: $(LINT_RESULTS)
$(CI_DIR)/elab.status: $(ELAB_RESULTS)
$(CI_DIR)/test.status: $(TEST_BATCHES)
$(CI_DIR)/coverage.status: $(COV_RESULTS)
$(CI_DIR)/formal.status: $(FORMAL_RESULTS)
$(CI_DIR)/mutants.status: $(MUTANT_RESULTS)

$(CI_DIR)/%.status:
	@mkdir -p $(@D)
	+@$(MAKE) --no-print-directory $*-report > $(CI_DIR)/$*.summary 2>&1; rc=$$?; \
	  $(if $^,stat -c %Y $^ | sort -n | tail -n 1,date +%s) > $(CI_DIR)/$*.end; echo $$rc > $@; \
	  echo "done  $* ($$([ $$rc -eq 0 ] && echo pass || echo fail))"

# Job durations of the last make ci in this build folder, for dv/ci_durations.txt
ci-durations:
	@python3 dv/scripts/ci_order.py record $(BUILD) --durations dv/ci_durations.txt $(TEST_RESULTS) $(CI_OTHER_JOBS)

versions:
	@$(SIM_VERSION); $(ELAB_VERSION); verilator --version; slang --version

clean:
	rm -rf $(BUILD)
