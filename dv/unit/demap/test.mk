# ============================================================================
# test.mk : pbd_demap unit tests
# ============================================================================

DEMAP_GEN := $(PBD_ROOT)/dv/unit/demap/gen_demap.py $(PBD_ROOT)/dv/unit/track/burst_model.py
DEMAP_F   := $(PBD_ROOT)/dv/unit/demap/demap.f

$(BUILD)/gen_demap/llr.txt: $(DEMAP_GEN)
	@mkdir -p $(BUILD)/gen_demap
	@$(PYTHON) $< $@ --seed 5

run-demap_llr: $(BUILD)/gen_demap/llr.txt
run-demap_llr_bp: $(BUILD)/gen_demap/llr.txt

$(BUILD)/gen_demap/flush.txt: $(DEMAP_GEN)
	@mkdir -p $(BUILD)/gen_demap
	@$(PYTHON) $< $@ --seed 6 --scenario flush

run-demap_flush: $(BUILD)/gen_demap/flush.txt
run-demap_flush_bp: $(BUILD)/gen_demap/flush.txt

$(eval $(call vl_build,demap_sim,tb_demap,$(DEMAP_F)))
$(eval $(call vl_run,demap_llr,demap_sim,+stim=$(BUILD)/gen_demap/llr.txt))
$(eval $(call vl_run,demap_llr_bp,demap_sim,+stim=$(BUILD)/gen_demap/llr.txt +bp=1))
$(eval $(call vl_run,demap_flush,demap_sim,+stim=$(BUILD)/gen_demap/flush.txt))
$(eval $(call vl_run,demap_flush_bp,demap_sim,+stim=$(BUILD)/gen_demap/flush.txt +bp=1))

# A flush with pbd_rrec held from the flush start until after the flush end
run-demap_flush_held: $(BUILD)/gen_demap/flush.txt
$(eval $(call vl_run,demap_flush_held,demap_sim,+stim=$(BUILD)/gen_demap/flush.txt +hold=1))
