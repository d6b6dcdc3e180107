# Settings shared by every unit laid out with the OpenROAD flow

export PLATFORM = asap7

# Sources, read with slang and the RAM wrappers on their macro branch
PNR_RTL_FILES := $(shell grep -v '^[-+]' $(PNR_SRC)/rtl/emb_cioq.f)
export VERILOG_FILES = $(addprefix $(PNR_SRC)/,$(PNR_RTL_FILES))
export VERILOG_INCLUDE_DIRS = $(PNR_SRC)/rtl/lib
export VERILOG_DEFINES = -D EMB_ASAP7_MACROS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Clock and port budgets are the same as for make synth
export SDC_FILE = $(PNR_SYN)/constraints.sdc

# Repair hold to 15 ps beyond zero, because the control block's worst hold
# path, repaired before detailed routing, lost 3.2 ps to the routed
# parasitics at the fast corner
export HOLD_SLACK_MARGIN = 15

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros get a halo, and the fake RAMs have no layout of their own
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Per-corner slack after routing, for syn/pnr/results.sh
export POST_FINAL_REPORT_TCL = $(PNR_SYN)/pnr/corners.tcl
