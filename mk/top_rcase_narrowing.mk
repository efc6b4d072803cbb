# Stuck-at-0 column on a narrowed map

# Stuck-at-0 column whose witness passes on a narrowed map, with tiles in flight
$(eval $(call top_test,rand_stuck_witness_zero,SMALL,rand_stuck_witness_zero,2070))
