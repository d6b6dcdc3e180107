# Embrun-CIOQ build and test

SHELL := /bin/bash
BUILD := build
JOBS ?= $(shell nproc)

RTL_F := rtl/emb_cioq.f
RTL_F_8P := rtl/emb_cioq_8p.f
RTL_F_LEAN := rtl/emb_cioq_8p_lean.f
VLT := rtl/lint/verilator.vlt
RTL_SRC := $(shell grep -v '^[-+]' $(RTL_F)) rtl/lib/emb_assert.svh

# Flags shared by every Verilator build
VERILATOR := verilator
VFLAGS := -Wall -Wno-fatal --assert -O2 --x-assign unique --x-initial unique --x-initial-edge \
          +incdir+rtl/lib $(VLT)
CXXFLAGS_TB := -O2 -std=c++20

# Unit testbench builds optimize only the code that runs every cycle. Their settle and reset
# code runs once, so it is compiled without optimization. The input buffer testbench keeps
# -O2 throughout, because it runs a third slower without.
UNIT_OPT = OPT_FAST=$(filter -O%,$(CXXFLAGS_TB)) OPT_GLOBAL=$(filter -O%,$(CXXFLAGS_TB)) OPT_SLOW=-O0

# Unit and top-level test targets add themselves here, and proofs likewise
TEST_TARGETS :=
FORMAL_TARGETS :=

.PHONY: all lint lint-verilator lint-slang elab test formal clean

all: lint elab test

# Lint every shipped build
lint: lint-verilator lint-slang

lint-verilator:
	@echo "lint: verilator, 32 ports"
	$(VERILATOR) --lint-only -Wall +incdir+rtl/lib $(VLT) -f $(RTL_F) --top-module emb_cioq
	@echo "lint: verilator, 8 ports"
	$(VERILATOR) --lint-only -Wall +incdir+rtl/lib $(VLT) -f $(RTL_F_8P) --top-module emb_cioq
	@echo "lint: verilator, 8 ports without multicast, statistics and SECDED"
	$(VERILATOR) --lint-only -Wall +incdir+rtl/lib $(VLT) -f $(RTL_F_LEAN) --top-module emb_cioq

lint-slang:
	@echo "lint: slang, 32 ports"
	slang -f $(RTL_F) --top emb_cioq -Werror
	@echo "lint: slang, 8 ports"
	slang -f $(RTL_F_8P) --top emb_cioq -Werror
	@echo "lint: slang, 8 ports without multicast, statistics and SECDED"
	slang -f $(RTL_F_LEAN) --top emb_cioq -Werror

# Yosys reads the whole design and rejects latches, loops and driver faults, and
# checks that synthesis keeps the slot timer, pause mask and fence copies apart
elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/elab_32.log -c syn/elab.tcl -- 32 $(RTL_F)
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/elab_8.log -c syn/elab.tcl -- 8 $(RTL_F_8P)
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/elab_8_lean.log -c syn/elab.tcl -- 8 $(RTL_F_LEAN)
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/slot_copies_32.log -c syn/slot_copies.tcl -- 32 $(RTL_F)
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/slot_copies_8.log -c syn/slot_copies.tcl -- 8 $(RTL_F_8P)

include $(sort $(wildcard dv/*/build.mk dv/unit/*/build.mk dv/formal/*/build.mk syn/*.mk))

test: $(TEST_TARGETS)
	@echo "test: all test targets finished"

# Every proof fails the target when it fails, times out or stays undecided
formal: $(FORMAL_TARGETS)
	@test -n "$(FORMAL_TARGETS)" || { echo "formal: no proofs found"; exit 1; }
	@echo "formal: all proofs passed"

clean:
	rm -rf $(BUILD)
