# Full-size synthesis and unit layout in ASAP7, outside the regression

SYNTH_BLOCKS ?= $(shell awk '!/^\#/ && NF {print $$1}' syn/synth/blocks.txt)
PNR_UNITS    ?= $(shell awk '!/^\#/ && NF {print $$1}' syn/pnr/units.txt)

.PHONY: synth synth-snapshot pnr pnr-summary gate-level
.PHONY: $(addprefix synth-,$(SYNTH_BLOCKS)) $(addprefix pnr-,$(PNR_UNITS))

# Synthesize every block from one commit, then tabulate and fail on any missing block
synth:
	@rm -rf $(BUILD)/synth/src-*
	@failed=""; \
	for b in $(SYNTH_BLOCKS); do syn/synth/synth_block.sh $$b || failed="$$failed $$b"; done; \
	python3 syn/synth/summarize.py; \
	if [ -n "$$failed" ]; then echo "[synth] failed:$$failed"; exit 1; fi

$(addprefix synth-,$(SYNTH_BLOCKS)): synth-%:
	@syn/synth/synth_block.sh $*

# Lay out units one after another (make -j 2 pnr runs two at a time)
pnr: $(addprefix pnr-,$(PNR_UNITS))
	@python3 syn/pnr/summarize.py $(PNR_UNITS)

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@rm -rf $(BUILD)/pnr/$*
	@syn/pnr/run_unit.sh $*

# Time hold after clock tree synthesis with the port delays from a register clock pin and from the clock edge
.PHONY: $(addprefix pnr-hold-,$(PNR_UNITS))
$(addprefix pnr-hold-,$(PNR_UNITS)): pnr-hold-%:
	@syn/pnr/hold_compare.sh $*

# Write the abstract of a routed unit that a shell places, without routing it again
.PHONY: $(addprefix pnr-abstract-,$(PNR_UNITS))
$(addprefix pnr-abstract-,$(PNR_UNITS)): pnr-abstract-%:
	@syn/pnr/run_unit.sh $* abstract

# Check that the power grid of a shell reaches every block, after the floorplan of the shell
.PHONY: $(addprefix pnr-power-,$(PNR_UNITS))
$(addprefix pnr-power-,$(PNR_UNITS)): pnr-power-%:
	@MLD_PDN_DB=$(BUILD)/pnr/$*/results/asap7/$*/base/2_4_floorplan_pdn.odb \
	  openroad -exit -no_init -threads 1 syn/pnr/block_power.tcl 2>&1 | grep '^mld:'; exit $${PIPESTATUS[0]}

# Count the cells of a unit, flat and by module
.PHONY: $(addprefix pnr-cells-,$(PNR_UNITS))
$(addprefix pnr-cells-,$(PNR_UNITS)): pnr-cells-%:
	@syn/pnr/unit_cells.sh $*

pnr-summary:
	@python3 syn/pnr/summarize.py $(PNR_UNITS)

# Start the synthesized safety monitor from X and check its outputs after reset
gate-level:
	@test -f $(BUILD)/synth/saf/mld_saf.v || syn/synth/synth_block.sh saf
	@syn/synth/gate_level.sh
