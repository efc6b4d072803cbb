# Dump spacing and witness runs on committed columns

# Dumped tiles closer together than a dump takes to read out
$(eval $(call top_test,dump_spacing,SMALL,dump_spacing,61))

# Own-map witness run for logical column DCOLS-1, whose exclusion would narrow the map
$(eval $(call top_test,witness_past_ncols,SMALL,witness_past_ncols,62))

# Passing tile computed on a column committed while it ran
$(eval $(call top_test,rand_pass_on_committed_column,SMALL,rand_pass_on_committed_column,3001))
