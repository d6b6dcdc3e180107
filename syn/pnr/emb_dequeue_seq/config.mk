# Dequeue sequencer at 8 ports

export DESIGN_NAME = emb_dequeue_seq
export DESIGN_NICKNAME = emb_dequeue_seq
export VERILOG_TOP_PARAMS = NUM_PORTS 8

include $(PNR_SYN)/pnr/common.mk

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
