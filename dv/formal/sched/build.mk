# Scheduler proofs at four ports

FORMAL_SCHED_DIR := dv/formal/sched
FORMAL_SCHED_BUILD := $(abspath $(BUILD))/formal/sched

# Time limit of one proof target in seconds, longer for the bounded check of the whole bound
FORMAL_SCHED_LIMIT ?= 1800
FORMAL_SERVICE_LIMIT ?= 3600

# The proof files name their sources from the top of the tree
formal_sched = $(call formal_run,$(1),.,$(FORMAL_SCHED_DIR)/$(2).sby,$(FORMAL_SCHED_BUILD),$(3),$(4),$(5))

.PHONY: formal-valid-matching formal-emm formal-band2 formal-diag-step formal-class-rotation formal-service-bound \
        formal-credit-turn formal-service-engines formal-valid-matching-bmc formal-emm-bmc

formal-valid-matching:
	$(call formal_sched,$@,matching,issued pairs and copies use each port once (k-induction unbounded),$(FORMAL_SCHED_LIMIT),prove cover)

formal-emm:
	$(call formal_sched,$@,emm,each engine hands over EMM(k) at every active threshold (k-induction unbounded),$(FORMAL_SCHED_LIMIT),prove cover)

formal-band2:
	$(call formal_sched,$@,band2,a request's second band never exceeds its band in both weights with the weight and wait thresholds and plane fence changed at slot boundaries (abc pdr unbounded),$(FORMAL_SCHED_LIMIT),prove cover)

formal-diag-step:
	$(call formal_sched,$@,diag_step,a free diagonal pair in band 5 is matched by the first iteration or held by a matching that issues it and a kept first-iteration pair moves the band-5 pointers (k-induction unbounded),$(FORMAL_SCHED_LIMIT),prove cover)

formal-class-rotation:
	$(call formal_sched,$@,class_rotation,a promoted eligible class is issued by the fourth issue of its pair (k-induction unbounded),$(FORMAL_SCHED_LIMIT),prove cover)

formal-service-bound:
	$(call formal_sched,$@,service_compose,a unicast head is issued within the specification's bound of the age limit plus 19 slots for every age limit under both weights on the request slice with the diagonal step assumed (k-induction unbounded),$(FORMAL_SCHED_LIMIT),prove cover)

formal-credit-turn:
	$(call formal_sched,$@,credit_turn,every reader's credit check follows its specified form and a take by another input leaves the class turn's owner room in its head bank and a take by another class leaves the pool turn's class room in its bank and both turns hold and pass to the first contender in order or clear as specified (k-induction unbounded),$(FORMAL_SCHED_LIMIT),prove cover)

FORMAL_TARGETS += formal-valid-matching formal-emm formal-band2 formal-diag-step formal-class-rotation formal-service-bound \
                  formal-credit-turn

# Kept outside make formal because it stays undecided: the same bound with both engines in
# the harness, checked from reset to a depth
formal-service-engines:
	$(call formal_sched,$@,service_bound,a unicast head at age limit 1 is issued within the specification's bound of 20 slots with both engines in the harness (smtbmc bmc to 200 cycles),$(FORMAL_SERVICE_LIMIT),bmc cover)

# Bounded checks from reset of the same harnesses and assertions, deep enough to reach the
# planted faults of these proofs. make mutants runs them, in CI, where the unbounded
# proofs would take too long; a kill is a counterexample, never an undecided induction.
formal-valid-matching-bmc:
	$(call formal_sched,$@,matching,issued pairs and copies use each port once (bmc to 30 cycles),$(FORMAL_SCHED_LIMIT),bmc)

formal-emm-bmc:
	$(call formal_sched,$@,emm,each engine hands over EMM(k) at every active threshold (bmc to 30 cycles),$(FORMAL_SCHED_LIMIT),bmc)
