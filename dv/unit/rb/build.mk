# Request builder unit testbench, at 4 and 32 ports

RB_DIR := dv/unit/rb
RB_BUILD := $(BUILD)/unit-rb
RB_RTL := rtl/emb_pkg.sv rtl/lib/emb_rr_arbiter.sv rtl/emb_rb_credit.sv rtl/emb_rb_slice.sv \
  rtl/emb_mcast_sched.sv rtl/emb_request_builder.sv
RB_DEPS := $(RB_RTL) rtl/lib/emb_assert.svh $(RB_DIR)/tb_rb.cpp $(RB_DIR)/rb_model.h

.PHONY: test-rb

# Build one testbench binary per port count
$(RB_BUILD)/p%/tb_rb: $(RB_DEPS) $(RB_DIR)/build.mk
	@echo "rb: building the $* port testbench"
	@mkdir -p $(RB_BUILD)/p$*
	$(VERILATOR) $(VFLAGS) --cc --exe --build -j 2 --unroll-count 8 -GNUM_PORTS=$* \
	  -MAKEFLAGS "$(UNIT_OPT)" \
	  -CFLAGS "$(filter-out -O%,$(CXXFLAGS_TB)) -DTB_PORTS=$* -I$(CURDIR)/$(RB_DIR)" \
	  --top-module emb_request_builder -Mdir $(RB_BUILD)/p$* -o tb_rb \
	  $(RB_RTL) $(CURDIR)/$(RB_DIR)/tb_rb.cpp > $(RB_BUILD)/p$*/build.log 2>&1 || \
	  { tail -30 $(RB_BUILD)/p$*/build.log; exit 1; }

# Run both sizes and sum their results
test-rb: $(RB_BUILD)/p4/tb_rb $(RB_BUILD)/p32/tb_rb
	@set -o pipefail; status=0; \
	for ports in 4 32; do \
	  echo "rb: running at $$ports ports"; \
	  $(RB_BUILD)/p$$ports/tb_rb +verilator+rand+reset+2 | tee $(RB_BUILD)/p$$ports/run.log || status=1; \
	  grep -q '^[0-9]* passed, [0-9]* failed$$' $(RB_BUILD)/p$$ports/run.log || status=1; \
	done; \
	cat $(RB_BUILD)/p4/run.log $(RB_BUILD)/p32/run.log | \
	  awk '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3} END {print "rb: " p " passed, " f " failed"}'; \
	exit $$status

TEST_TARGETS += test-rb

# The 4-port build alone, for planted faults that it catches
.PHONY: test-rb-p4
test-rb-p4: $(RB_BUILD)/p4/tb_rb
	@set -o pipefail; echo "rb: running at 4 ports"; \
	$(RB_BUILD)/p4/tb_rb +verilator+rand+reset+2 | tee $(RB_BUILD)/p4/run.log; \
	grep -q '^[0-9]* passed, 0 failed$$' $(RB_BUILD)/p4/run.log
