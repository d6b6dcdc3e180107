# Gate-level simulation of the synthesized core (make gls)

GLS_PORTS ?= 4
GLS_BUILD ?= lean
GLS_TESTS ?= random_uniform_moderate random_uniform_full
GLS_DIR := $(CURDIR)/$(BUILD)/gls/$(GLS_BUILD)_$(GLS_PORTS)p
GLS_NETLIST := $(GLS_DIR)/synth/netlist.v
GLS_RESET_BIN := $(GLS_DIR)/reset/emb_gls_reset_tb.vvp
GLS_FLAT := $(GLS_DIR)/verilator/netlist_flat.v
GLS_SIM_BIN := $(GLS_DIR)/verilator/obj/tb_top_gls
GLS_RTL_BIN := $(GLS_DIR)/rtl/tb_top_gls_rtl
GLS_XPROP_NETLIST := $(GLS_DIR)/xprop/netlist.v
GLS_XPROP_BIN := $(GLS_DIR)/xprop/emb_gls_reset_tb.vvp
GLS_KEEP_NETS := issue_valid issue_xfer issue_mcast flush_start output_flush_start
GLS_MODELS := $(wildcard syn/models/*.sv)

# Core parameters and harness defines of each build
GLS_PARAMS_default :=
GLS_PARAMS_lean := MCAST_EN=0 STATS_EN=0 ECC_EN=0
GLS_DEFS_default :=
GLS_DEFS_lean := $(TOP_LEAN_DEFS)
GLS_PARAMS := NUM_PORTS=$(GLS_PORTS) $(GLS_PARAMS_$(GLS_BUILD))
GLS_DEFS := -DEMB_NUM_PORTS=$(GLS_PORTS) $(GLS_DEFS_$(GLS_BUILD))

# The platform's cell models, typical corner RVT, and its empty tap and filler cells
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS = $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v) $(GLS_CELL_DIR)/empty.v

# Fail a testbench build that leaves an input of the core floating, because its z
# would reach the netlist as x that no reset can clear
define gls_check_inputs
@if grep "dangling input port" $(@D)/build.log; then \
	  rm -f $@; echo "gls: an input of emb_cioq is not driven"; exit 1; \
	fi
endef

# Liberty files come unpacked from the synthesis build, whose rules follow this file
GLS_LIB_DONE := $(CURDIR)/$(BUILD)/synth/lib/.done

.PHONY: gls gls-netlist gls-reset gls-test gls-rtl gls-xprop

# Run every check even when one fails, and fail unless all pass
gls:
	@status=0; \
	$(MAKE) --no-print-directory gls-reset || { echo "gls: FAILED, reset check"; status=1; }; \
	$(MAKE) --no-print-directory gls-test || { echo "gls: FAILED, top-level tests on the netlist"; status=1; }; \
	$(MAKE) --no-print-directory gls-xprop || { echo "gls: FAILED, reset check on the netlist that keeps x"; status=1; }; \
	[ $$status -eq 0 ] && echo "gls: passed, reset check, top-level tests and x check on the $(GLS_BUILD) $(GLS_PORTS)-port netlist"; \
	exit $$status

# Synthesize the whole core as make synth does, with the observation nets kept
gls-netlist: $(GLS_NETLIST)

$(GLS_NETLIST): $(GLS_LIB_DONE) $(RTL_SRC) $(RTL_F) syn/synth.tcl
	@mkdir -p $(@D)
	@rm -f $@
	@echo "gls: synthesizing emb_cioq, $(GLS_BUILD) build at $(GLS_PORTS) ports"
	$(call synth_file_list,$(CURDIR)) > $(@D)/files.f
	SYNTH_KEEP_NETS="$(GLS_KEEP_NETS)" TMPDIR=/tmp /usr/bin/time -v -o $(@D)/time.txt \
	  yosys -q -l $(@D)/yosys.log -c syn/synth.tcl -- emb_cioq $(@D)/files.f $(@D) $(SYNTH_CLOCK_PS) \
	  $(GLS_PARAMS) $(SYNTH_LIBS)
	@grep -E "Elapsed|Maximum resident" $(@D)/time.txt | sed 's/^\s*/gls: synthesis /'
	@grep -m1 -E "^ +[0-9]+ +[0-9.E+-]+ +cells$$" $(@D)/stat.txt | sed 's/^\s*/gls: /'

# Reset from X in Icarus, with the platform's cell models and the macro models
gls-reset: $(GLS_RESET_BIN)
	@echo "gls: reset check in Icarus"
	cd $(dir $<) && /usr/bin/time -v -o time.txt vvp -n $< | tee run.log
	@grep -q "gls-reset: PASS" $(dir $<)run.log
	@grep -E "Elapsed|Maximum resident" $(dir $<)time.txt | sed 's/^\s*/gls: reset check /'

$(GLS_RESET_BIN): $(GLS_NETLIST) dv/gls/emb_gls_reset_tb.sv $(GLS_MODELS)
	@mkdir -p $(@D)
	@echo "gls: compiling the netlist for Icarus"
	@test -d "$(GLS_CELL_DIR)" || { echo "gls: no ASAP7 cell models in $(GLS_CELL_DIR)"; exit 1; }
	/usr/bin/time -v -o $(@D)/build_time.txt iverilog -g2012 -Wportbind -DEMB_NUM_PORTS=$(GLS_PORTS) \
	  -s emb_gls_reset_tb -o $@ dv/gls/emb_gls_reset_tb.sv $(GLS_MODELS) $(GLS_NETLIST) \
	  $(GLS_CELL_MODELS) > $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; exit 1; }
	$(gls_check_inputs)
	@grep -E "Elapsed|Maximum resident" $(@D)/build_time.txt | sed 's/^\s*/gls: Icarus compile /'

# Write the netlist as plain logic, each cell from its Liberty function
$(GLS_FLAT): $(GLS_NETLIST) dv/gls/emb_gls_flatten.tcl
	@mkdir -p $(@D)
	@rm -f $@
	GLS_KEEP_NETS="$(GLS_KEEP_NETS)" TMPDIR=/tmp /usr/bin/time -v -o $(@D)/flatten_time.txt \
	  yosys -q -l $(@D)/flatten.log -c dv/gls/emb_gls_flatten.tcl -- $< $@ $(SYNTH_LIBS)
	@grep -E "Elapsed|Maximum resident" $(@D)/flatten_time.txt | sed 's/^\s*/gls: flattening /'

# Verilate the plain netlist with the macro models, the top-level harness and the
# reference model. Lint is off, because the netlist is machine-written.
$(GLS_SIM_BIN): $(GLS_FLAT) $(GLS_MODELS) dv/gls/emb_gls.vlt $(TOP_TB_SRC) $(TOP_TB_HDR) $(TOP_MODEL_SRC) \
                dv/model/emb_model.h
	@mkdir -p $(@D)
	@echo "gls: verilating the $(GLS_BUILD) $(GLS_PORTS)-port netlist"
	/usr/bin/time -v -o $(GLS_DIR)/verilator/build_time.txt \
	  $(VERILATOR) --cc --exe --build -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style -O2 \
	  --x-assign unique --x-initial unique --x-initial-edge dv/gls/emb_gls.vlt \
	  $(GLS_MODELS) $(GLS_FLAT) --top-module emb_cioq --output-split-cfuncs 3000 \
	  -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1" --Mdir $(@D) -o $(notdir $@) \
	  -CFLAGS "-O1 -std=c++20 -DEMB_WITH_RTL $(GLS_DEFS) -I$(abspath $(TOP_DIR)) -I$(abspath dv/model) -I$(abspath sw)" \
	  $(abspath $(TOP_TB_SRC) $(TOP_MODEL_SRC)) > $(GLS_DIR)/verilator/build.log 2>&1 \
	  || { tail -20 $(GLS_DIR)/verilator/build.log; exit 1; }
	@grep -E "Elapsed|Maximum resident" $(GLS_DIR)/verilator/build_time.txt | sed 's/^\s*/gls: Verilator build /'

# Run the top-level tests on the netlist, each checked cycle by cycle against the
# reference model, on three seeds each
gls-test: $(GLS_SIM_BIN)
	@echo "gls: $(GLS_TESTS) on the $(GLS_BUILD) $(GLS_PORTS)-port netlist"
	TESTS="$(GLS_TESTS)" /usr/bin/time -v -o $(GLS_DIR)/verilator/run_time.txt \
	  $(TOP_DIR)/run_tests.sh $(GLS_SIM_BIN) $(GLS_DIR)/verilator 1 +verilator+rand+reset+2
	@grep -E "Elapsed|Maximum resident" $(GLS_DIR)/verilator/run_time.txt | sed 's/^\s*/gls: netlist runs /'

# Run the same tests on the RTL in the same build and size
gls-rtl: $(GLS_RTL_BIN)
	TESTS="$(GLS_TESTS)" $(TOP_DIR)/run_tests.sh $(GLS_RTL_BIN) $(GLS_DIR)/rtl 1 +verilator+rand+reset+2

$(GLS_RTL_BIN): $(TOP_DEPS) syn/gls.mk
	$(call verilate_top,$(@D),$(notdir $@),$(GLS_PORTS),$(addprefix -G,$(GLS_PARAMS_$(GLS_BUILD))),$(GLS_DEFS_$(GLS_BUILD)))

# Run the reset check on a word-level netlist in which every x stays x, because
# no pass may resolve a don't-care. It needs no PDK.
gls-xprop: $(GLS_XPROP_BIN)
	@echo "gls: reset check in Icarus on the netlist that keeps x"
	cd $(dir $<) && /usr/bin/time -v -o time.txt vvp -n $< | tee run.log
	@grep -q "gls-reset: PASS" $(dir $<)run.log
	@grep -E "Elapsed|Maximum resident" $(dir $<)time.txt | sed 's/^\s*/gls: x check /'

$(GLS_XPROP_NETLIST): $(RTL_SRC) $(RTL_F) dv/gls/emb_gls_xprop.tcl
	@mkdir -p $(@D)
	@rm -f $@
	grep -v '^-' $(RTL_F) > $(@D)/files.f
	TMPDIR=/tmp /usr/bin/time -v -o $(@D)/synth_time.txt \
	  yosys -q -l $(@D)/yosys.log -c dv/gls/emb_gls_xprop.tcl -- $(@D)/files.f $@ $(GLS_PARAMS)
	@grep -E "Elapsed|Maximum resident" $(@D)/synth_time.txt | sed 's/^\s*/gls: word-level synthesis /'

$(GLS_XPROP_BIN): $(GLS_XPROP_NETLIST) dv/gls/emb_gls_reset_tb.sv
	@echo "gls: compiling the word-level netlist for Icarus"
	/usr/bin/time -v -o $(@D)/build_time.txt iverilog -g2012 -Wportbind -DEMB_NUM_PORTS=$(GLS_PORTS) \
	  -s emb_gls_reset_tb -o $@ dv/gls/emb_gls_reset_tb.sv $(GLS_XPROP_NETLIST) \
	  > $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; exit 1; }
	$(gls_check_inputs)
	@grep -E "Elapsed|Maximum resident" $(@D)/build_time.txt | sed 's/^\s*/gls: Icarus compile /'
