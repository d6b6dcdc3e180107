# Proofs of the buffers: conservation per bank, cell order, SECDED, the flush hold and the
# isolation of a plane out of use at the egress

FORMAL_BUF_DIR := dv/formal/buf
FORMAL_BUF_BUILD := $(abspath $(BUILD))/formal/buf

# Time limit of one proof target in seconds; each proof file also sets a limit per task
FORMAL_BUF_LIMIT ?= 7200
FORMAL_BUF_BMC_LIMIT ?= 1800

# The proof files name their sources from their own folder
formal_buf = $(call formal_run,$(1),$(FORMAL_BUF_DIR),$(2).sby,$(FORMAL_BUF_BUILD),$(3),$(4),$(5))

.PHONY: formal-conservation formal-order formal-secded formal-flush-hold \
        formal-plane-isolation formal-conservation-bmc formal-order-bmc

formal-conservation:
	$(call formal_buf,$@,conservation,input and egress buffers unbounded by k-induction,$(FORMAL_BUF_LIMIT),voq_ecc voq_plain egress_ecc egress_plain cover_voq cover_egress)

formal-order:
	$(call formal_buf,$@,order,input buffer to 32 cycles and egress buffer to 40 cycles and crossbar unbounded,$(FORMAL_BUF_LIMIT),voq egress crossbar cover_voq cover_egress cover_crossbar)

formal-secded:
	$(call formal_buf,$@,secded,unbounded,$(FORMAL_BUF_LIMIT),w512 w32 w19 w9 w8 w7 w6 w4 cover cover_w512)

formal-flush-hold:
	$(call formal_buf,$@,flush_hold,unbounded,$(FORMAL_BUF_LIMIT),prove cover output_prove output_cover)

formal-plane-isolation:
	$(call formal_buf,$@,plane_isolation,egress buffer unbounded by k-induction with the fence free at every issue,$(FORMAL_BUF_LIMIT),prove_ecc prove_plain cover)

FORMAL_TARGETS += formal-conservation formal-order formal-secded formal-flush-hold \
                  formal-plane-isolation

# Bounded checks from reset of the same harnesses and assertions, deep enough to reach the
# planted faults of these proofs. make mutants runs them, in CI, where the unbounded
# proofs would take too long; a kill is a counterexample, never an undecided induction.
formal-conservation-bmc:
	$(call formal_buf,$@,conservation,input buffer to 8 cycles and egress buffer to 16 cycles with SECDED,$(FORMAL_BUF_BMC_LIMIT),bmc_voq bmc_egress)

formal-order-bmc:
	$(call formal_buf,$@,order,input buffer to 22 cycles and egress buffer to 16 cycles and crossbar to 4 cycles,$(FORMAL_BUF_BMC_LIMIT),bmc_voq bmc_egress bmc_crossbar)
