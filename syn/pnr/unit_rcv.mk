# Settings of mld_rcv

# Keep one free site beside every cell
# The first detailed-route pass of the packed rows left 4,706 violations, nearly all on M2 and M3 beside flop
# pins, with no global-route overflow. Padding at 30% utilization lowered that pass to 3,942.
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
