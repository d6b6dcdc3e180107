# Owed copies and held cells of one input at 8 ports

export DESIGN_NAME = emb_input_drain
export DESIGN_NICKNAME = emb_input_drain
export VERILOG_TOP_PARAMS = NUM_PORTS 8

include $(PNR_SYN)/pnr/common.mk

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
