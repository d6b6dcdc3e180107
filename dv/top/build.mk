# Top-level harness and tests

TOP_DIR := dv/top
TOP_BUILD := $(BUILD)/top
TOP_BIN := $(TOP_BUILD)/obj/tb_top
TOP_8P_BIN := $(TOP_BUILD)/obj_8p/tb_top_8p
TOP_MODEL_BIN := $(TOP_BUILD)/tb_top_model
TOP_LEAN_BIN := $(TOP_BUILD)/obj_lean/tb_top_lean
TOP_LEAN_MODEL_BIN := $(TOP_BUILD)/tb_top_lean_model
TOP_TB_SRC := $(TOP_DIR)/tb_env.cpp $(TOP_DIR)/tb_tests.cpp $(TOP_DIR)/tb_tests_cov.cpp \
              $(TOP_DIR)/tb_tests_turn.cpp
TOP_TB_HDR := $(TOP_DIR)/tb_env.h $(TOP_DIR)/traffic.h $(TOP_DIR)/dut.h $(TOP_DIR)/tb_coverage.h \
              $(TOP_DIR)/tb_tests_cov.h $(TOP_DIR)/tb_tests_turn.h sw/emb_cioq_regs.h
TOP_MODEL_SRC := $(filter-out %/model_selftest.cpp,$(wildcard dv/model/*.cpp))
TOP_VLT := $(TOP_DIR)/forceable.vlt
TOP_DEPS := $(TOP_DIR)/build.mk $(TOP_VLT) $(RTL_SRC) $(RTL_F) $(TOP_TB_SRC) $(TOP_TB_HDR) $(TOP_MODEL_SRC) dv/model/emb_model.h
TOP_PORTS ?= 32
TOP_VFLAGS_EXTRA ?=

# Tests run on the 32-port build: the target runs, which the requirements measure
# there, and every test whose outcome depends on the port count. Every test runs on
# the 8-port build. The test plan says, for each test not listed here, why the port
# count does not change what it checks.
TOP_32_TESTS ?= target_uniform target_nonuniform target_bursty target_latency zero_load_latency \
  random_uniform_moderate random_uniform_full random_nonuniform random_bursty \
  random_mcast_uniform random_mcast_nonuniform random_mcast_bursty \
  mcast_broadcast mcast_vs_unicast mcast_no_credit promo_many_inputs promo_beside_heavy \
  promo_diag_pattern promo_hot_spot promo_classes_one_pair turn_credits_plentiful turn_classes_share_pool \
  turn_mcast_held_owner turn_unfunded_class turn_owner_pool_paused turn_owner_strict_wait threshold_rewrite promo_threshold_rewrite apb_registers \
  apb_read_strobes header_errors \
  reset_under_load power_up_reset stats_counters stats_same_cycle stats_reads_in_traffic stats_reset \
  ecc_single_input ecc_single_fanout ecc_single_free_list ecc_single_egress ecc_single_egress_queue \
  poison_payload poison_header_class egress_tuser flush_full_load flush_mcast_residue flush_fanout \
  flush_free_list irq_registers flush_reset output_flush_link output_flush_drr output_flush_free_list \
  output_flush_mcast_residue output_input_flush output_flush_two output_flush_reset \
  cov_port_toggles cov_bands_iterations cov_mcast_fanout cov_memory_positions cov_engine_iterations \
  cov_free_list_positions plane_single_every_output random_plane_fence \
  wait_uniform_95 wait_uniform_80 wait_nonuniform_95 wait_nonuniform_80 wait_bursty_95 wait_bursty_80 \
  wait_switch_mid_matching wait_promotion wait_service_bound random_weight_switch \
  disable_all_but_two disable_mcast_copies random_port_disable \
  drain_all_but_two random_port_drain random_port_discard drain_corner_link_residue apb_read_wait_data

# Tests run on the build without multicast, statistics and SECDED. A test listed
# here must not need SECDED.
TOP_LEAN_TESTS ?= single_cell header_errors mcast_build_off stats_build_off apb_registers irq_registers random_uniform_moderate \
  plane_fenced_beat disable_idle_port disable_cell_states \
  drain_idle_port drain_loaded_output drain_xoff_discard discard_stopped_upstream discard_back_to_back \
  drain_last_cell_paused random_port_discard apb_held_across_reset discard_missing_tlast drain_enable_edge \
  pause_issue_phase pause_square_waves pause_pattern_sweep pause_odd_cycles turn_classes_share_pool \
  turn_unfunded_class turn_owner_pool_paused turn_owner_strict_wait turn_owner_strict_one_window

# Build options of the lean build, for the core and the harness. It runs at 8
# ports, which compiles in a fraction of the time of the 32-port build.
TOP_LEAN_PORTS := 8
TOP_LEAN_GFLAGS := -GMCAST_EN=0 -GSTATS_EN=0 -GECC_EN=0
TOP_LEAN_DEFS := -DEMB_MCAST_EN=0 -DEMB_STATS_EN=0 -DEMB_ECC_EN=0

# Verilate the whole core with the harness and the reference model: folder,
# binary, ports, core parameters, harness defines and make variables for the
# compile. Loops are kept rolled, because unrolling them all makes about 80 MB
# of C++ at 32 ports, which takes over ten minutes to compile; simulation speed
# is the same. Functions are split at 3,000 statements, because GCC takes far
# longer over the generated evaluation functions of up to 24,000 lines than
# over the same code in smaller functions.
#
# The optimization level goes to the flow's OPT_ variables, never into CFLAGS,
# where it would override them. Run-once code (constructors, reset and settle)
# is built at -O0, which shortens the compile and costs a run no time.
# The rest, testbench and model included, gets the testbench's level, or -O1
# when CXXFLAGS_TB has none, as in the coverage builds.
TOP_OPT = $(or $(filter -O%,$(CXXFLAGS_TB)),-O1)

define verilate_top
	@mkdir -p $(1)
	$(VERILATOR) --cc --exe $(VFLAGS) $(TOP_VLT) -f $(RTL_F) --top-module emb_cioq \
	  -GNUM_PORTS=$(3) $(4) --unroll-count 4 --output-split-cfuncs 3000 $(TOP_VFLAGS_EXTRA) \
	  --Mdir $(1) -o $(2) \
	  -CFLAGS "$(filter-out -O%,$(CXXFLAGS_TB)) -DEMB_WITH_RTL -DEMB_NUM_PORTS=$(3) $(5) -I$(abspath $(TOP_DIR)) -I$(abspath dv/model) -I$(abspath sw)" \
	  $(abspath $(TOP_TB_SRC) $(TOP_MODEL_SRC))
	$(MAKE) -C $(1) -f Vemb_cioq.mk -j $(JOBS) OPT_SLOW=-O0 OPT_FAST=$(TOP_OPT) OPT_GLOBAL=$(TOP_OPT) $(6)
endef

# The default build at 32 ports, the same at 8 ports, and the lean build
$(TOP_BIN): $(TOP_DEPS)
	$(call verilate_top,$(TOP_BUILD)/obj,tb_top,$(TOP_PORTS),,)

# The 8-port build also runs the planted faults. Its modules are kept apart and
# every file is compiled on its own, so that copies of the tree that differ in one
# module share the objects of all the others through ccache. It simulates at about
# half the speed of an inlined build, which its short runs can afford.
#
# A fault that changes any module's class layout changes the precompiled header,
# so every file of that copy compiles again. Such a copy is compiled as one file
# at -O1, which takes about 90 s of CPU against 130 s at -O2 and twice that for
# 197 files that each load the 100 MB header. Its test usually fails within
# seconds, so the slower simulation costs less than the compile saves. The
# planted-fault run names the unchanged build's folder in MUTANT_BASE_OBJ, and a
# copy whose generated headers differ from it is built that way.
TOP_8P_MAKEFLAGS = $(if $(MUTANT_BASE_OBJ),$$(cmp -s <(cat $(MUTANT_BASE_OBJ)/*.h 2>/dev/null) \
                   <(cat $(TOP_BUILD)/obj_8p/*.h) && echo VM_PARALLEL_BUILDS=1 || echo VM_PARALLEL_BUILDS=0 OPT_FAST=-O1))

$(TOP_8P_BIN): $(TOP_DEPS)
	$(call verilate_top,$(TOP_BUILD)/obj_8p,tb_top_8p,8,-fno-inline --output-groups 0,,$(TOP_8P_MAKEFLAGS))

$(TOP_LEAN_BIN): $(TOP_DEPS)
	$(call verilate_top,$(TOP_BUILD)/obj_lean,tb_top_lean,$(TOP_LEAN_PORTS),$(TOP_LEAN_GFLAGS),$(TOP_LEAN_DEFS))

# The same tests with the model standing in for the core
$(TOP_MODEL_BIN): $(TOP_TB_SRC) $(TOP_TB_HDR) $(TOP_MODEL_SRC) dv/model/emb_model.h
	@mkdir -p $(TOP_BUILD)
	$(CXX) $(CXXFLAGS_TB) -Wall -Wextra -I$(TOP_DIR) -Idv/model -Isw -o $@ $(TOP_TB_SRC) $(TOP_MODEL_SRC)

$(TOP_LEAN_MODEL_BIN): $(TOP_DIR)/build.mk $(TOP_TB_SRC) $(TOP_TB_HDR) $(TOP_MODEL_SRC) dv/model/emb_model.h
	@mkdir -p $(TOP_BUILD)
	$(CXX) $(CXXFLAGS_TB) -DEMB_NUM_PORTS=$(TOP_LEAN_PORTS) $(TOP_LEAN_DEFS) -Wall -Wextra -I$(TOP_DIR) -Idv/model -Isw -o $@ $(filter %.cpp,$^)

.PHONY: test-top test-top-model test-top-lean test-top-lean-model
# Run the 32-port list, every test at 8 ports and the lean list, and fail if any run fails
test-top: $(TOP_BIN) $(TOP_8P_BIN) $(TOP_LEAN_BIN)
	status=0; \
	TESTS="$(TOP_32_TESTS)" $(TOP_DIR)/run_tests.sh $(TOP_BIN) $(TOP_BUILD) $(JOBS) +verilator+rand+reset+2 || status=1; \
	$(TOP_DIR)/run_tests.sh $(TOP_8P_BIN) $(TOP_BUILD)/8p $(JOBS) +verilator+rand+reset+2 || status=1; \
	TESTS="$(TOP_LEAN_TESTS)" $(TOP_DIR)/run_tests.sh $(TOP_LEAN_BIN) $(TOP_BUILD)/lean $(JOBS) +verilator+rand+reset+2 || status=1; \
	exit $$status

test-top-lean: $(TOP_LEAN_BIN)
	TESTS="$(TOP_LEAN_TESTS)" $(TOP_DIR)/run_tests.sh $(TOP_LEAN_BIN) $(TOP_BUILD)/lean $(JOBS) +verilator+rand+reset+2

test-top-model: $(TOP_MODEL_BIN) $(TOP_LEAN_MODEL_BIN)
	status=0; \
	$(TOP_DIR)/run_tests.sh $(TOP_MODEL_BIN) $(TOP_BUILD)/model-only $(JOBS) || status=1; \
	TESTS="$(TOP_LEAN_TESTS)" $(TOP_DIR)/run_tests.sh $(TOP_LEAN_MODEL_BIN) $(TOP_BUILD)/model-only-lean $(JOBS) || status=1; \
	exit $$status

# Delivered fraction with plane 0 fenced at 32 ports, 95% and 50% uniform load, for
# information. It is not part of test-top, because the targets of the requirements are
# those of two-plane operation and each run takes 22,000 slots.
.PHONY: target-plane-fenced
target-plane-fenced: $(TOP_BIN)
	@mkdir -p $(TOP_BUILD)/plane-fenced
	@rm -f $(TOP_BUILD)/plane-fenced/info.txt
	status=0; \
	$(TOP_BIN) --test info_plane_fenced_95 --targets-out $(TOP_BUILD)/plane-fenced/info.txt +verilator+rand+reset+2 \
	  >$(TOP_BUILD)/plane-fenced/95.log 2>&1 & high=$$!; \
	$(TOP_BIN) --test info_plane_fenced_50 --targets-out $(TOP_BUILD)/plane-fenced/info.txt +verilator+rand+reset+2 \
	  >$(TOP_BUILD)/plane-fenced/50.log 2>&1 & low=$$!; \
	wait $$high || status=1; wait $$low || status=1; \
	grep -h -E '^(PASS|FAIL)' $(TOP_BUILD)/plane-fenced/95.log $(TOP_BUILD)/plane-fenced/50.log; \
	cat $(TOP_BUILD)/plane-fenced/info.txt; \
	exit $$status

# Throughput at 95% and latency ratio at 80% under the wait weight at 32 ports, for information.
# Each figure is printed against the requirement it would answer, and only a run that cannot
# complete fails the target. It is not part of test-top, because the targets of the requirements
# are those of the occupancy weight and each run takes 22,000 slots.
WAIT_WEIGHT_RUNS := info_wait_uniform_95 info_wait_nonuniform_95 info_wait_bursty_95 info_wait_latency_80

.PHONY: target-wait-weight
target-wait-weight: $(TOP_BIN)
	@mkdir -p $(TOP_BUILD)/wait-weight
	@rm -f $(TOP_BUILD)/wait-weight/info.txt $(TOP_BUILD)/wait-weight/*.log
	status=0; \
	printf '%s\n' $(WAIT_WEIGHT_RUNS) | xargs -P $(JOBS) -I{} sh -c \
	  '$(TOP_BIN) --test {} --targets-out $(TOP_BUILD)/wait-weight/info.txt +verilator+rand+reset+2 \
	  >$(TOP_BUILD)/wait-weight/{}.log 2>&1' || status=1; \
	grep -h -E '^(PASS|FAIL)' $(TOP_BUILD)/wait-weight/*.log; \
	sort $(TOP_BUILD)/wait-weight/info.txt; \
	exit $$status

TEST_TARGETS += test-top
