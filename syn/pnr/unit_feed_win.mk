# Settings of an operand stream block of mld_feed

# Derate the routing layers less, so that global routing fits beside the queue macros
# A block routes up to M5 and the macros block M1 to M4, so only M5 crosses them, and at the default
# derate of 0.5 global routing left 4 to 558 overflows at 30% and 40% utilization.
export ROUTING_LAYER_ADJUSTMENT = 0.10
