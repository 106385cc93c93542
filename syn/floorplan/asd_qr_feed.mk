# 4,394 ports on 13,402 cells. The pin placer takes about 10 pins per um of edge, so the die is
# sized by its ports, not by the utilization.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 130 130
export CORE_AREA = 2 2 128 128
