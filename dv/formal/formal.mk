FORMAL_DIR := $(BUILD)/formal
# file:task, with an empty task for a file that has no tasks
FORMAL_PROOFS := \
  cm_timing_commit:ul_cut \
  cm_timing_commit:trx_cut \
  cm_shadow_write: \
  cm_mac_sched:order \
  cm_mac_sched:progress \
  cm_weight_store:ul \
  cm_weight_store:trx \
  cm_weight_store:trx_bounds

# The same commit properties with the real slot counters in place of free boundaries. The cut tasks already
# let a boundary fall in any cycle, so these add little and take longer; FORMAL_FULL=1 adds them.
ifeq ($(FORMAL_FULL),1)
FORMAL_PROOFS += cm_timing_commit:ul_full cm_timing_commit:trx_full
endif

.PHONY: formal

# Every proof is a prove-mode task, and a pass is unbounded, but for the bounded check of the weight-store
# lifetimes in TRX, which pdr did not finish. The line names the method, and for k-induction or a bounded
# check its depth. The proofs run side by side; each .sby has its own time-out.
formal:
	@rm -rf $(FORMAL_DIR) && mkdir -p $(FORMAL_DIR)
	@for proof in $(FORMAL_PROOFS); do \
	  file=$${proof%%:*}; task=$${proof#*:}; name=$$file$${task:+_$$task}; \
	  ( sby -f dv/formal/$$file.sby -d $(FORMAL_DIR)/$$name $$task > $(FORMAL_DIR)/$$name.log 2>&1 ) & \
	done; wait
	@failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  file=$${proof%%:*}; task=$${proof#*:}; name=$$file$${task:+_$$task}; \
	  log=$(FORMAL_DIR)/$$name.log; \
	  if grep -q "DONE (PASS" $$log; then \
	    if grep -q "k-induction" $$log; then \
	      depth=$$(sed -n 's/^.*induction: starting process.* -t \([0-9]*\) .*$$/\1/p' $$log | head -1); \
	      echo "PASS $$name unbounded (k-induction, depth $$depth)"; \
	    elif grep -q "abc pdr" $$log; then \
	      echo "PASS $$name unbounded (pdr)"; \
	    else \
	      depth=$$(sed -n 's/^.*yosys-smtbmc .* -t \([0-9]*\) .*$$/\1/p' $$log | head -1); \
	      echo "PASS $$name bounded (bmc, depth $$depth)"; \
	    fi; \
	  else \
	    echo "FAIL $$name $$(grep -o 'DONE ([A-Z]*' $$log | tail -1 | cut -c7-), see $$log"; \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed
