# Crossbar at 4 ports, a reduced size

# At 8 ports every input register misses hold by up to 357 ps at the fast
# corner behind a 490 ps clock tree, and detailed routing passed 24 GB. At 4
# ports hold is met after global routing, and detailed routing had not
# converged when it was stopped after four iterations.

export DESIGN_NAME = emb_crossbar
export DESIGN_NICKNAME = emb_crossbar
export VERILOG_TOP_PARAMS = NUM_PORTS 4

include $(PNR_SYN)/pnr/common.mk

# About 4,450 pins at 4 ports need a die perimeter of about 430 um, so the die
# is sized for its pins, not its cells
export CORE_UTILIZATION = 16
export PLACE_DENSITY = 0.60

# Every input register misses hold by up to 184 ps after clock tree synthesis,
# which takes about nine buffers per register, far past the resizer's default
# limit of a fifth of the instances. Raise the limit to the instance count in
# each repair step through a hook written into the run folder, because the
# flow has no variable for it.
define HOLD_BUFFER_HOOK
if {[info commands flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper {args} {
    flow_repair_timing_helper -max_buffer_percent 100 {*}$$args
  }
}
endef
$(file >$(WORK_HOME)/hold_buffers.tcl,$(HOLD_BUFFER_HOOK))
export PRE_CTS_TCL = $(WORK_HOME)/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(WORK_HOME)/hold_buffers.tcl
