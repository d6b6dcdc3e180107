# Multicast scheduler unit testbench, at 4 and 32 ports

MCAST_DIR := dv/unit/mcast
MCAST_BUILD := $(BUILD)/unit-mcast
MCAST_RTL := rtl/emb_pkg.sv rtl/lib/emb_rr_arbiter.sv rtl/emb_mcast_sched.sv
MCAST_DEPS := $(MCAST_RTL) rtl/lib/emb_assert.svh $(MCAST_DIR)/tb_mcast.cpp $(MCAST_DIR)/mcast_model.h \
              $(MCAST_DIR)/build.mk

.PHONY: test-mcast

# Build one testbench binary per port count
$(MCAST_BUILD)/p%/tb_mcast: $(MCAST_DEPS)
	@echo "mcast: building the $* port testbench"
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --cc --exe --build -j 2 --unroll-count 4 -GNUM_PORTS=$* \
	  -MAKEFLAGS "$(UNIT_OPT)" \
	  -CFLAGS "$(filter-out -O%,$(CXXFLAGS_TB)) -DTB_PORTS=$* -I$(CURDIR)/$(MCAST_DIR)" \
	  --top-module emb_mcast_sched -Mdir $(@D) -o tb_mcast \
	  $(MCAST_RTL) $(CURDIR)/$(MCAST_DIR)/tb_mcast.cpp > $(@D)/build.log 2>&1 || \
	  { tail -30 $(@D)/build.log; exit 1; }

# Run both sizes and sum their results
test-mcast: $(MCAST_BUILD)/p4/tb_mcast $(MCAST_BUILD)/p32/tb_mcast
	@set -o pipefail; status=0; \
	for ports in 4 32; do \
	  echo "mcast: running at $$ports ports"; \
	  $(MCAST_BUILD)/p$$ports/tb_mcast +verilator+rand+reset+2 | tee $(MCAST_BUILD)/p$$ports/run.log || status=1; \
	  grep -q '^[0-9]* passed, [0-9]* failed$$' $(MCAST_BUILD)/p$$ports/run.log || status=1; \
	done; \
	cat $(MCAST_BUILD)/p4/run.log $(MCAST_BUILD)/p32/run.log | \
	  awk '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3} END {print "mcast: " p " passed, " f " failed"}'; \
	exit $$status

TEST_TARGETS += test-mcast

# The 4-port build alone, for planted faults that it catches
.PHONY: test-mcast-p4
test-mcast-p4: $(MCAST_BUILD)/p4/tb_mcast
	@set -o pipefail; echo "mcast: running at 4 ports"; \
	$(MCAST_BUILD)/p4/tb_mcast +verilator+rand+reset+2 | tee $(MCAST_BUILD)/p4/run.log; \
	grep -q '^[0-9]* passed, 0 failed$$' $(MCAST_BUILD)/p4/run.log
