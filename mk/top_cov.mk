# Directed cases for functional bins

# Every opcode in every legal format pair and output format, then refused windows
$(eval $(call top_test,cov_formats,SMALL,cov_formats,61))

# Unlocated, located and data exception verdicts in every format, and a write error on a BF16 by E4M3 GEMM
$(eval $(call top_test,cov_verdicts,SMALL,cov_verdicts,62))

# Store beats without an announcement, and an abort that is never answered
$(eval $(call top_test,cov_alarms,SMALL,cov_alarms,63))
