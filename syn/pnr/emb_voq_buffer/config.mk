# Input buffer at 8 ports with its RAM macros at 1,024 cells

export DESIGN_NAME = emb_voq_buffer
export DESIGN_NICKNAME = emb_voq_buffer
export VERILOG_TOP_PARAMS = NUM_PORTS 8

include $(PNR_SYN)/pnr/common.mk

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.60

# Cell banks and queue memories
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# Let the legalizer move a buffer that repair placed in a blocked channel between
# macros out of the band of macros, which is about 170 um tall (displacement in um)
export DETAIL_PLACEMENT_ARGS = -max_displacement {20 200}

# Keep 10 um channels between macros and block only 1 um of each, so that the
# buffers repair and the clock tree put between them find legal sites. The core is
# sized for the macros with their halos.
export MACRO_PLACE_HALO = 5 5
export MACRO_BLOCKAGE_HALO = 1
