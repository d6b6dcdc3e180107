# Matching engine at 8 ports

export DESIGN_NAME = emb_match_engine
export DESIGN_NICKNAME = emb_match_engine
export VERILOG_TOP_PARAMS = NUM_PORTS 8

include $(PNR_SYN)/pnr/common.mk

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
