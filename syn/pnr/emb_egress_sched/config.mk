# Egress scheduler and transmit

export DESIGN_NAME = emb_egress_sched
export DESIGN_NICKNAME = emb_egress_sched

include $(PNR_SYN)/pnr/common.mk

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
