# Review cases of the depthwise check

# Fault-free layers against the model
$(eval $(call top_test,dw_review_meet,SMALL,dw_review_meet,3201))
$(eval $(call top_test,dw_review_tile_meet,SMALL,dw_review_tile_meet,3209))
$(eval $(call top_test,dw_review_edges,SMALL,dw_review_edges,3202))
$(eval $(call top_test,dw_review_int8_bound,SMALL,dw_review_int8_bound,3203))
$(eval $(call top_test,dw_review_sum_overflow,SMALL,dw_review_sum_overflow,3204))
$(eval $(call top_test,dw_review_backpressure,SMALL,dw_review_backpressure,3205))
$(eval $(call top_test,dw_review_narrowed,SMALL,dw_review_narrowed,3206))
$(eval $(call top_test,dw_review_sweep,SMALL,dw_review_sweep,3210))

# Reset in the middle of a checked row
$(eval $(call top_test,dw_review_reset,SMALL,dw_review_reset,3207))

# Check pixels behind the walk
$(eval $(call top_test,dw_review_walk_wait,SMALL,dw_review_walk_wait,3211))

# Held lane pair on one chosen row, and beside a NaN in the same lane
$(eval $(call top_test,dw_review_pair_rows,SMALL_WIN,dw_review_pair_rows,3208))
$(eval $(call top_test,dw_review_dexc_same_lane,SMALL_WIN,dw_review_dexc_same_lane,3212))
COV_LATE += top_dw_review_pair_rows top_dw_review_dexc_same_lane

# Window sums of 256 pixels, which fit only the full-size scratchpad, and the walk of 32 lanes, in make test-full
$(eval $(call top_test,dw_review_int8_bound_full,FULL,dw_review_int8_bound,3203))
$(eval $(call top_test,dw_review_walk_wait_full,FULL,dw_review_walk_wait,3211))
$(eval $(call top_test,dw_review_meet_full,FULL,dw_review_meet,3201))
