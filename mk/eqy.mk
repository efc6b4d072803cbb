# Equivalence runs

EQY_DIR        := $(BUILD)/eqy
EQY_JOBS       ?= $(JOBS)

# Single-file mld_vpu shell of the commit before the split, at the reduced build's parameters
VPU_SPLIT_GOLD ?= 1e9488f4bf7da277fe19b98a112ea2a8bbe049ff
VPU_SPLIT_DIR  := $(EQY_DIR)/vpu_split
VPU_SPLIT_G    := -G ROWS=8 -G DCOLS=8 -G SPM_KIB=64 -G L=3
VPU_SPLIT_LIB  := $(addprefix $(CURDIR)/,rtl/common/mld_fifo.v rtl/common/mld_ram_sp.v \
                  rtl/common/mld_ram_dp.v rtl/common/mld_fifo_ram.v \
                  rtl/pea/mld_pea_fma.v rtl/chk/mld_chk_cmp.v)
VPU_SPLIT_GATE := $(addprefix $(CURDIR)/,$(sort $(wildcard rtl/vpu/*.v)))
VPU_SPLIT_OLD  := $(CURDIR)/$(VPU_SPLIT_DIR)/gold/mld_vpu.v \
                  $(filter-out $(CURDIR)/rtl/vpu/mld_vpu.v,$(VPU_SPLIT_GATE))

# Keep all names of a net on one net with insbuf off. The buffer chains that eqy inserts follow
# the connection order, which the new instances change, and the partitioner then stops on
# conflicting matches. Memories are mapped to registers named after their words, because the sat
# strategy skips a memory cell and the X propagation of sby rejects it. The registers that moved
# into the new modules are paired by name.
define VPU_SPLIT_EQY
[options]
insbuf off

[gold]
read_slang -I $(CURDIR)/rtl/include --top mld_vpu $(VPU_SPLIT_G) $(VPU_SPLIT_LIB) $(VPU_SPLIT_OLD)
prep -flatten -top mld_vpu
memory_map
opt_clean

[gate]
read_slang -I $(CURDIR)/rtl/include --top mld_vpu $(VPU_SPLIT_G) $(VPU_SPLIT_LIB) $(VPU_SPLIT_GATE)
prep -flatten -top mld_vpu
memory_map
opt_clean

[match *]
gold-match inflight_q u_result.inflight_q
gold-match row_pulse_q u_result.row_pulse_q
gold-match row_slot_q u_result.row_slot_q
gold-match u_src.* u_rd.u_src.\1
gold-match u_res.* u_result.u_res.\1

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
endef
export VPU_SPLIT_EQY

.PHONY: eqy-vpu_split
eqy-vpu_split:
	@rm -rf $(VPU_SPLIT_DIR); mkdir -p $(VPU_SPLIT_DIR)/gold
	@echo "[eqy] vpu_split: gold mld_vpu.v from $(VPU_SPLIT_GOLD)"
	@git show $(VPU_SPLIT_GOLD):rtl/vpu/mld_vpu.v > $(VPU_SPLIT_DIR)/gold/mld_vpu.v
	@printf '%s\n' "$$VPU_SPLIT_EQY" > $(VPU_SPLIT_DIR)/vpu_split.eqy
	@echo "[eqy] vpu_split: proving the flattened shells equivalent, $(EQY_JOBS) jobs"
	@start=$$(date +%s); \
	  cd $(VPU_SPLIT_DIR) && eqy -f -j $(EQY_JOBS) vpu_split.eqy 2>&1 | tee eqy.log | \
	    awk '/Proved equivalence of partition/ { n++; if (n % 1000 == 0) { print "[eqy] vpu_split: " n " partitions proven"; fflush() } }'; \
	  status=$${PIPESTATUS[0]}; \
	  echo "[eqy] vpu_split: eqy finished in $$(( $$(date +%s) - start )) s"; \
	  if [ $$status -eq 0 ] && grep -q "Successfully proved designs equivalent" eqy.log; then \
	    echo "[eqy] vpu_split: proven equivalent, $$(grep -c . vpu_split/partition.list) partitions"; \
	  else \
	    echo "[eqy] vpu_split: not proven, see $(VPU_SPLIT_DIR)/eqy.log"; \
	    grep -E "ERROR|FAIL|Could not prove|timeout" eqy.log | head -20; \
	    exit 1; \
	  fi
