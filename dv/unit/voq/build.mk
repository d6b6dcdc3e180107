# VOQ buffer unit test, at 4 ports with a small and the default buffer, and
# without multicast or without SECDED at the small size

VOQ_BUILD := $(BUILD)/unit-voq
VOQ_RTL := rtl/emb_pkg.sv rtl/lib/emb_sram_sp.sv rtl/lib/emb_rf_1r1w.sv \
           rtl/lib/emb_secded_enc.sv rtl/lib/emb_secded_dec.sv \
           rtl/emb_voq_free_list.sv rtl/emb_voq_mcast_window.sv rtl/emb_voq_flush.sv \
           rtl/emb_voq_occupancy.sv rtl/emb_voq_queues.sv rtl/emb_voq_link_step.sv \
           rtl/emb_voq_banks.sv rtl/emb_voq_buffer.sv
VOQ_TB := dv/unit/voq/tb_voq_buffer.cpp
VOQ_VARIANTS := cells64 cells1024 cells64-nomcast cells64-noecc

voq_cells = $(patsubst cells%,%,$(firstword $(subst -, ,$(1))))
voq_mcast = $(if $(findstring nomcast,$(1)),0,1)
voq_ecc = $(if $(findstring noecc,$(1)),0,1)

.PHONY: test-voq

$(VOQ_BUILD)/%/Vemb_voq_buffer: $(VOQ_RTL) $(VOQ_TB) rtl/lib/emb_assert.svh dv/unit/voq/build.mk
	@echo "test-voq: building $* at 4 ports"
	@mkdir -p $(VOQ_BUILD)
	$(VERILATOR) $(VFLAGS) --cc --exe --build -j 2 -Mdir $(VOQ_BUILD)/$* \
	  --top-module emb_voq_buffer -GNUM_PORTS=4 -GVOQ_CELLS=$(call voq_cells,$*) \
	  -GMCAST_EN=$(call voq_mcast,$*) -GECC_EN=$(call voq_ecc,$*) \
	  -CFLAGS "$(CXXFLAGS_TB) -DTB_NUM_PORTS=4 -DTB_VOQ_CELLS=$(call voq_cells,$*) \
	  -DTB_MCAST_EN=$(call voq_mcast,$*) -DTB_ECC_EN=$(call voq_ecc,$*)" \
	  $(VOQ_RTL) $(abspath $(VOQ_TB)) > $(VOQ_BUILD)/build-$*.log

test-voq: $(foreach variant,$(VOQ_VARIANTS),$(VOQ_BUILD)/$(variant)/Vemb_voq_buffer)
	@set -e; for variant in $(VOQ_VARIANTS); do \
	  echo "test-voq: running $$variant at 4 ports"; \
	  rm -f $(VOQ_BUILD)/$$variant/passed; \
	  $(VOQ_BUILD)/$$variant/Vemb_voq_buffer +verilator+rand+reset+2; \
	  touch $(VOQ_BUILD)/$$variant/passed; \
	done

TEST_TARGETS += test-voq

# The small buffer with multicast and SECDED alone, for planted faults that it catches,
# stopping at the first failure. A binary that test-voq has passed since it was built is not
# run again, which spares the planted-fault run's baseline.
.PHONY: test-voq-cells64
test-voq-cells64: $(VOQ_BUILD)/cells64/Vemb_voq_buffer
	@if [ $(VOQ_BUILD)/cells64/passed -nt $< ]; then echo "test-voq: cells64 passed in test-voq"; exit 0; fi; \
	echo "test-voq: running cells64 at 4 ports"; \
	$< +verilator+rand+reset+2 --stop-on-fail
