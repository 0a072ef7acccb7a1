# ============================================================================
# test.mk : pbd_track unit tests
# ============================================================================

TRACK_GEN := $(PBD_ROOT)/dv/unit/track/gen_track.py $(PBD_ROOT)/dv/unit/track/burst_model.py \
             $(PBD_ROOT)/dv/gen/pbd_pilots_off_points.py
TRACK_F   := $(PBD_ROOT)/dv/unit/track/track.f
CHAIN_F   := $(PBD_ROOT)/dv/unit/track/track_demap.f

$(BUILD)/gen_track/%.txt: $(TRACK_GEN)
	@mkdir -p $(BUILD)/gen_track
	@$(PYTHON) $< $* $@ --seed 11

run-track_esn0: $(BUILD)/gen_track/esn0.txt
run-track_esn0_pilots: $(BUILD)/gen_track/esn0_pilots.txt
run-track_mods: $(BUILD)/gen_track/mods.txt
run-track_pilots: $(BUILD)/gen_track/pilots.txt
run-track_uw: $(BUILD)/gen_track/uw.txt
run-track_drop_bp: $(BUILD)/gen_track/drop.txt
run-track_overlap: $(BUILD)/gen_track/overlap.txt
run-track_overlap_bp: $(BUILD)/gen_track/overlap.txt
run-track_mods_bp: $(BUILD)/gen_track/mods.txt
run-track_rate: $(BUILD)/gen_track/rate.txt
run-track_rate_pilots: $(BUILD)/gen_track/rate_pilots.txt
run-track_apsk: $(BUILD)/gen_track/apsk.txt
run-track_apsk_dd: $(BUILD)/gen_track/apsk_dd.txt
run-track_demap_chain: $(BUILD)/gen_track/chain.txt
run-track_flush: $(BUILD)/gen_track/flush.txt
run-track_flush_bp: $(BUILD)/gen_track/flush.txt
run-track_pullin: $(BUILD)/gen_track/pullin.txt
run-track_pullin_long: $(BUILD)/gen_track/pullin_long.txt

$(eval $(call vl_build,track_sim,tb_track,$(TRACK_F)))
$(eval $(call vl_run,track_esn0,track_sim,+stim=$(BUILD)/gen_track/esn0.txt +bias=1))
$(eval $(call vl_run,track_esn0_pilots,track_sim,+stim=$(BUILD)/gen_track/esn0_pilots.txt +bias=1))
$(eval $(call vl_run,track_mods,track_sim,+stim=$(BUILD)/gen_track/mods.txt))
$(eval $(call vl_run,track_pilots,track_sim,+stim=$(BUILD)/gen_track/pilots.txt +budget=4.0))
$(eval $(call vl_run,track_uw,track_sim,+stim=$(BUILD)/gen_track/uw.txt))
$(eval $(call vl_run,track_drop_bp,track_sim,+stim=$(BUILD)/gen_track/drop.txt +bp=1))
$(eval $(call vl_run,track_overlap,track_sim,+stim=$(BUILD)/gen_track/overlap.txt))
$(eval $(call vl_run,track_overlap_bp,track_sim,+stim=$(BUILD)/gen_track/overlap.txt +bp=1))
$(eval $(call vl_run,track_mods_bp,track_sim,+stim=$(BUILD)/gen_track/mods.txt +bp=1))
$(eval $(call vl_run,track_rate,track_sim,+stim=$(BUILD)/gen_track/rate.txt +budget=4.0))
$(eval $(call vl_run,track_rate_pilots,track_sim,+stim=$(BUILD)/gen_track/rate_pilots.txt +budget=4.0))
$(eval $(call vl_run,track_apsk,track_sim,+stim=$(BUILD)/gen_track/apsk.txt))
$(eval $(call vl_run,track_apsk_dd,track_sim,+stim=$(BUILD)/gen_track/apsk_dd.txt))
$(eval $(call vl_run,track_flush,track_sim,+stim=$(BUILD)/gen_track/flush.txt))
$(eval $(call vl_run,track_flush_bp,track_sim,+stim=$(BUILD)/gen_track/flush.txt +bp=1))
$(eval $(call vl_run,track_pullin,track_sim,+stim=$(BUILD)/gen_track/pullin.txt))
$(eval $(call vl_run,track_pullin_long,track_sim,+stim=$(BUILD)/gen_track/pullin_long.txt))
$(eval $(call vl_test,track_demap_chain,tb_track_demap,$(CHAIN_F),+stim=$(BUILD)/gen_track/chain.txt))

# Context output held past a drop, and a slot with every symbol zero
TRACK_CTX_F := $(PBD_ROOT)/dv/unit/track/track_ctx.f

run-track_ctx_hold: $(BUILD)/gen_track/drop.txt
run-track_mute: $(BUILD)/gen_track/drop.txt

$(eval $(call vl_build,track_ctx_sim,tb_track_ctx,$(TRACK_CTX_F)))
$(eval $(call vl_run,track_ctx_hold,track_ctx_sim,+stim=$(BUILD)/gen_track/drop.txt +hold_ctx=1 +drop_at=80))
$(eval $(call vl_run,track_mute,track_ctx_sim,+stim=$(BUILD)/gen_track/drop.txt +mute=4))

# A flush with pbd_demap held from the flush start until after the flush end
run-track_flush_held: $(BUILD)/gen_track/flush.txt
run-track_held_bp: $(BUILD)/gen_track/flush.txt
$(eval $(call vl_run,track_flush_held,track_sim,+stim=$(BUILD)/gen_track/flush.txt +hold=1))
$(eval $(call vl_run,track_held_bp,track_sim,+stim=$(BUILD)/gen_track/flush.txt +hold=1 +bp=1))
