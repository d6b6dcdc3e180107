# Control block with the error log at 8 ports, default build

export DESIGN_NAME = emb_ctrl
export DESIGN_NICKNAME = emb_ctrl
export VERILOG_TOP_PARAMS = NUM_PORTS 8 MCAST_EN 1 STATS_EN 1 ECC_EN 1

include $(PNR_SYN)/pnr/common.mk

# About 3,600 pins at 8 ports need a die perimeter of over 345 um, so the die
# is sized for its pins, not its cells
export CORE_UTILIZATION = 10
export PLACE_DENSITY = 0.60
