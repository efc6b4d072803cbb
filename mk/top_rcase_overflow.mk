# Accumulator overflow beside a committed column

# Accumulator overflow in a BF16 GEMM after a committed column
$(eval $(call top_test,rand_overflow_committed_column,SMALL,rand_overflow_committed_column,1729))
$(eval $(call top_test,rand_overflow_committed_column_full,FULL,rand_overflow_committed_column,1729))
$(eval $(call top_test,rand_overflow_committed_replay_full,FULL,rand_overflow_committed_replay,1729))
$(eval $(call top_test,rand_overflow_replay_full,FULL,rand_overflow_replay,1729))
