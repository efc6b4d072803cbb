# Settings of mld_rcv

# Keep one free site beside every cell
# The first detailed-route pass left 4,706 violations, nearly all on M2 and M3 beside the pins of packed flops
# (eolKeepOut, short, end of line), while global routing had no overflow. The padding leaves the router room
# to reach each pin, and the lower utilization pays for it.
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
