# Statistics at 8 ports

export DESIGN_NAME = emb_stats
export DESIGN_NICKNAME = emb_stats
export VERILOG_TOP_PARAMS = NUM_PORTS 8

include $(PNR_SYN)/pnr/common.mk

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
