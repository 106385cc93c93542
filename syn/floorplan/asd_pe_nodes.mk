# 4 fakeregfile_64x64 (8.36 x 28 um), two in each column with their pins facing the rows between
# the columns, which are 19 by 58 um. The flow's own placement put the tiles in one row with their
# clock pins in 4 um gaps filled by the halos, so detailed placement moved the clock buffers of
# the tiles about 25 um away and the tiles were clocked up to 84 ps after the flops.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 44 62
export CORE_AREA = 2 2 42 60
include $(SYN_DIR)/floorplan/macro_ring.mk
export FLOORPLAN_ROW_DEPTH = 1
export FLOORPLAN_TALL_FIRST = 1
