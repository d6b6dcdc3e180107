# Gate-level simulation of the synthesized core (make gls)

GLS_PORTS ?= 4
GLS_DIR := $(CURDIR)/$(BUILD)/gls
GLS_NETLIST := $(GLS_DIR)/synth/netlist.v
GLS_RESET_BIN := $(GLS_DIR)/reset/emb_gls_reset_tb.vvp
GLS_KEEP_NETS := issue_valid issue_xfer issue_mcast flush_start output_flush_start
GLS_MODELS := $(wildcard syn/models/*.sv)

# The platform's cell models, typical corner RVT, and its empty tap and filler cells
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS = $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v) $(GLS_CELL_DIR)/empty.v

# Liberty files come unpacked from the synthesis build, whose rules follow this file
GLS_LIB_DONE := $(CURDIR)/$(BUILD)/synth/lib/.done

.PHONY: gls gls-netlist gls-reset

# The top-level test on the netlist cannot run yet, because Verilator needs
# over 6.8 GB to read the 4-port netlist, so the target fails after the reset
# check (see the known issues)
gls: gls-reset
	@echo "gls: reset check passed, the $(GLS_PORTS)-port netlist leaves reset from X with every control output known"
	@echo "gls: FAILED, no top-level test runs on the netlist"
	@exit 1

# Synthesize the whole core as make synth does, with the observation nets kept
gls-netlist: $(GLS_NETLIST)

$(GLS_NETLIST): $(GLS_LIB_DONE) $(RTL_SRC) $(RTL_F) syn/synth.tcl syn/gls.mk
	@mkdir -p $(@D)
	@rm -f $@
	@echo "gls: synthesizing emb_cioq at $(GLS_PORTS) ports"
	grep -v '^-' rtl/emb_cioq.f > $(@D)/files.f
	SYNTH_KEEP_NETS="$(GLS_KEEP_NETS)" TMPDIR=/tmp /usr/bin/time -v -o $(@D)/time.txt \
	  yosys -q -l $(@D)/yosys.log -c syn/synth.tcl -- emb_cioq $(@D)/files.f $(@D) $(SYNTH_CLOCK_PS) \
	  NUM_PORTS=$(GLS_PORTS) $(SYNTH_LIBS)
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
	/usr/bin/time -v -o $(@D)/build_time.txt iverilog -g2012 -DEMB_NUM_PORTS=$(GLS_PORTS) \
	  -s emb_gls_reset_tb -o $@ dv/gls/emb_gls_reset_tb.sv $(GLS_MODELS) $(GLS_NETLIST) \
	  $(GLS_CELL_MODELS) > $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; exit 1; }
	@grep -E "Elapsed|Maximum resident" $(@D)/build_time.txt | sed 's/^\s*/gls: Icarus compile /'
