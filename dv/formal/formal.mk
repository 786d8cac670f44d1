FORMAL_DIR := $(BUILD)/formal
# file:task, with an empty task for a file that has no tasks
FORMAL_PROOFS := \
  cm_timing_commit:ul_cut \
  cm_timing_commit:trx_cut \
  cm_shadow_write: \
  cm_mac_sched:order \
  cm_mac_sched:progress \
  cm_vvalid: \
  cm_weight_store:ul \
  cm_weight_store:trx \
  cm_weight_store:trx_bounds
FORMAL_PROOFS += cm_track_store:unit cm_track_store:jobs cm_track_store:reach
# The V valid harness again, with the control's rule that the enable falls only with a soft reset
FORMAL_PROOFS += cm_vvalid_flush:

# The same commit properties with the real slot counters in place of free boundaries. The cut tasks already
# let a boundary fall in any cycle, so these add little and take longer; FORMAL_FULL=1 adds them.
ifeq ($(FORMAL_FULL),1)
FORMAL_PROOFS += cm_timing_commit:ul_full cm_timing_commit:trx_full
endif

formal_name = $(patsubst %_,%,$(subst :,_,$(1)))
$(foreach proof,$(FORMAL_PROOFS),$(eval formal_file_$(call formal_name,$(proof)) := $(firstword $(subst :, ,$(proof))))\
  $(eval formal_task_$(call formal_name,$(proof)) := $(word 2,$(subst :, ,$(proof)))))
FORMAL_RESULTS := $(foreach proof,$(FORMAL_PROOFS),$(FORMAL_DIR)/$(call formal_name,$(proof)).rc)

.PHONY: formal formal-report

formal:
	@rm -rf $(FORMAL_DIR)
	@$(MAKE) --no-print-directory -k $(PARALLEL) $(FORMAL_RESULTS) || true
	@$(MAKE) --no-print-directory formal-report

$(FORMAL_DIR)/%.rc:
	@mkdir -p $(@D)
	@echo "prove $*"
	@sby -f dv/formal/$(formal_file_$*).sby -d $(FORMAL_DIR)/$* $(formal_task_$*) > $(FORMAL_DIR)/$*.log 2>&1; \
	  echo $$? > $@

# Every proof is a prove-mode task, and a pass is unbounded, but for the bounded check of the weight-store
# lifetimes in TRX, which pdr did not finish. The line names the method, and for k-induction or a bounded
# check its depth. Each .sby has its own time-out of at least twenty times the CPU time of its slowest task,
# so that a two-core machine under a full make ci stays clear of it. A task that reaches it fails.
formal-report:
	@failed=0; \
	for result in $(FORMAL_RESULTS); do \
	  name=$$(basename $$result .rc); \
	  log=$(FORMAL_DIR)/$$name.log; \
	  if [ -f $$log ] && grep -q "DONE (PASS" $$log; then \
	    if grep -q "k-induction" $$log; then \
	      depth=$$(sed -n 's/^.*induction: starting process.* -t \([0-9]*\) .*$$/\1/p' $$log | head -1); \
	      echo "PASS $$name unbounded (k-induction, depth $$depth)"; \
	    elif grep -q "abc pdr" $$log; then \
	      echo "PASS $$name unbounded (pdr)"; \
	    elif grep -q "Reached cover" $$log; then \
	      echo "PASS $$name every cover reached ($$(grep -c 'Reached cover' $$log))"; \
	    else \
	      depth=$$(sed -n 's/^.*yosys-smtbmc .* -t \([0-9]*\) .*$$/\1/p' $$log | head -1); \
	      echo "PASS $$name bounded (bmc, depth $$depth)"; \
	    fi; \
	  else \
	    echo "FAIL $$name $$(grep -o 'DONE ([A-Z]*' $$log 2>/dev/null | tail -1 | cut -c7-), see $$log"; \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed
