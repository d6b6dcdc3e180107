# Proofs of the buffers: conservation per bank, cell order, SECDED and the flush hold

FORMAL_BUF_DIR := dv/formal/buf
FORMAL_BUF_BUILD := $(abspath $(BUILD))/formal/buf
FORMAL_BUF_DEPS := $(wildcard $(FORMAL_BUF_DIR)/*.sv $(FORMAL_BUF_DIR)/*.sby) $(FORMAL_BUF_DIR)/build.mk \
                   $(RTL_SRC)

# Run every task of one proof with SymbiYosys on one core. sby fails on FAIL,
# UNKNOWN, ERROR and on the timeout that each file sets, and every task's
# PASS file is checked as well, so a task that did not run is never a pass.
# An ERROR (the design does not elaborate) is reported as a build failure.
define formal_buf_run
	@mkdir -p $(FORMAL_BUF_BUILD)
	@echo "$@: running $(1).sby ($(2))"
	@start=$$(date +%s); \
	(cd $(FORMAL_BUF_DIR) && TMPDIR=/tmp sby -f -j 1 --prefix $(FORMAL_BUF_BUILD)/$(1) $(1).sby) \
	  > $(FORMAL_BUF_BUILD)/$(1).log 2>&1; status=$$?; \
	grep -E 'DONE|summary: +(failed|unreached)' $(FORMAL_BUF_BUILD)/$(1).log | sed 's|$(FORMAL_BUF_BUILD)/||'; \
	for task in $$(sed -n '/^\[tasks\]/,/^\[/p' $(FORMAL_BUF_DIR)/$(1).sby | grep -Ev '^\[|^$$' | cut -d' ' -f1); do \
	  test -f $(FORMAL_BUF_BUILD)/$(1)_$$task/PASS || { echo "$@: task $$task did not pass"; status=1; }; \
	done; \
	echo "$@: $$(( $$(date +%s) - start )) s"; \
	if [ $$(( status & 16 )) -ne 0 ]; then echo "$@: no binary, build failed"; fi; \
	test $$status -eq 0 || { echo "$@: FAILED (log $(FORMAL_BUF_BUILD)/$(1).log)"; exit 1; }
	@echo "$@: passed"
endef

.PHONY: formal-conservation formal-order formal-secded formal-flush-hold

formal-conservation: $(FORMAL_BUF_DEPS)
	$(call formal_buf_run,conservation,input and egress buffers unbounded by k-induction)

formal-order: $(FORMAL_BUF_DEPS)
	$(call formal_buf_run,order,input buffer to 32 cycles and egress buffer to 40 cycles and crossbar unbounded)

formal-secded: $(FORMAL_BUF_DEPS)
	$(call formal_buf_run,secded,unbounded)

formal-flush-hold: $(FORMAL_BUF_DEPS)
	$(call formal_buf_run,flush_hold,unbounded)

FORMAL_TARGETS += formal-conservation formal-order formal-secded formal-flush-hold
