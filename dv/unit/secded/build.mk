# SECDED library test at the widths of the 32-port core, and at 64 bits

SECDED_BUILD := $(BUILD)/unit-secded
SECDED_SRC := rtl/emb_pkg.sv rtl/lib/emb_secded_enc.sv rtl/lib/emb_secded_dec.sv dv/unit/secded/tb_secded.sv

.PHONY: test-secded

$(SECDED_BUILD)/tb_secded: $(SECDED_SRC) dv/unit/secded/build.mk
	@mkdir -p $(SECDED_BUILD)
	$(VERILATOR) --binary --timing -Wno-fatal -O2 -j 2 +incdir+rtl/lib --top-module tb_secded --Mdir $(SECDED_BUILD) \
	  -o tb_secded $(SECDED_SRC) > $(SECDED_BUILD)/build.log 2>&1 || { tail -30 $(SECDED_BUILD)/build.log; exit 1; }

test-secded: $(SECDED_BUILD)/tb_secded
	@set -o pipefail; $(SECDED_BUILD)/tb_secded +verilator+seed+7 | tee $(SECDED_BUILD)/run.log
	@grep -q '^[0-9]* passed, 0 failed$$' $(SECDED_BUILD)/run.log

TEST_TARGETS += test-secded
