# Formal proofs

FORMAL_BUILD := $(abspath $(BUILD)/formal)
PROOF_JOBS   ?= 4
PROOFS       := secded crc saf_alarm remap3 remap8 rcv_release rcv_release_cover dma_release dma_release_cover dma_ids dma_ids_cover dma_slots dma_slots_cover store_release store_release_cover chk_row chk_lane chk_lane_cover checksum cse_rows cse_rows_cover cse_win_int cse_win_int_cover cse_win_fp cse_win_fp_cover spm_clients spm_scrub

# Start the proofs of several minutes first
PROOFS_LONG  := cse_win_fp cse_win_int checksum spm_scrub spm_clients dma_release
PROOF_ORDER  := $(filter $(PROOFS_LONG),$(PROOFS)) $(filter-out $(PROOFS_LONG),$(PROOFS))

.PHONY: proofs $(addprefix proof-,$(PROOFS))

# Run every proof, then fail unless each one passed
proofs formal:
	@mkdir -p $(FORMAL_BUILD)
	@$(MAKE) --no-print-directory -k -j $(PROOF_JOBS) $(addprefix proof-,$(PROOF_ORDER)) || true
	@python3 scripts/formal_summary.py $(FORMAL_BUILD) $(PROOFS)

$(addprefix proof-,$(PROOFS)): proof-%:
	@mkdir -p $(FORMAL_BUILD)
	@echo "[formal] $*: start"
	@cd formal && TMPDIR=/tmp sby -f -d $(FORMAL_BUILD)/$* $*.sby > $(FORMAL_BUILD)/$*.log 2>&1 || true
	@python3 scripts/formal_summary.py $(FORMAL_BUILD) $*
