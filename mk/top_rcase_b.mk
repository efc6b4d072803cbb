# Directed cases from random seeds, group b
