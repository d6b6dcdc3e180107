# Synthesis and static timing for ASAP7 (make synth)

SYNTH_SRC ?= $(CURDIR)
SYNTH_DIR := $(CURDIR)/$(BUILD)/synth
SYNTH_CLOCK_PS := 2604
SYNTH_PLATFORM := $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_SRC := $(SYNTH_PLATFORM)/lib/NLDM
SYNTH_LIB_DIR := $(SYNTH_DIR)/lib

# Slow corner cells and the macros the RAM wrappers use
SYNTH_CELL_LIBS := asap7sc7p5t_AO_RVT_SS_nldm_211120.lib \
                   asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib \
                   asap7sc7p5t_OA_RVT_SS_nldm_211120.lib \
                   asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib \
                   asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
SYNTH_MACRO_LIBS := fakeram7_2048x39.lib fakeram7_256x256.lib fakeregfile_128x64.lib
SYNTH_LIBS := $(addprefix $(SYNTH_LIB_DIR)/,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS))

# Every unit at 32 ports, the request builder and the whole core at 32 ports
# from the timing models of their units, and the whole core at 8 ports flat
SYNTH_UNITS ?= emb_ingress_port emb_voq_buffer emb_dequeue_seq emb_rb_slice emb_rb_credit \
               emb_match_engine emb_match_engine_b emb_mcast_sched emb_crossbar \
               emb_egress_buffer emb_egress_sched emb_ctrl emb_stats emb_input_drain \
               emb_port_drain emb_request_builder emb_cioq_32p emb_cioq_8p
SYNTH_TOP_emb_cioq_8p := emb_cioq
SYNTH_PARAMS_emb_cioq_8p := NUM_PORTS=8
SYNTH_TOP_emb_cioq_32p := emb_cioq
SYNTH_PARAMS_emb_ctrl := MCAST_EN=1 STATS_EN=1 ECC_EN=1
SYNTH_PARAMS_emb_match_engine := ENGINE_ID=0
SYNTH_TOP_emb_match_engine_b := emb_match_engine
SYNTH_PARAMS_emb_match_engine_b := ENGINE_ID=1

# Builds that read their units as timing models. Every unit is synthesized
# once, and each of its instances is an instance of its model.
SYNTH_MODELS_emb_request_builder := emb_rb_slice emb_rb_credit emb_mcast_sched
SYNTH_MODELS_emb_cioq_32p := emb_ingress_port emb_voq_buffer emb_dequeue_seq emb_rb_slice \
                             emb_rb_credit emb_mcast_sched emb_match_engine emb_match_engine_b \
                             emb_crossbar emb_egress_buffer emb_egress_sched emb_ctrl emb_stats \
                             emb_input_drain emb_port_drain

SYNTH_RTL := $(wildcard $(SYNTH_SRC)/rtl/*.sv $(SYNTH_SRC)/rtl/*.f $(SYNTH_SRC)/rtl/lib/*)

# Core file list of the tree in $(1) without its tool options, as synthesis
# reads it from that tree. make gls uses it too.
synth_file_list = grep -v '^-' $(1)/rtl/emb_cioq.f
SYNTH_SCRIPTS := syn/synth.tcl syn/sta.tcl syn/constraints.sdc syn/synth.mk

.PHONY: synth synth-ramcheck

# Each model entry: cell name, Liberty file, module and parameters
synth_models = $(foreach model,$(SYNTH_MODELS_$(1)),{$(model) $(SYNTH_DIR)/$(model)/model.lib \
  $(or $(SYNTH_TOP_$(model)),$(model)) $(SYNTH_PARAMS_$(model))})

synth: synth-ramcheck $(SYNTH_UNITS:%=$(SYNTH_DIR)/%/summary.txt)
	@syn/results.sh $(SYNTH_DIR) $(SYNTH_UNITS)

# Unpack the Liberty files once
$(SYNTH_LIB_DIR)/.done:
	@echo "synth: unpacking ASAP7 slow corner libraries"
	@mkdir -p $(SYNTH_LIB_DIR)
	@for lib in $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS); do \
	  if [ -f $(SYNTH_LIB_SRC)/$$lib.gz ]; then \
	    gunzip -c $(SYNTH_LIB_SRC)/$$lib.gz > $(SYNTH_LIB_DIR)/$$lib; \
	  else \
	    cp $(SYNTH_LIB_SRC)/$$lib $(SYNTH_LIB_DIR)/$$lib; \
	  fi; \
	done
	@touch $@

# Synthesize one unit, then time it. A unit whose source is missing or that
# fails leaves a summary that says so, and the results step fails the target.
# The run records the commit of the RTL it read, marked when rtl/ had local
# changes, and its wall-clock time.
$(SYNTH_DIR)/%/summary.txt: $(SYNTH_LIB_DIR)/.done $(SYNTH_RTL) $(SYNTH_SCRIPTS)
	@mkdir -p $(@D)
	@rm -f $@ $(@D)/netlist.v $(@D)/run.txt
	@start=$$(date +%s); \
	commit=$$(git -C $(SYNTH_SRC) rev-parse --short=7 HEAD 2>/dev/null || echo unknown); \
	if [ -n "$$(git -C $(SYNTH_SRC) status --porcelain -- rtl 2>/dev/null)" ]; then \
	  commit="$$commit+local"; \
	fi; \
	trap 'seconds=$$(( $$(date +%s) - start )); echo "$$commit|$$seconds" > $(@D)/run.txt; \
	  echo "synth: $* finished in $$seconds s on $$commit"' EXIT; \
	top=$(or $(SYNTH_TOP_$*),$*); \
	if [ ! -f $(SYNTH_SRC)/rtl/$$top.sv ]; then \
	  echo "synth: $* has no source in $(SYNTH_SRC)/rtl"; \
	  echo "missing|-|-|-" > $@; exit 0; \
	fi; \
	echo "synth: $* (top $$top $(SYNTH_PARAMS_$*))"; \
	$(call synth_file_list,$(SYNTH_SRC)) > $(@D)/files.f; \
	export SYNTH_MODELS="$(call synth_models,$*)"; \
	if ! (cd $(SYNTH_SRC) && TMPDIR=/tmp yosys -q -l $(@D)/yosys.log -c $(CURDIR)/syn/synth.tcl -- \
	    $$top $(@D)/files.f $(@D) $(SYNTH_CLOCK_PS) $(SYNTH_PARAMS_$*) $(SYNTH_LIBS)); then \
	  echo "failed|-|-|-" > $@; exit 0; \
	fi; \
	SYNTH_TOP=$$top SYNTH_NAME=$* SYNTH_OUT=$(@D) SYNTH_SDC=$(CURDIR)/syn/constraints.sdc \
	  SYNTH_LIBS="$(SYNTH_LIBS)" sta -no_init -no_splash -exit syn/sta.tcl > $(@D)/sta.log 2>&1 \
	  || { echo "failed|-|-|-" > $@; echo "synth: $* timing failed, see $(@D)/sta.log"; }

# A build from models waits for the models of its units
$(foreach build,$(SYNTH_UNITS),$(if $(SYNTH_MODELS_$(build)),$(eval \
  $(SYNTH_DIR)/$(build)/summary.txt: $(SYNTH_MODELS_$(build):%=$(SYNTH_DIR)/%/model.lib))))

# Write a unit's timing model with OpenSTA from its netlist. The model is kept
# while the netlist, the script and the constraints that made it are the same,
# because the models of the large units take hours. Without a model, the builds
# that read it fail to synthesize and the results step fails the target.
SYNTH_MODEL_INPUTS := syn/model.tcl syn/constraints.sdc

$(SYNTH_DIR)/%/model.lib: $(SYNTH_DIR)/%/summary.txt $(SYNTH_MODEL_INPUTS)
	@if ! grep -q '^all|' $<; then \
	  echo "synth: $* did not synthesize, so it has no timing model"; rm -f $@ $(@D)/model.key; \
	  exit 0; \
	fi; \
	key=$$(cat $(@D)/netlist.v $(SYNTH_MODEL_INPUTS) | sha256sum | cut -d ' ' -f 1); \
	if [ -s $@ ] && [ "$$(cat $(@D)/model.key 2>/dev/null)" = "$$key" ]; then \
	  echo "synth: timing model of $* kept, its netlist is unchanged"; touch $@; exit 0; \
	fi; \
	rm -f $@ $(@D)/model.key $(@D)/model_run.txt; \
	echo "synth: writing the timing model of $*"; \
	start=$$(date +%s); \
	if SYNTH_TOP=$(or $(SYNTH_TOP_$*),$*) SYNTH_NAME=$* SYNTH_OUT=$(@D) \
	    SYNTH_SDC=$(CURDIR)/syn/constraints.sdc SYNTH_LIBS="$(SYNTH_LIBS)" \
	    sta -no_init -no_splash -exit syn/model.tcl > $(@D)/model.log 2>&1 && [ -s $@ ]; then \
	  seconds=$$(( $$(date +%s) - start )); \
	  echo "$$seconds" > $(@D)/model_run.txt; echo "$$key" > $(@D)/model.key; \
	  echo "synth: timing model of $* written in $$seconds s"; \
	else \
	  echo "synth: timing model of $* failed, see $(@D)/model.log"; rm -f $@; \
	fi

# Check the macro branch of the RAM wrappers against a reference model
SYNTH_CHECK_SRC := rtl/lib/emb_sram_sp.sv rtl/lib/emb_rf_1r1w.sv $(wildcard syn/models/*.sv) \
                   $(wildcard syn/check/*.sv)

synth-ramcheck: $(SYNTH_DIR)/ramcheck/emb_ram_check_tb
	@echo "synth: checking the RAM wrappers on their macro branch"
	$(SYNTH_DIR)/ramcheck/emb_ram_check_tb +verilator+seed+1

$(SYNTH_DIR)/ramcheck/emb_ram_check_tb: $(SYNTH_CHECK_SRC)
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing -j 2 -Wall -Wno-fatal --assert -O1 +define+EMB_ASAP7_MACROS \
	  +incdir+rtl/lib --Mdir $(@D) --top-module emb_ram_check_tb -o emb_ram_check_tb \
	  $(SYNTH_CHECK_SRC) > $(@D)/build.log 2>&1
