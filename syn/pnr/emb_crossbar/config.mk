# Crossbar at 4 ports, a reduced size

# At 8 ports detailed routing does not fit in the machine's memory: its first
# iteration reached 15.6 GB at a tenth of the die with two threads and 13.0 GB
# with one, still rising.

export DESIGN_NAME = emb_crossbar
export DESIGN_NICKNAME = emb_crossbar
export VERILOG_TOP_PARAMS = NUM_PORTS 4

include $(PNR_SYN)/pnr/common.mk

# About 4,450 pins at 4 ports need a die perimeter of about 430 um, so the die
# is sized for its pins, not its cells
export CORE_UTILIZATION = 16
export PLACE_DENSITY = 0.60
