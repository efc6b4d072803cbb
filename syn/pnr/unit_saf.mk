# Settings of mld_saf

# Keep one free site beside every cell, as for mld_rcv
# Most flops of the monitor have an asynchronous reset, and each such flop takes a tie cell for its unused
# set pin, so the rows are packed with pins that the router reaches on M2 and M3.
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
