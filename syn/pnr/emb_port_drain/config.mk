# Drained status of every port at 8 ports

export DESIGN_NAME = emb_port_drain
export DESIGN_NICKNAME = emb_port_drain
export VERILOG_TOP_PARAMS = NUM_PORTS 8

include $(PNR_SYN)/pnr/common.mk

# About 860 pins at 8 ports need a die perimeter of over 83 um, so the die is
# sized for its pins, not its cells
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.60
