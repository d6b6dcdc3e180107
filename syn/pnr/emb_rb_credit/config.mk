# Egress credit unit at 8 ports

export DESIGN_NAME = emb_rb_credit
export DESIGN_NICKNAME = emb_rb_credit
export VERILOG_TOP_PARAMS = NUM_PORTS 8

include $(PNR_SYN)/pnr/common.mk

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
