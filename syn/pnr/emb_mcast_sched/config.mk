# Multicast scheduler at 8 ports

export DESIGN_NAME = emb_mcast_sched
export DESIGN_NICKNAME = emb_mcast_sched
export VERILOG_TOP_PARAMS = NUM_PORTS 8

include $(PNR_SYN)/pnr/common.mk

# About 4,520 pins at 8 ports need a die perimeter of over 440 um, so the die
# is sized for its pins, not its cells
export CORE_UTILIZATION = 10
export PLACE_DENSITY = 0.60
