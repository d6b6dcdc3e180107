# VOQ buffer unit test, at 4 ports with a small and the default buffer

VOQ_BUILD := $(BUILD)/unit-voq
VOQ_RTL := rtl/emb_pkg.sv rtl/lib/emb_sram_sp.sv rtl/lib/emb_rf_1r1w.sv \
           rtl/emb_voq_free_list.sv rtl/emb_voq_buffer.sv
VOQ_TB := dv/unit/voq/tb_voq_buffer.cpp
VOQ_SIZES := 64 1024

.PHONY: test-voq

$(VOQ_BUILD)/cells%/Vemb_voq_buffer: $(VOQ_RTL) $(VOQ_TB) rtl/lib/emb_assert.svh dv/unit/voq/build.mk
	@echo "test-voq: building at 4 ports, $* cells"
	@mkdir -p $(VOQ_BUILD)
	$(VERILATOR) $(VFLAGS) --cc --exe --build -j 2 -Mdir $(VOQ_BUILD)/cells$* \
	  --top-module emb_voq_buffer -GNUM_PORTS=4 -GVOQ_CELLS=$* \
	  -CFLAGS "$(CXXFLAGS_TB) -DTB_NUM_PORTS=4 -DTB_VOQ_CELLS=$*" \
	  $(VOQ_RTL) $(abspath $(VOQ_TB)) > $(VOQ_BUILD)/build-cells$*.log

test-voq: $(foreach size,$(VOQ_SIZES),$(VOQ_BUILD)/cells$(size)/Vemb_voq_buffer)
	@set -e; for size in $(VOQ_SIZES); do \
	  echo "test-voq: running at 4 ports, $$size cells"; \
	  $(VOQ_BUILD)/cells$$size/Vemb_voq_buffer +verilator+rand+reset+2; \
	done

TEST_TARGETS += test-voq
