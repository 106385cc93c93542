# 1,036 ports on 827 cells. The pin placer takes about 10 pins per um of edge, so the die is
# sized by its ports, not by the utilization.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 35 35
export CORE_AREA = 2 2 33 33
