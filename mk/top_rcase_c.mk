# Directed cases from random seeds, group c
