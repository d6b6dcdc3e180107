# Statistics and control unit testbench: 32 ports, and 3 ports without statistics or SECDED

STATS_DIR := dv/unit/stats
STATS_BUILD := $(BUILD)/unit-stats
STATS_RTL := rtl/emb_pkg.sv rtl/lib/emb_rf_1r1w.sv rtl/emb_err_log.sv rtl/emb_plane_status.sv rtl/emb_ctrl.sv rtl/emb_stats.sv \
             $(STATS_DIR)/emb_stats_tb_top.sv
STATS_DEPS := $(STATS_RTL) rtl/lib/emb_assert.svh $(STATS_DIR)/tb_stats.cpp $(STATS_DIR)/build.mk
STATS_CONFIGS := p32s1e1 p3s0e0

.PHONY: test-stats

# Build one binary per configuration, pPORTSsSTATS_ENeECC_EN. Signals are public so that the
# testbench can write a counter near 2^48 into the bank.
$(STATS_BUILD)/%/tb_stats: $(STATS_DEPS)
	@echo "stats: building the $* testbench"
	@mkdir -p $(STATS_BUILD)/$*
	@ports=$$(echo $* | sed 's/p\([0-9]*\)s.*/\1/'); stats=$$(echo $* | sed 's/.*s\([01]\).*/\1/'); \
	ecc=$$(echo $* | sed 's/.*e//'); \
	$(VERILATOR) $(VFLAGS) --cc --exe --build -j 2 --public-flat-rw -GNUM_PORTS=$$ports -GSTATS_EN=$$stats \
	  -GECC_EN=$$ecc -MAKEFLAGS "$(UNIT_OPT)" \
	  -CFLAGS "$(filter-out -O%,$(CXXFLAGS_TB)) -DTB_PORTS=$$ports -DTB_STATS_EN=$$stats -DTB_ECC_EN=$$ecc" \
	  --top-module emb_stats_tb_top -Mdir $(STATS_BUILD)/$* -o tb_stats \
	  $(STATS_RTL) $(CURDIR)/$(STATS_DIR)/tb_stats.cpp > $(STATS_BUILD)/$*/build.log 2>&1 || \
	  { tail -30 $(STATS_BUILD)/$*/build.log; exit 1; }

test-stats: $(foreach config,$(STATS_CONFIGS),$(STATS_BUILD)/$(config)/tb_stats)
	@set -o pipefail; status=0; \
	for config in $(STATS_CONFIGS); do \
	  echo "stats: running $$config"; \
	  $(STATS_BUILD)/$$config/tb_stats +verilator+rand+reset+2 | tee $(STATS_BUILD)/$$config/run.log || status=1; \
	  grep -q '^[0-9]* passed, 0 failed$$' $(STATS_BUILD)/$$config/run.log || status=1; \
	done; \
	exit $$status

TEST_TARGETS += test-stats

# A 4-port build with statistics and SECDED, for planted faults that it catches. CI
# runs it only for those faults.
.PHONY: test-stats-p4
test-stats-p4: $(STATS_BUILD)/p4s1e1/tb_stats
	@set -o pipefail; echo "stats: running p4s1e1"; \
	$(STATS_BUILD)/p4s1e1/tb_stats +verilator+rand+reset+2 | tee $(STATS_BUILD)/p4s1e1/run.log; \
	grep -q '^[0-9]* passed, 0 failed$$' $(STATS_BUILD)/p4s1e1/run.log
