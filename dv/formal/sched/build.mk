# Scheduler proofs at four ports

FORMAL_SCHED_DIR := dv/formal/sched
FORMAL_SCHED_BUILD := $(BUILD)/formal/sched

# One solver process per proof and its tasks in turn, so that make -j2 stays on two cores
FORMAL_SBY_JOBS ?= 1

# Time limit of one proof target in seconds, longer for the bounded check of the whole bound
FORMAL_SCHED_LIMIT ?= 1800
FORMAL_SERVICE_LIMIT ?= 3600

.PHONY: formal-valid-matching formal-emm formal-diag-step formal-class-rotation formal-service-bound

# Run the tasks of one proof file in turn, each in a SymbiYosys call of its own, and stop at
# the first that does not pass (FAIL, UNKNOWN, ERROR or the target's time limit). A design
# that does not elaborate is reported as no build. One call with --sequential would wait
# forever for the next task after a failed one, because the killed induction process keeps
# its job token.
# Arguments: target, proof file, what it proves, time limit of the target in seconds.
define formal_sched_run
	@echo "$(1): $(3)"
	@mkdir -p $(FORMAL_SCHED_BUILD)
	@start=$$(date +%s); status=0; : > $(FORMAL_SCHED_BUILD)/$(2).log; \
	for task in $$(awk '/^\[tasks\]/ { on = 1; next } /^\[/ { on = 0 } on && NF { print $$1 }' \
	    $(FORMAL_SCHED_DIR)/$(2).sby); do \
	  echo "$(1): task $$task"; \
	  left=$$(( $(4) - $$(date +%s) + start )); \
	  if [ $$left -le 0 ]; then status=124; break; fi; \
	  TMPDIR=/tmp timeout $$left sby -j $(FORMAL_SBY_JOBS) -f $(FORMAL_SCHED_DIR)/$(2).sby \
	    --prefix $(FORMAL_SCHED_BUILD)/$(2) $$task >> $(FORMAL_SCHED_BUILD)/$(2).log 2>&1 \
	    || { status=$$?; break; }; \
	done; \
	grep -E 'summary: (engine|  (failed|reached|unreached))|DONE' $(FORMAL_SCHED_BUILD)/$(2).log \
	  | sed 's/^.*\] /$(1): /'; \
	echo "$(1): $$(( $$(date +%s) - start )) s wall"; \
	if grep -q 'DONE (ERROR' $(FORMAL_SCHED_BUILD)/$(2).log; then \
	  echo "$(1): no binary, build failed (see $(FORMAL_SCHED_BUILD)/$(2).log)"; exit 1; \
	fi; \
	if [ $$status -eq 124 ]; then echo "$(1): time limit of $(4) s reached"; fi; \
	test $$status -eq 0 || { echo "$(1): FAILED"; exit 1; }
endef

formal-valid-matching:
	$(call formal_sched_run,formal-valid-matching,matching,issued pairs and copies use each port once (k-induction unbounded),$(FORMAL_SCHED_LIMIT))

formal-emm:
	$(call formal_sched_run,formal-emm,emm,each engine hands over EMM(k) at every active threshold (k-induction unbounded),$(FORMAL_SCHED_LIMIT))

formal-diag-step:
	$(call formal_sched_run,formal-diag-step,diag_step,a free diagonal pair in band 5 is matched by the first iteration or held by a matching that issues it and a kept first-iteration pair moves the band-5 pointers (k-induction unbounded),$(FORMAL_SCHED_LIMIT))

formal-class-rotation:
	$(call formal_sched_run,formal-class-rotation,class_rotation,a promoted eligible class is issued by the fourth issue of its pair (k-induction unbounded),$(FORMAL_SCHED_LIMIT))

# Undecided today: the first check of the bound did not finish in the time limit
formal-service-bound:
	$(call formal_sched_run,formal-service-bound,service_bound,a unicast head promoted at age limit 1 is issued within the specification's bound of 20 slots (smtbmc bmc to 200 cycles with the proved steps assumed),$(FORMAL_SERVICE_LIMIT))

FORMAL_TARGETS += formal-valid-matching formal-emm formal-diag-step formal-class-rotation formal-service-bound
