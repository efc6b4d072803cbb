# Directed cases from random seeds, group d
