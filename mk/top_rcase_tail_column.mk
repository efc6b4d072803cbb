# Stuck columns past a tail stripe

# Stuck bit 5 in a column past the valid columns of a GEMM's tail stripe
$(eval $(call top_test,rand_stuck_tail_column,SMALL,rand_stuck_tail_column,97))
$(eval $(call top_test,rand_stuck_tail_column_full,FULL,rand_stuck_tail_column,1703))
$(eval $(call top_test,rand_stuck_tail_column_replay_full,FULL,rand_stuck_tail_column_replay,1703))
