# Scheduler proofs at four ports

FORMAL_SCHED_DIR := dv/formal/sched
FORMAL_SCHED_BUILD := $(BUILD)/formal/sched

# One solver process per proof and its tasks in turn, so that make -j2 stays on two cores
FORMAL_SBY_JOBS ?= 1

.PHONY: formal-valid-matching formal-emm formal-age-bound formal-service-loop

# Run every task of one proof file. A task that does not pass (FAIL, UNKNOWN, ERROR or a
# time-out) fails the target, and a design that does not elaborate is reported as no build.
# Arguments: target, proof file, what it proves.
define formal_sched_run
	@echo "$(1): $(3)"
	@mkdir -p $(FORMAL_SCHED_BUILD)
	@start=$$(date +%s); \
	TMPDIR=/tmp timeout 1800 sby -j $(FORMAL_SBY_JOBS) --sequential -f $(FORMAL_SCHED_DIR)/$(2).sby --prefix $(FORMAL_SCHED_BUILD)/$(2) \
	  > $(FORMAL_SCHED_BUILD)/$(2).log 2>&1; status=$$?; \
	grep -E 'summary: (engine|  (failed|reached|unreached))|DONE' $(FORMAL_SCHED_BUILD)/$(2).log \
	  | sed 's/^.*\] /$(1): /'; \
	echo "$(1): $$(( $$(date +%s) - start )) s wall"; \
	if grep -q 'DONE (ERROR' $(FORMAL_SCHED_BUILD)/$(2).log; then \
	  echo "$(1): no binary, build failed (see $(FORMAL_SCHED_BUILD)/$(2).log)"; exit 1; \
	fi; \
	test $$status -eq 0 || { echo "$(1): FAILED"; exit 1; }
endef

formal-valid-matching:
	$(call formal_sched_run,formal-valid-matching,matching,issued pairs and copies use each port once (k-induction unbounded))

formal-emm:
	$(call formal_sched_run,formal-emm,emm,each engine hands over EMM(k) at every active threshold (k-induction unbounded))

formal-age-bound:
	$(call formal_sched_run,formal-age-bound,age_bound,steps of the service bound (k-induction unbounded))

# Fails today: the engines can starve a promoted pair under some request patterns
formal-service-loop:
	$(call formal_sched_run,formal-service-loop,service_loop,no endless starvation of a promoted pair (bmc to 100 cycles))

FORMAL_TARGETS += formal-valid-matching formal-emm formal-age-bound formal-service-loop
