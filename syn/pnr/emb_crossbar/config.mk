# Crossbar at 8 ports

export DESIGN_NAME = emb_crossbar
export DESIGN_NICKNAME = emb_crossbar
export VERILOG_TOP_PARAMS = NUM_PORTS 8

include $(PNR_SYN)/pnr/common.mk

# About 8,900 pins at 8 ports (two planes of 294-bit beats in and 262-bit beats
# out per port) need a die perimeter of about 860 um, so the die is sized for
# its pins, not its cells
export CORE_UTILIZATION = 8
export PLACE_DENSITY = 0.60
