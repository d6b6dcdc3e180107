# Layout of the units with the OpenROAD flow (make pnr)

PNR_SRC ?= $(CURDIR)
PNR_DIR := $(abspath $(BUILD))/pnr
PNR_CORES ?= 3
PNR_CELL_LIMIT ?= 60000

# Units in the order they are laid out, each at 8 ports
PNR_UNITS ?= emb_rb_slice emb_voq_buffer emb_egress_buffer emb_crossbar emb_mcast_sched \
             emb_rb_credit emb_ingress_port emb_egress_sched emb_dequeue_seq emb_ctrl \
             emb_match_engine emb_input_drain emb_port_drain emb_stats

PNR_FLOW = TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/pnr/$*/config.mk \
           WORK_HOME=$(@D) PNR_SRC=$(abspath $(PNR_SRC)) PNR_SYN=$(CURDIR)/syn NUM_CORES=$(PNR_CORES)

.PHONY: pnr

pnr: $(PNR_UNITS:%=$(PNR_DIR)/%/done)
	@syn/pnr/results.sh $(PNR_DIR) $(PNR_UNITS)

# Synthesize, stop a unit that is too large for this machine, and run the
# rest of the flow to the final report. A unit that fails or stops leaves no
# done file, so the results step reports it.
$(PNR_DIR)/%/done: syn/pnr/%/config.mk syn/pnr/common.mk syn/pnr/corners.tcl syn/constraints.sdc
	@mkdir -p $(@D)
	@rm -f $@ $(@D)/too_large $(@D)/run.txt

# Record the RTL commit, marked when rtl/ has local changes, and the port count
	@commit=$$(git -C $(PNR_SRC) rev-parse --short=7 HEAD 2>/dev/null || echo unknown); \
	if [ -n "$$(git -C $(PNR_SRC) status --porcelain -- rtl 2>/dev/null)" ]; then \
	  commit="$$commit+local"; \
	fi; \
	ports=$$(sed -nE 's/^export VERILOG_TOP_PARAMS *=.*NUM_PORTS +([0-9]+).*/\1/p' syn/pnr/$*/config.mk); \
	echo "$$commit|$${ports:--}" > $(@D)/run.txt

	@echo "pnr: $* synthesis from $(PNR_SRC), log in $(@D)/flow.log"
	@if ! $(PNR_FLOW) synth > $(@D)/flow.log 2>&1; then \
	  echo "pnr: $* synthesis failed"; exit 0; \
	fi; \
	cells=$$(awk '/ cells$$/ {print $$1; exit}' $(@D)/reports/asap7/$*/base/synth_stat.txt); \
	if [ -z "$$cells" ]; then \
	  echo "pnr: $* has no cell count after synthesis, not laid out"; exit 0; \
	fi; \
	if [ "$$cells" -gt $(PNR_CELL_LIMIT) ]; then \
	  echo "$$cells" > $(@D)/too_large; \
	  echo "pnr: $* has $$cells cells, over $(PNR_CELL_LIMIT), not laid out"; exit 0; \
	fi; \
	echo "pnr: $* has $$cells cells, floorplan to final report"; \
	if $(PNR_FLOW) finish >> $(@D)/flow.log 2>&1; then \
	  touch $@; echo "pnr: $* finished"; \
	else \
	  echo "pnr: $* failed, see $(@D)/flow.log"; \
	fi
