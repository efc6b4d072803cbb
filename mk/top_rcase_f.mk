# Directed cases from random seeds, group f
