# Directed cases from random seeds, group a
