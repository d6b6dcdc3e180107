# Proofs with SymbiYosys: the run step shared by the scheduler and buffer proofs

# One solver process per proof and its tasks in turn, so that make -j2 stays on two cores
FORMAL_SBY_JOBS ?= 1

# Run the given tasks of one proof file in turn, each in a SymbiYosys call of its own, and
# stop at the first that does not pass (FAIL, UNKNOWN, ERROR, no PASS file, the proof file's
# own timeout or the target's time limit). A design that does not elaborate is reported as
# no build. One call with --sequential would wait forever for the next task after a failed
# one, because the killed induction process keeps its job token. A proof that passes leaves
# TARGET.passed in its build folder, so that the planted-fault run can reuse the result.
# Arguments: target, folder that the proof file's paths start from, proof file from there,
# build folder, what it checks, time limit of the target in seconds, tasks.
define formal_run
	@echo "$(1): $(5)"
	@mkdir -p $(4)
	@rm -f $(4)/$(1).passed
	@start=$$(date +%s); status=0; log=$(4)/$(1).log; : > $$log; \
	for task in $(7); do \
	  echo "$(1): task $$task"; \
	  left=$$(( $(6) - $$(date +%s) + start )); \
	  if [ $$left -le 0 ]; then status=124; break; fi; \
	  (cd $(2) && TMPDIR=/tmp timeout $$left sby -j $(FORMAL_SBY_JOBS) -f $(3) \
	    --prefix $(4)/$(basename $(notdir $(3))) $$task) >> $$log 2>&1 || { status=$$?; break; }; \
	  test -f $(4)/$(basename $(notdir $(3)))_$$task/PASS || \
	    { echo "$(1): task $$task left no PASS file" >> $$log; status=1; break; }; \
	done; \
	grep -E 'summary: (engine|  (failed|reached|unreached))|DONE|left no PASS' $$log | sed 's/^.*\] /$(1): /'; \
	echo "$(1): $$(( $$(date +%s) - start )) s wall"; \
	if grep -q 'DONE (ERROR' $$log; then echo "$(1): no binary, build failed (see $$log)"; exit 1; fi; \
	if [ $$status -eq 124 ]; then echo "$(1): time limit of $(6) s reached"; fi; \
	test $$status -eq 0 || { echo "$(1): FAILED (log $$log)"; exit 1; }
	@echo "$(1): passed"
	@touch $(4)/$(1).passed
endef
