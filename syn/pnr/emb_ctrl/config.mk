# Control block with the error log at 8 ports, default build

export DESIGN_NAME = emb_ctrl
export DESIGN_NICKNAME = emb_ctrl
export VERILOG_TOP_PARAMS = NUM_PORTS 8 MCAST_EN 1 STATS_EN 1 ECC_EN 1

include $(PNR_SYN)/pnr/common.mk

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
