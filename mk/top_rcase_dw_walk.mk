# Depthwise row-end checks

# Cost of check rows per output row
$(eval $(call top_test,dw_cost,SMALL,dw_cost,3101))

# Output rows shorter than the lane walk
$(eval $(call top_test,dw_walk_short_int8,SMALL,dw_walk_short_int8,3102))
$(eval $(call top_test,dw_walk_short_bf16,SMALL,dw_walk_short_bf16,3103))

# Window stream faults in the first and the last lane
$(eval $(call top_test,dw_walk_lane_stuck,SMALL_WIN,dw_walk_lane_stuck,3104))
$(eval $(call top_test,dw_walk_lane_flip,SMALL_WIN,dw_walk_lane_flip,3105))
$(eval $(call top_test,dw_walk_lane_pair,SMALL_WIN,dw_walk_lane_pair,3106))

# A faulty last row of short rows
$(eval $(call top_test,dw_walk_short_pair,SMALL_WIN,dw_walk_short_pair,3109))

# Data exception beside a faulty lane
$(eval $(call top_test,dw_walk_dexc_stuck,SMALL_WIN,dw_walk_dexc_stuck,3107))

# FP identity near its threshold
$(eval $(call top_test,dw_walk_fp_threshold,SMALL,dw_walk_fp_threshold,3108))

# The same at the full size, in make test-full
$(eval $(call top_test,dw_cost_full,FULL,dw_cost,3101))
$(eval $(call top_test,dw_walk_short_int8_full,FULL,dw_walk_short_int8,3102))
$(eval $(call top_test,dw_walk_short_bf16_full,FULL,dw_walk_short_bf16,3103))
$(eval $(call top_test,dw_walk_fp_threshold_full,FULL,dw_walk_fp_threshold,3108))

# Window stream faults at the full size, where the last lane is 31
$(eval $(call top_test,dw_walk_lane_stuck_full,FULL_WIN,dw_walk_lane_stuck,3104))
$(eval $(call top_test,dw_walk_lane_flip_full,FULL_WIN,dw_walk_lane_flip,3105))
$(eval $(call top_test,dw_walk_lane_pair_full,FULL_WIN,dw_walk_lane_pair,3106))
$(eval $(call top_test,dw_walk_short_pair_full,FULL_WIN,dw_walk_short_pair,3109))
$(eval $(call top_test,dw_walk_dexc_stuck_full,FULL_WIN,dw_walk_dexc_stuck,3107))

# Run the tests of the window force build after its late build in make coverage
COV_LATE += top_dw_walk_lane_stuck top_dw_walk_lane_flip top_dw_walk_lane_pair top_dw_walk_short_pair \
            top_dw_walk_dexc_stuck
