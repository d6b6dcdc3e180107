# Statistics at 4 ports, a reduced size

export DESIGN_NAME = emb_stats
export DESIGN_NICKNAME = emb_stats

# At 8 ports the unit is over PNR_CELL_LIMIT, so it is laid out at the largest
# port count under it. Its detailed routing peaked at 10 GB at 3 ports.
export VERILOG_TOP_PARAMS = NUM_PORTS 4

include $(PNR_SYN)/pnr/common.mk

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
