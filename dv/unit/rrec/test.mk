# ============================================================================
# test.mk : rate recovery and LLR store unit tests
# ============================================================================

RREC_DIR  := $(PBD_ROOT)/dv/unit/rrec
RREC_LIST := $(RREC_DIR)/tb_rrec.f
RREC_DATA := $(BUILD)/rrec_data/seed$(SEED)
RREC_GEN  := $(RREC_DIR)/gen_rrec.py

# Stimulus and expected buffers for one case: $(call rrec_case,case)
define rrec_case
$(RREC_DATA)/$(1)/slots.txt: $(RREC_GEN)
	@mkdir -p $(RREC_DATA)/$(1)
	@$(PYTHON) $(RREC_GEN) --case $(1) --out $(RREC_DATA)/$(1) --seed $(SEED)
endef

$(foreach case,offsets cursor mix flush rate owner blocks split queue,$(eval $(call rrec_case,$(case))))

$(eval $(call vl_build,rrec_sim,tb_rrec,$(RREC_LIST)))
$(eval $(call vl_run,rrec_offsets,rrec_sim,+data=$(RREC_DATA)/offsets))
$(eval $(call vl_run,rrec_offsets_gaps,rrec_sim,+data=$(RREC_DATA)/offsets +src_gap=40 +pop_delay=300 +release_delay=500))
$(eval $(call vl_run,rrec_cursor,rrec_sim,+data=$(RREC_DATA)/cursor))
$(eval $(call vl_run,rrec_cursor_spaced,rrec_sim,+data=$(RREC_DATA)/cursor +beat_period=4))
$(eval $(call vl_run,rrec_cursor_gaps,rrec_sim,+data=$(RREC_DATA)/cursor +src_gap=30))
$(eval $(call vl_run,rrec_mix,rrec_sim,+data=$(RREC_DATA)/mix +src_gap=25 +pop_delay=2000 +release_delay=3000 +ecc_slot=2 \
  +abort=drop +abort_slot=18 +split=fill))
$(eval $(call vl_run,rrec_flush,rrec_sim,+data=$(RREC_DATA)/flush +flush_busy +flush_slot=9 +flush_beat=200 +pop_delay=200 +release_delay=4000))
$(eval $(call vl_run,rrec_rate,rrec_sim,+data=$(RREC_DATA)/rate +rate_check))
$(eval $(call vl_run,rrec_reset,rrec_sim,+data=$(RREC_DATA)/offsets +pop_delay=300 +release_delay=800 +reset_slot=6 +reset_beat=100))
$(eval $(call vl_run,rrec_collide,rrec_sim,+data=$(RREC_DATA)/offsets +collide))
$(eval $(call vl_run,rrec_blocks,rrec_sim,+data=$(RREC_DATA)/blocks))
$(eval $(call vl_run,rrec_blocks_wait,rrec_sim,+data=$(RREC_DATA)/blocks +src_gap=20 +pop_delay=400 +hold=2500 +max_cycles=1500000))

# A flush that starts in the cycle in which a block job is offered with its
# buffer, so the store takes the job in the first flush cycle
$(eval $(call vl_run,rrec_flush_push,rrec_sim,+data=$(RREC_DATA)/offsets +push_flush_slot=3))

# A flush or a drop of one slot in each split state of its blocks: block 0
# decoding with block 1 filling (fill), block 0 queued behind the previous
# slot with rate recovery waiting for a buffer (queued), block 0 decoding
# with block 1 queued and rate recovery waiting for a buffer for block 2
# (wait), block 0 decoding with the writes of block 1 draining (close), and,
# for a flush only, block 0 decoding with the last block and the slot end
# queued (ended)
RREC_SPLIT := +data=$(RREC_DATA)/split +hold=3000 +max_cycles=600000
$(eval $(call vl_run,rrec_split_flush_fill,rrec_sim,$(RREC_SPLIT) +abort=flush +abort_slot=1 +split=fill))
$(eval $(call vl_run,rrec_split_flush_queued,rrec_sim,$(RREC_SPLIT) +abort=flush +abort_slot=1 +split=queued))
$(eval $(call vl_run,rrec_split_flush_wait,rrec_sim,$(RREC_SPLIT) +abort=flush +abort_slot=1 +split=wait))
$(eval $(call vl_run,rrec_split_flush_ended,rrec_sim,$(RREC_SPLIT) +abort=flush +abort_slot=2 +split=ended))
$(eval $(call vl_run,rrec_split_drop_fill,rrec_sim,$(RREC_SPLIT) +abort=drop +abort_slot=1 +split=fill))
$(eval $(call vl_run,rrec_split_drop_queued,rrec_sim,$(RREC_SPLIT) +abort=drop +abort_slot=1 +split=queued))
$(eval $(call vl_run,rrec_split_drop_wait,rrec_sim,$(RREC_SPLIT) +abort=drop +abort_slot=1 +split=wait))
$(eval $(call vl_run,rrec_split_flush_close,rrec_sim,$(RREC_SPLIT) +abort=flush +abort_slot=1 +split=close))
$(eval $(call vl_run,rrec_split_drop_close,rrec_sim,$(RREC_SPLIT) +abort=drop +abort_slot=1 +split=close))
$(eval $(call vl_run,rrec_split_reset,rrec_sim,$(RREC_SPLIT) +reset_slot=1 +reset_beat=1100))

# The same with a full decoder queue and the first block waiting to be pushed
RREC_QUEUE := +data=$(RREC_DATA)/queue +hold=3000 +max_cycles=300000
$(eval $(call vl_run,rrec_split_flush_blocked,rrec_sim,$(RREC_QUEUE) +abort=flush +abort_slot=4 +split=blocked))
$(eval $(call vl_run,rrec_split_drop_blocked,rrec_sim,$(RREC_QUEUE) +abort=drop +abort_slot=4 +split=blocked))

run-rrec_offsets run-rrec_offsets_gaps run-rrec_reset run-rrec_collide run-rrec_flush_push: \
  $(RREC_DATA)/offsets/slots.txt
run-rrec_cursor run-rrec_cursor_spaced run-rrec_cursor_gaps: $(RREC_DATA)/cursor/slots.txt
run-rrec_mix: $(RREC_DATA)/mix/slots.txt
run-rrec_flush: $(RREC_DATA)/flush/slots.txt
run-rrec_rate: $(RREC_DATA)/rate/slots.txt
run-rrec_blocks run-rrec_blocks_wait: $(RREC_DATA)/blocks/slots.txt
$(addprefix run-rrec_split_,flush_fill flush_queued flush_wait flush_ended flush_close drop_fill drop_queued drop_wait drop_close reset): \
  $(RREC_DATA)/split/slots.txt
run-rrec_split_flush_blocked run-rrec_split_drop_blocked: $(RREC_DATA)/queue/slots.txt

# The ownership probe makes the store's ownership assertions fire on purpose.
# It runs the rrec_rate binary and passes only if exactly the expected
# assertions fire and the testbench still passes.
TESTS += rrec_owner
.PHONY: run-rrec_owner
run-rrec_owner: build-rrec_sim $(RREC_DATA)/owner/slots.txt
	@mkdir -p $(BUILD)/rrec_owner
	@cd $(BUILD)/rrec_owner && $(BUILD)/rrec_sim/sim $(SIM_ARGS) +verilator+error+limit+10 \
	  +data=$(RREC_DATA)/owner +owner_test > probe.log 2>&1; echo $$? > rc
	@$(RREC_DIR)/owner_check.sh $(BUILD)/rrec_owner ldpc_access_owned ldpc_release_stray
	@$(PBD_ROOT)/dv/scripts/result.sh $(BUILD)/rrec_owner rrec_owner
