# Directed cases from random seeds, group f

# Dumped tiles closer together than a dump takes to read out
$(eval $(call top_test,dump_spacing,SMALL,dump_spacing,61))
