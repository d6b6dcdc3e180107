# Crossbar at 8 ports

export DESIGN_NAME = emb_crossbar
export DESIGN_NICKNAME = emb_crossbar
export VERILOG_TOP_PARAMS = NUM_PORTS 8

include $(PNR_SYN)/pnr/common.mk

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
