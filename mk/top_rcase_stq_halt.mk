# Store beat count across a halted tag

# SLVERR on the first output burst of an INT8 job, with an FP8 job on the other tag behind it
$(eval $(call top_test,stq_halt_wr_first,SMALL,stq_halt_wr_first,4101))

# Write errors on later output bursts of the same pair
$(eval $(call top_test,stq_halt_wr_later,SMALL,stq_halt_wr_later,4102))

# Read errors on the operands of a job while the job ahead of it stores
$(eval $(call top_test,stq_halt_rd,SMALL,stq_halt_rd,4103))

# Watchdog expiry of the first job at points across its stores
$(eval $(call top_test,stq_halt_wdog,SMALL,stq_halt_wdog,4104))

# Read errors on a later M-tile while earlier output tiles of the same job are still queued
$(eval $(call top_test,stq_halt_rd_open,SMALL,stq_halt_rd_open,4105))
