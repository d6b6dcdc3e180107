# Line, branch, port toggle and functional coverage of every top-level and unit test

COV_DIR := dv/coverage
COV_BUILD := $(BUILD)/coverage
COV_VFLAGS := --coverage-line --coverage-user -DEMB_COVERAGE
# Keep every generated file and function small. Verilator otherwise joins the files into one
# per build job, and one such file of the 32-port build compiled for over 50 minutes.
COV_SPLIT := --output-groups 0 --output-split 20000 --output-split-cfuncs 5000
COV_CFLAGS := -DEMB_COVERAGE
COV_SV := $(COV_DIR)/emb_cov.sv

# Top-level builds: 32 ports, 8 ports, and 8 ports without multicast, statistics and SECDED
COV_TOP_BIN := $(COV_BUILD)/top32/obj/tb_top
COV_TOP_8P_BIN := $(COV_BUILD)/top8/obj/tb_top_8p
COV_TOP_LEAN_BIN := $(COV_BUILD)/lean/obj/tb_top_lean
# This file is read before the top-level and unit ones, so their variables are expanded late
COV_TOP_DEPS = $(TOP_DEPS) $(COV_SV) $(COV_DIR)/build.mk

$(COV_TOP_BIN) $(COV_TOP_8P_BIN) $(COV_TOP_LEAN_BIN): TOP_VFLAGS_EXTRA += $(COV_VFLAGS) $(COV_SPLIT) $(abspath $(COV_SV))
# Leave out the harness's -O2, which would come after and override the -O0 and -O1 that the
# generated code is meant to be compiled at
$(COV_TOP_BIN) $(COV_TOP_8P_BIN) $(COV_TOP_LEAN_BIN): CXXFLAGS_TB := $(filter-out -O%,$(CXXFLAGS_TB)) $(COV_CFLAGS)

# Compile through ccache when it is installed, so that a change to the testbench or the model
# recompiles only the files it touches
ifneq ($(shell command -v ccache),)
$(COV_TOP_BIN) $(COV_TOP_8P_BIN) $(COV_TOP_LEAN_BIN): export OBJCACHE ?= ccache
$(COV_TOP_BIN) $(COV_TOP_8P_BIN) $(COV_TOP_LEAN_BIN): export CCACHE_DIR ?= $(abspath $(COV_BUILD))/ccache
endif

.SECONDEXPANSION:
$(COV_TOP_BIN): $$(COV_TOP_DEPS)
	$(call verilate_top,$(COV_BUILD)/top32/obj,tb_top,32,,)

$(COV_TOP_8P_BIN): $$(COV_TOP_DEPS)
	$(call verilate_top,$(COV_BUILD)/top8/obj,tb_top_8p,8,,)

$(COV_TOP_LEAN_BIN): $$(COV_TOP_DEPS)
	$(call verilate_top,$(COV_BUILD)/lean/obj,tb_top_lean,$(TOP_LEAN_PORTS),$(TOP_LEAN_GFLAGS),$(TOP_LEAN_DEFS))

.PHONY: coverage

COV_DATA := $(COV_BUILD)/data
COV_MERGED := $(COV_BUILD)/coverage.dat
# Unit testbenches at their small sizes: the VOQ buffer variants, the engine, multicast scheduler
# and request builder at 4 ports, and the statistics block at 32 and 3 ports
COV_UNITS := $(COV_BUILD)/units
COV_UNIT_BINS = $(COV_UNITS)/unit-engine/ports4/Vengine_tb $(COV_UNITS)/unit-mcast/p4/tb_mcast \
                 $(COV_UNITS)/unit-rb/p4/tb_rb $(foreach variant,$(VOQ_VARIANTS),$(COV_UNITS)/unit-voq/$(variant)/Vemb_voq_buffer) \
                 $(foreach config,$(STATS_CONFIGS),$(COV_UNITS)/unit-stats/$(config)/tb_stats)

# Build the unit testbenches with coverage through their own rules, at -O1 in place of the
# testbench's -O2, which took most of the 18 minutes of the 32-port statistics testbench
.PHONY: coverage-units
coverage-units:
	$(MAKE) --no-print-directory BUILD=$(COV_UNITS) VFLAGS="$(VFLAGS) --coverage-line --coverage-user" \
	  CXXFLAGS_TB="$(filter-out -O%,$(CXXFLAGS_TB)) -O1" $(COV_UNIT_BINS)

# Run every top-level test at 8 ports, all but the four 20,000-slot target measurements at 32
# ports, the lean list and the unit testbenches, each writing its own data file, then merge them,
# annotate the sources and summarize. A failed test or an unreadable report fails the target
# after the summary is written.
# COVERAGE_32=0 leaves out the 32-port build, the longest to compile and run
COVERAGE_32 ?= 1
COV_TOP32_RUN = $(if $(filter 1,$(COVERAGE_32)),$(COV_TOP_BIN))

coverage: $$(COV_TOP32_RUN) $(COV_TOP_8P_BIN) $(COV_TOP_LEAN_BIN) coverage-units
	@rm -rf $(COV_DATA) && mkdir -p $(COV_DATA)/top32 $(COV_DATA)/top8 $(COV_DATA)/lean $(COV_DATA)/unit
	@start=$$(date +%s); status=0; \
	if [ "$(COVERAGE_32)" = 1 ]; then \
	  EMB_COVERAGE_DIR=$(abspath $(COV_DATA))/top32 TESTS="$$($(COV_TOP_BIN) --list | grep -v '^target_' | tr '\n' ' ')" \
	    $(TOP_DIR)/run_tests.sh $(COV_TOP_BIN) $(COV_BUILD)/top32 $(JOBS) +verilator+rand+reset+2 || status=1; \
	else \
	  echo "coverage: the 32-port build is left out (COVERAGE_32=$(COVERAGE_32))"; \
	fi; \
	EMB_COVERAGE_DIR=$(abspath $(COV_DATA))/top8 $(TOP_DIR)/run_tests.sh $(COV_TOP_8P_BIN) $(COV_BUILD)/top8 \
	  $(JOBS) +verilator+rand+reset+2 || status=1; \
	EMB_COVERAGE_DIR=$(abspath $(COV_DATA))/lean TESTS="$(TOP_LEAN_TESTS)" $(TOP_DIR)/run_tests.sh \
	  $(COV_TOP_LEAN_BIN) $(COV_BUILD)/lean $(JOBS) +verilator+rand+reset+2 || status=1; \
	export EMB_COVERAGE_DIR=$(abspath $(COV_DATA))/unit; \
	for binary in $(COV_UNIT_BINS); do \
	  echo "coverage: $$binary"; \
	  case $$binary in *Vengine_tb) seed=+seed=31677 ;; *) seed= ;; esac; \
	  $$binary +verilator+rand+reset+2 $$seed > $(COV_DATA)/unit/$$(echo $$binary | tr / _).log 2>&1 \
	    || { echo "coverage: $$binary failed"; status=1; }; \
	done; \
	echo "coverage: merging $$(find $(COV_DATA) -name '*.dat' | wc -l) data files"; \
	verilator_coverage --write $(COV_MERGED) $$(find $(COV_DATA) -name '*.dat' | sort) || status=1; \
	rm -rf $(COV_BUILD)/annotated; \
	verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_MERGED) > /dev/null || status=1; \
	python3 $(COV_DIR)/report.py $(COV_MERGED) $(COV_DIR)/line_exclusions.txt $(COV_DIR)/toggle_exclusions.txt \
	  $(COV_BUILD)/report.txt || status=1; \
	echo "coverage: tests and report took $$(( $$(date +%s) - start )) s"; \
	exit $$status
