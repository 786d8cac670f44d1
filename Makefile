# Coleraine-MIMO build, check and test targets.

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 900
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

.PHONY: all ci mutants mutants-equivalence lint lint-verilator lint-slang elab test soak clean versions

all: lint elab test

ci: lint elab test formal mutants

# LINT
lint: lint-verilator lint-slang

lint-verilator: $(addprefix lint-verilator-,$(BUILDS))

lint-verilator-%:
	verilator --lint-only -Wall --top-module $(TOP) $(addprefix -G,$(PARAMS_$*)) rtl/lint.vlt -f $(MACRO_F) -f $(RTL_F)

lint-slang: $(addprefix lint-slang-,$(BUILDS))

lint-slang-%:
	slang -q --top $(TOP) $(addprefix -G ,$(PARAMS_$*)) -f $(MACRO_F) -f $(RTL_F) -f $(CHK_F)

# ELABORATION
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	$(call ELAB_CHECK,$(TOP),$(RTL_F),$(PARAMS_$*),$(shell cat $(MACRO_F)))

# SIMULATION REGRESSION
test:
	@rm -rf $(BUILD)/test && mkdir -p $(BUILD)/test
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix $(BUILD)/test/,$(addsuffix .rc,$(TESTS))) || true
	@dv/scripts/regress_summary.sh $(BUILD)/test dv/known_failures.txt

$(BUILD)/test/%.rc:
	@mkdir -p $(@D)
	@echo "run   $*"
	@timeout $(TEST_TIMEOUT) $(call SIM_RUN,$($*_FILES),$($*_TOP),$($*_SEED),$($*_ARGS)) \
	  > $(BUILD)/test/$*.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && [ -n "$($*_POST)" ]; then $($*_POST) >> $(BUILD)/test/$*.log 2>&1; rc=$$?; fi; \
	  echo $$rc > $@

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
	@dv/mutants/run.sh

# Equivalence proofs of the surviving mutants listed in dv/mutants/equivalent.txt (minutes each, outside CI)
mutants-equivalence:
	@dv/mutants/prove_equivalent.sh

versions:
	@$(SIM_VERSION); $(ELAB_VERSION); verilator --version; slang --version

clean:
	rm -rf $(BUILD)
