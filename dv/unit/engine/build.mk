# Matching engine unit test, at 4 and 32 ports

ENGINE_TB_DIR := dv/unit/engine
ENGINE_BUILD := $(BUILD)/unit-engine
ENGINE_RTL := rtl/emb_pkg.sv rtl/lib/emb_rr_arbiter.sv rtl/emb_match_arbiters.sv \
              rtl/emb_match_pointers.sv rtl/emb_match_engine.sv \
              $(ENGINE_TB_DIR)/emb_match_engine_pair_tb.sv
ENGINE_PORTS := 4 32

.PHONY: test-engine

# Build one model per port count. Loops are kept rolled to avoid a 15 MB
# model at 32 ports, which takes minutes to compile.
$(ENGINE_BUILD)/ports%/Vengine_tb: $(ENGINE_RTL) $(ENGINE_TB_DIR)/engine_tb.cpp rtl/lib/emb_assert.svh $(ENGINE_TB_DIR)/build.mk
	@echo "engine: building the $* port model"
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --cc --exe --build -j 2 --unroll-count 4 -GNUM_PORTS=$* \
	  -MAKEFLAGS "$(UNIT_OPT)" \
	  -CFLAGS "$(filter-out -O%,$(CXXFLAGS_TB)) -DNUM_PORTS=$*" --Mdir $(@D) -o Vengine_tb \
	  --top-module emb_match_engine_pair_tb $(ENGINE_RTL) $(abspath $(ENGINE_TB_DIR)/engine_tb.cpp) > $(@D)/build.log

test-engine: $(foreach ports,$(ENGINE_PORTS),$(ENGINE_BUILD)/ports$(ports)/Vengine_tb)
	@status=0; \
	for ports in $(ENGINE_PORTS); do \
	  echo "engine: running at $$ports ports"; \
	  $(ENGINE_BUILD)/ports$$ports/Vengine_tb +verilator+rand+reset+2 +seed=$$((ports * 7919 + 1)) || status=1; \
	done; \
	exit $$status

TEST_TARGETS += test-engine

# The 4-port build alone, for planted faults that it catches
.PHONY: test-engine-p4
test-engine-p4: $(ENGINE_BUILD)/ports4/Vengine_tb
	@echo "engine: running at 4 ports"
	$(ENGINE_BUILD)/ports4/Vengine_tb +verilator+rand+reset+2 +seed=$$((4 * 7919 + 1))
