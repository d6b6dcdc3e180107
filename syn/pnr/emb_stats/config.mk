# Statistics at 3 ports, a reduced size

export DESIGN_NAME = emb_stats
export DESIGN_NICKNAME = emb_stats

# At 8 ports the unit is over PNR_CELL_LIMIT. At 3 ports its detailed routing
# peaks at 10 GB, and 4 ports (45,324 cells) would need about 13 GB.
export VERILOG_TOP_PARAMS = NUM_PORTS 3

include $(PNR_SYN)/pnr/common.mk

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
