# Unit synthesis and timing in ASAP7, outside the regression

SYN_PERIOD ?= 2500

# Time one narrow and one wide PE, the array's only multicycle datapath
.PHONY: syn-units syn-unit
syn-units:
	@syn/syn_unit.sh mld_pe_narrow syn/pe_narrow.f $(SYN_PERIOD)
	@syn/syn_unit.sh mld_pe_wide syn/pe_wide.f $(SYN_PERIOD)
	@cat $(BUILD)/syn/mld_pe_narrow/summary.txt $(BUILD)/syn/mld_pe_wide/summary.txt

# Time any other unit: make syn-unit SYN_TOP=<module> SYN_FILES=<file list> [SYN_PARAMS="ROWS=8 DCOLS=8"]
# Add SYN_SDC=syn/pnr/constraint.sdc to give the ports the block budgets
syn-unit:
	@test -n "$(SYN_TOP)" -a -n "$(SYN_FILES)" || { echo "[syn] set SYN_TOP and SYN_FILES"; exit 1; }
	@SYN_SDC=$(SYN_SDC) syn/syn_unit.sh $(SYN_TOP) $(SYN_FILES) $(SYN_PERIOD) $(SYN_PARAMS)

# Area of the data columns and of the checking logic, from the block results of make synth-<block>
.PHONY: synth-area
synth-area:
	@python3 syn/synth/summarize.py --area

# Time a unit as a whole from the netlists of its blocks, so that paths across black boxes are timed too
.PHONY: synth-time-vpu synth-time-chk synth-time-cse
synth-time-vpu synth-time-chk synth-time-cse: synth-time-%:
	@syn/synth/time_unit.sh $*

# Time mld_top whole from its reduced unit netlists, so that every path between units and the reset tree are timed
.PHONY: synth-time-top
synth-time-top:
	@syn/synth/time_top.sh
