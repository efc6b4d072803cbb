# Job counters, failing lane and scrubber poison at the top level

$(eval $(call top_test,count_jobs,SMALL,count_jobs,39))
$(eval $(call top_test,scrub_poison,SMALL,scrub_poison,40))
