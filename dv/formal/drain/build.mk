# Proofs of the port drain at four ports: the owed copies of one input and the drained bits
# with their interrupt, and a random run of both harnesses in Verilator

FORMAL_DRAIN_DIR := dv/formal/drain
FORMAL_DRAIN_BUILD := $(abspath $(BUILD))/formal/drain

# Time limit of one proof target in seconds. Both proofs pass in well under the two minutes
# that a proof of CI's fast set may take.
FORMAL_DRAIN_LIMIT ?= 600

# The proof files name their sources from the top of the tree
formal_drain = $(call formal_run,$(1),.,$(FORMAL_DRAIN_DIR)/$(2).sby,$(FORMAL_DRAIN_BUILD),$(3),$(4),$(5))

.PHONY: formal-owed-copies formal-drain-status test-drain-harness

formal-owed-copies:
	$(call formal_drain,$@,owed_copies,owed counts of one input equal the recorded remaining copies and the owes and empty bits follow them (k-induction unbounded),$(FORMAL_DRAIN_LIMIT),prove cover)

formal-drain-status:
	$(call formal_drain,$@,drain_status,drained bits and PORT_DRAINED as Drain status sets and clears them (k-induction unbounded) and an idle port drained at a+4 (bmc to 24 cycles),$(FORMAL_DRAIN_LIMIT),prove cover idle idle_cover)

FORMAL_TARGETS += formal-owed-copies formal-drain-status

# Both harnesses with their assertions in concurrent form, driven at random in Verilator
DRAIN_HARNESS_BUILD := $(BUILD)/formal-drain-sim
DRAIN_HARNESS_SRC := rtl/emb_pkg.sv rtl/emb_input_drain.sv rtl/emb_port_drain.sv rtl/emb_err_log.sv \
                     $(FORMAL_DRAIN_DIR)/emb_owed_copies_formal.sv \
                     $(FORMAL_DRAIN_DIR)/emb_drain_status_formal.sv \
                     $(FORMAL_DRAIN_DIR)/emb_drain_harness_tb.sv

$(DRAIN_HARNESS_BUILD)/tb_drain_harness: $(DRAIN_HARNESS_SRC) rtl/lib/emb_assert.svh $(FORMAL_DRAIN_DIR)/build.mk
	@mkdir -p $(DRAIN_HARNESS_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -O2 -j 2 +incdir+rtl/lib --top-module emb_drain_harness_tb \
	  --Mdir $(DRAIN_HARNESS_BUILD) -o tb_drain_harness $(DRAIN_HARNESS_SRC) > $(DRAIN_HARNESS_BUILD)/build.log 2>&1 \
	  || { tail -30 $(DRAIN_HARNESS_BUILD)/build.log; exit 1; }

test-drain-harness: $(DRAIN_HARNESS_BUILD)/tb_drain_harness
	@set -o pipefail; $(DRAIN_HARNESS_BUILD)/tb_drain_harness +verilator+seed+7 | tee $(DRAIN_HARNESS_BUILD)/run.log
	@grep -q '^drain harnesses: passed' $(DRAIN_HARNESS_BUILD)/run.log

TEST_TARGETS += test-drain-harness
