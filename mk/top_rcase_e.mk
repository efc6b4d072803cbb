# Directed cases from random seeds, group e
