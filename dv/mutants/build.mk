# Planted faults: each row of the table runs against a copy of the tree

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_TOP_BIN := $(BUILD)/top/obj_8p/tb_top_8p
MUTANT_TOP_TESTS := header_errors apb_registers apb_read_strobes pair_in_order egress_stalls reset_under_load \
                    mcast_broadcast mcast_alternating mcast_paused_output stats_counters \
                    random_uniform_moderate random_bursty random_mcast_uniform ecc_single_egress_queue \
                    output_flush_link ecc_single_input

# Single-plane operation: the fence, its registers, the drain and the egress isolation
MUTANT_FENCE_TESTS := plane_fence_full_load plane_fence_move plane_fence_mcast_residue plane_fence_register \
                      plane_fenced_beat plane_single_every_output plane_corner_one_credit plane_fence_reset_load \
                      random_plane_fence

# The wait weight: its registers, the stored bands, the commit boundary and the sweep
MUTANT_WAIT_TESTS := apb_registers wait_issue_empties wait_switch_mid_matching wait_hot_pair wait_promotion \
                     wait_plane_fenced random_weight_switch

# Port disable: the stop flag, the admission mask and copy drops, both discards, owed copies,
# the drained bits and their interrupt
MUTANT_DRAIN_TESTS := apb_registers irq_registers disable_cell_states disable_mcast_copies \
                      discard_stopped_upstream discard_back_to_back drain_idle_port drain_owed_copy \
                      drain_xoff_discard drain_last_cell_paused random_port_discard

.PHONY: mutants test-top-mutant test-top-fence test-top-wait test-top-drain

# Run top-level tests on the 8-port build, seed 1, and stop at the first that fails. A test
# that test-top has already passed on this binary is not run again, which spares the unchanged
# tree's baselines; a copy of the tree keeps no such log. Arguments: target, tests.
define mutant_top_run
	@test -x $(MUTANT_TOP_BIN) || { echo "$(1): no binary, build failed"; exit 1; }
	@set -e; for test in $(2); do \
	  passed=$(BUILD)/top/8p/logs/$$test.1.log; \
	  if [ $$passed -nt $(MUTANT_TOP_BIN) ] && grep -q "^PASS $$test seed 1$$" $$passed; then \
	    echo "$(1): $$test passed in test-top"; continue; \
	  fi; \
	  echo "$(1): $$test"; \
	  $(MUTANT_TOP_BIN) --test $$test --seed 1 +verilator+rand+reset+2 > $(BUILD)/top/$$test.log 2>&1 \
	    || { tail -n 3 $(BUILD)/top/$$test.log; exit 1; }; \
	done
endef

# The top level at 8 ports with a short list of tests, for units without a testbench of their own
test-top-mutant: $(MUTANT_TOP_BIN)
	$(call mutant_top_run,$@,$(MUTANT_TOP_TESTS))

# The single-plane tests on the 8-port build, for rows drawn from the lines of that feature
test-top-fence: $(MUTANT_TOP_BIN)
	$(call mutant_top_run,$@,$(MUTANT_FENCE_TESTS))

# The wait weight tests on the 8-port build, for rows drawn from the lines of that feature
test-top-wait: $(MUTANT_TOP_BIN)
	$(call mutant_top_run,$@,$(MUTANT_WAIT_TESTS))

# The port disable tests on the 8-port build, for rows drawn from the lines of that feature
test-top-drain: $(MUTANT_TOP_BIN)
	$(call mutant_top_run,$@,$(MUTANT_DRAIN_TESTS))

# One top-level test on the 8-port build, for a row that one test is written to catch
test-top-case-%: $(MUTANT_TOP_BIN)
	$(call mutant_top_run,test-top-case,$*)

# Every row of the table, against simulation tests, proofs and bounded checks alike; CI runs it
mutants:
	MUTANT_BASE_BUILD=$(abspath $(BUILD)) dv/mutants/run.sh $(MUTANT_TABLE) $(BUILD)/mutants $(JOBS)
