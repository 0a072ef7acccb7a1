# ============================================================================
# test.mk : top-level tests
# ============================================================================

TOP_GEN  := $(PBD_ROOT)/dv/gen/pbd_gen.py
TOP_LIST := $(PBD_ROOT)/dv/top/pbd_tb_top.f

# $(call top_test,test,scenario,plusargs)
define top_test
.PHONY: gen-top_$(1)
gen-top_$(1):
	@mkdir -p $(BUILD)/gen/$(1)
	@$(call timed,$(BUILD)/gen/$(1)/gen.time) $(PYTHON) $(TOP_GEN) $(2) --seed $(SEED) --out $(BUILD)/gen/$(1) --check-py3gpp
run-top_$(1): gen-top_$(1)
$(eval $(call vl_run,top_$(1),top_sim,+test=$(1) +gen=$(BUILD)/gen/$(1) $(3)))
endef

# Segmentation of the generator against hand-worked values, and an
# ideal-channel round trip of multi-block payloads
TESTS += gen_check
.PHONY: run-gen_check
run-gen_check:
	@mkdir -p $(BUILD)/gen_check
	@cd $(BUILD)/gen_check && $(call timed,run.time) $(PYTHON) $(PBD_ROOT)/dv/gen/pbd_gen_check.py > run.log 2>&1; \
	  echo $$? > rc
	@$(PBD_ROOT)/dv/scripts/result.sh $(BUILD)/gen_check gen_check

# One binary serves every top-level test. It holds two instances, and the
# dual-instance tests start the second with +instances=2 (binary top_dual).
$(eval $(call vl_build,top_sim,pbd_tb_top,$(TOP_LIST)))
BINARY_top_dual      := top_sim
BINARY_ARGS_top_dual := +instances=2

$(eval $(call top_test,e2e_qpsk,e2e_qpsk,+max_cycles=1500000))
$(eval $(call top_test,reset,reset,+max_cycles=600000))
$(eval $(call top_test,regs,regs,+max_cycles=100000))
$(eval $(call top_test,commit,commit,+max_cycles=800000))
$(eval $(call top_test,reject,reject,+max_cycles=600000))
$(eval $(call top_test,muted,muted,+max_cycles=300000))

# front-end and flush corner cases
$(eval $(call top_test,b2b_long,b2b_long,+max_cycles=450000))
$(eval $(call top_test,wrap,wrap,+max_cycles=200000))
$(eval $(call top_test,overflow,overflow,+max_cycles=450000 +hold_drops=0))
$(eval $(call top_test,overflow_early,overflow,+max_cycles=450000 +hold_drops=1))
$(eval $(call top_test,overflow_mid,overflow,+max_cycles=450000 +hold_drops=3))
$(eval $(call top_test,flush,flush,+max_cycles=500000))
$(eval $(call top_test,gap,gap,+max_cycles=200000))
$(eval $(call top_test,skip,skip,+max_cycles=350000))
$(eval $(call top_test,idle_overlap,idle_overlap,+max_cycles=200000))

# measurement accuracy, symbol-rate and carrier offsets, timing window edges,
# phase across long bursts without pilots
$(eval $(call top_test,drift,drift,+max_cycles=600000))
$(eval $(call top_test,window,window,+max_cycles=300000))
$(eval $(call top_test,corner_offset,corner_offset,+max_cycles=600000))
$(eval $(call top_test,phase,phase,+max_cycles=1100000))
# error paths, watchdogs, interrupts and mixed traffic
$(eval $(call top_test,ecc,ecc,+max_cycles=450000))
$(eval $(call top_test,wdog,wdog,+max_cycles=450000))
$(eval $(call top_test,wdog_slow,wdog_slow,+max_cycles=1700000))
$(eval $(call top_test,wdog_decode,wdog_decode,+max_cycles=400000))
$(eval $(call top_test,wdog_detect,wdog_detect,+max_cycles=700000))
$(eval $(call top_test,contention,contention,+max_cycles=200000))
$(eval $(call top_test,irq,irq,+max_cycles=150000))
$(eval $(call top_test,mixed,mixed,+max_cycles=600000))
$(eval $(call top_test,rolloff,rolloff,+max_cycles=300000))
$(eval $(call top_test,flush_random,flush_random,+max_cycles=300000))
$(eval $(call top_test,scrub,scrub,+max_cycles=200000))
$(eval $(call top_test,ecc_ldpc,ecc,+max_cycles=450000))
$(eval $(call top_test,scrub_meet,flush_random,+max_cycles=300000))

# flushes behind a held report ring, by register write and by watchdog
$(eval $(call top_test,flush_held,flush_held,+max_cycles=700000))
$(eval $(call top_test,flush_held_wdog,flush_held_wdog,+max_cycles=700000))

# entries one symbol either side of the rate cap, and decodes at the cap
$(eval $(call top_test,rate_cap,rate_cap,+max_cycles=300000))
$(eval $(call top_test,rate_cap_decode,rate_cap_decode,+max_cycles=200000))

# lifting sizes, pilot layouts, rate-recovery cursor offsets and a fetch error
$(eval $(call top_test,cover,cover,+max_cycles=900000))

# idle status, simultaneous ECC errors, pbd_out budget, short P = 128 bursts, pilots off
$(eval $(call top_test,idle_poll,idle_poll,+max_cycles=300000))
$(eval $(call top_test,ecc_multi,ecc_multi,+max_cycles=150000))
$(eval $(call top_test,out_budget,out_budget,+max_cycles=350000))
$(eval $(call top_test,b2b_p128,b2b_p128,+max_cycles=480000))
$(eval $(call top_test,pilots_off,pilots_off,+max_cycles=450000))

# freq, timing and drift bounds from 25 to 33 dB at roll-offs 0.05 and 0.1,
# freq where the postamble refinement is required at P = 96,
# every bound of every report from 12 to 33 dB at all four roll-offs, and
# early stop after one iteration
$(eval $(call top_test,freq_gate,freq_gate,+max_cycles=450000))
$(eval $(call top_test,freq_p96,freq_p96,+max_cycles=800000 +plan_seed=$(SEED)))
$(eval $(call top_test,timing_bounds,timing_bounds,+max_cycles=400000))
$(eval $(call top_test,bounds_sweep,bounds_sweep,+max_cycles=2200000))
$(eval $(call top_test,early_stop,early_stop,+max_cycles=250000))

# Multi-code-block bursts: block counts 2 to 9, a failing block, flush, drop
# and reset with a burst's blocks split, overload and throughput
$(eval $(call top_test,mcb_basic,mcb_basic,+max_cycles=1900000))
$(eval $(call top_test,mcb_high_esn0,mcb_high_esn0,+max_cycles=300000))
$(eval $(call top_test,mcb_fail,mcb_fail,+max_cycles=700000))
$(eval $(call top_test,mcb_flush,mcb_flush,+max_cycles=1300000))
$(eval $(call top_test,mcb_overload,mcb_overload,+max_cycles=2800000))
$(eval $(call top_test,mcb_drop,mcb_overload,+max_cycles=600000))
$(eval $(call top_test,mcb_throughput,mcb_throughput,+max_cycles=1600000))

# two instances on one memory model
.PHONY: gen-top_e2e_dual
gen-top_e2e_dual:
	@mkdir -p $(BUILD)/gen/e2e_dual
	@$(call timed,$(BUILD)/gen/e2e_dual/gen.time) $(PYTHON) $(TOP_GEN) e2e_qpsk --seed $(SEED) --out $(BUILD)/gen/e2e_dual
run-top_e2e_dual: gen-top_e2e_dual
$(eval $(call vl_run,top_e2e_dual,top_dual,+test=e2e_dual +gen=$(BUILD)/gen/e2e_dual +max_cycles=1500000))

# Random reset regression on two instances, one plan per fixed seed. The
# seed also drives the testbench's choices, whatever SEED is.
define regress_test
.PHONY: gen-top_regress_$(1)
gen-top_regress_$(1):
	@mkdir -p $(BUILD)/gen/regress_$(1)
	@$(call timed,$(BUILD)/gen/regress_$(1)/gen.time) $(PYTHON) $(TOP_GEN) regress --seed $(1) --out $(BUILD)/gen/regress_$(1)
run-top_regress_$(1): gen-top_regress_$(1)
$(eval $(call vl_run,top_regress_$(1),top_dual,+test=regress +gen=$(BUILD)/gen/regress_$(1) +regress_seed=$(1) +regress_cycles=1050000 +max_cycles=1300000))
endef

$(eval $(call regress_test,1))
$(eval $(call regress_test,2))
$(eval $(call regress_test,3))

# ----------------------------------------------------------------------------
# Target campaigns
# ----------------------------------------------------------------------------

TARGET_DIR := $(PBD_ROOT)/dv/targets
target_seq  = $(wordlist 1,$(1),0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15)

# $(call target_sim,test,max cycles): stimulus and RTL run of a campaign in one
# simulation. The figure's result starts as FAIL, so a run that never happens
# still counts.
define target_sim
.PHONY: gen-top_$(1) run-top_$(1)
gen-top_$(1):
	@mkdir -p $(BUILD)/gen/$(1) $(BUILD)/results
	@echo FAIL > $(BUILD)/results/$(1)
	@$(call timed,$(BUILD)/gen/$(1)/gen.time) $(PYTHON) $(TOP_GEN) $(1) --seed $(SEED) --out $(BUILD)/gen/$(1)
run-top_$(1): gen-top_$(1) build-top_sim
	@mkdir -p $(BUILD)/top_$(1)
	@cd $(BUILD)/top_$(1) && rm -f coverage.dat && $(call timed,run.time) $(BUILD)/top_sim/sim $(SIM_ARGS) +test=$(1) +gen=$(BUILD)/gen/$(1) \
	  +max_cycles=$(2) > run.log 2>&1; echo $$$$? > rc
	@$(PBD_ROOT)/dv/scripts/result.sh $(BUILD)/top_$(1) top_$(1)
endef

# $(call target_part,test,part,max cycles,coefficient set): one part of a
# split campaign
define target_part
.PHONY: run-top_$(1)_part$(2)
run-top_$(1)_part$(2): gen-top_$(1) build-top_sim
	@mkdir -p $(BUILD)/top_$(1)/part$(2)
	@cd $(BUILD)/top_$(1)/part$(2) && rm -f coverage.dat run.log rc && $(call timed,run.time) $(BUILD)/top_sim/sim $(SIM_ARGS) \
	  +test=$(1) +gen=$(BUILD)/gen/$(1)/part$(2) +max_cycles=$(3) $(if $(4),+mf_sel=$(4)) > run.log 2>&1; echo $$$$? > rc
endef

# $(call target_split,test,split,parts,max cycles per part,script[,coefficient
# set]): a campaign
# cut into parts after generation, one per Es/N0 point (split esn0) or runs of
# consecutive slots (split chunk). Each part is its own simulation, so make -j
# runs them side by side. Every slot keeps its own read span of samples, so the
# RTL sees in its part exactly what it would see in the whole campaign.
# run-top_<test> judges the parts as one test, and run-<test> merges their
# reports into the campaign's figure. float-<test> runs the float receiver
# alone on the whole stimulus.
define target_split
.PHONY: gen-top_$(1) run-top_$(1) run-$(1) float-$(1)
gen-top_$(1):
	@rm -rf $(BUILD)/gen/$(1) $(BUILD)/top_$(1)
	@mkdir -p $(BUILD)/gen/$(1) $(BUILD)/results
	@echo FAIL > $(BUILD)/results/$(1)
	@$(call timed,$(BUILD)/gen/$(1)/gen.time) $(PYTHON) $(TOP_GEN) $(1) --seed $(SEED) --out $(BUILD)/gen/$(1)
	@$(PYTHON) $(TARGET_DIR)/split.py $(BUILD)/gen/$(1) --by $(2) --parts $(3)
$(foreach part,$(call target_seq,$(3)),$(eval $(call target_part,$(1),$(part),$(4),$(6))))
run-top_$(1): $(foreach part,$(call target_seq,$(3)),run-top_$(1)_part$(part))
	@$(TARGET_DIR)/merge_runs.sh $(BUILD)/top_$(1) top_$(1) $(3)
run-$(1): run-top_$(1)
	@$(PYTHON) $(TARGET_DIR)/$(5) --name $(1) --gen $(BUILD)/gen/$(1) $(if $(6),--mf-sel $(6)) \
	  --run $(foreach part,$(call target_seq,$(3)),$(BUILD)/top_$(1)/part$(part)) --result $(BUILD)/results/$(1) || true
float-$(1): gen-top_$(1)
	@$(PYTHON) $(TARGET_DIR)/$(5) --name $(1) --gen $(BUILD)/gen/$(1) $(if $(6),--mf-sel $(6)) --float-only
endef

# Reduced forms run in make test. About 12,400 cycles per 1,000-symbol slot,
# and the whole instance simulates at roughly 8,500 cycles a second.
TESTS += top_target_loss_qpsk target_loss_qpsk top_target_loss_apsk target_loss_apsk
TESTS += top_target_detect target_detect top_target_throughput target_throughput
TESTS += top_target_esn0 target_esn0
$(eval $(call target_split,target_loss_qpsk,esn0,7,400000,target_loss.py))
$(eval $(call target_split,target_loss_apsk,esn0,7,400000,target_loss.py))
$(eval $(call target_split,target_detect,chunk,4,500000,target_detect.py))
$(eval $(call target_split,target_esn0,esn0,4,650000,target_esn0.py))
$(eval $(call target_sim,target_throughput,1900000))

# The Es/N0 and 16APSK loss campaigns again at roll-off 0.05, coefficient set 0
TESTS += top_target_esn0_r005 target_esn0_r005 top_target_loss_apsk_r005 target_loss_apsk_r005
$(eval $(call target_split,target_esn0_r005,esn0,4,650000,target_esn0.py,0))
$(eval $(call target_split,target_loss_apsk_r005,esn0,7,400000,target_loss.py,0))

.PHONY: run-target_throughput
run-target_throughput: run-top_target_throughput
	@$(PYTHON) $(TARGET_DIR)/target_throughput.py --name target_throughput --gen $(BUILD)/gen/target_throughput \
	  --run $(BUILD)/top_target_throughput --result $(BUILD)/results/target_throughput || true

# Loss on a multi-block code, five code blocks in every 4,096-symbol burst and
# about 48,000 cycles per slot
TESTS += top_target_loss_mcb target_loss_mcb
$(eval $(call target_split,target_loss_mcb,esn0,7,1000000,target_loss.py))

# Full forms, outside make test, one simulation of about 7 minutes per
# Es/N0 point (3 minutes per detection chunk and Es/N0 bias point)
$(eval $(call target_split,target_loss_qpsk_full,esn0,7,4600000,target_loss.py))
$(eval $(call target_split,target_loss_apsk_full,esn0,7,4600000,target_loss.py))
$(eval $(call target_split,target_detect_full,chunk,7,2300000,target_detect.py))
$(eval $(call target_split,target_esn0_full,esn0,7,1900000,target_esn0.py))
$(eval $(call target_split,target_esn0_full_r005,esn0,7,1900000,target_esn0.py,0))
$(eval $(call target_split,target_esn0_full_r010,esn0,7,1900000,target_esn0.py,1))
$(eval $(call target_split,target_esn0_full_r020,esn0,7,1900000,target_esn0.py,2))
$(eval $(call target_split,target_loss_apsk_full_r005,esn0,7,4600000,target_loss.py,0))

# Es/N0 reported through the interpolation error of each coefficient set, on
# the float receiver alone, outside make test
.PHONY: float-esn0_floor
float-esn0_floor:
	@mkdir -p $(BUILD)/gen/esn0_floor
	@$(PYTHON) $(TOP_GEN) esn0_floor --seed $(SEED) --out $(BUILD)/gen/esn0_floor
	@$(PYTHON) $(TARGET_DIR)/esn0_floor.py --gen $(BUILD)/gen/esn0_floor

# Lowest Es/N0 reported at 60 dB and carrier offsets of +2%, -2% and none,
# one plan each, on the RTL through bounds_sweep, outside make test. The
# reference model's bound errors fail every simulation, so the script counts
# them and judges the reports against rho_i of the interface specification.
ESN0_EDGE_PLANS := esn0_edge_plus esn0_edge_minus esn0_edge_zero

define esn0_edge_plan
.PHONY: gen-top_$(1) run-top_$(1)
gen-top_$(1):
	@rm -rf $(BUILD)/gen/$(1) $(BUILD)/top_$(1)
	@mkdir -p $(BUILD)/gen/$(1)
	@$(PYTHON) $(TOP_GEN) $(1) --seed $(SEED) --out $(BUILD)/gen/$(1)
run-top_$(1): gen-top_$(1) build-top_sim
	@mkdir -p $(BUILD)/top_$(1)
	@cd $(BUILD)/top_$(1) && rm -f coverage.dat && $(call timed,run.time) $(BUILD)/top_sim/sim $(SIM_ARGS) \
	  +test=bounds_sweep +gen=$(BUILD)/gen/$(1) +max_cycles=2200000 > run.log 2>&1; echo $$$$? > rc
endef

$(foreach plan,$(ESN0_EDGE_PLANS),$(eval $(call esn0_edge_plan,$(plan))))

.PHONY: run-esn0_edge float-esn0_edge
run-esn0_edge: $(addprefix run-top_,$(ESN0_EDGE_PLANS))
	@$(PYTHON) $(TARGET_DIR)/esn0_edge.py --spec $(PBD_ROOT)/doc/interface.rst \
	  --gen $(addprefix $(BUILD)/gen/,$(ESN0_EDGE_PLANS)) --run $(addprefix $(BUILD)/top_,$(ESN0_EDGE_PLANS))

float-esn0_edge: $(addprefix gen-top_,$(ESN0_EDGE_PLANS))
	@$(PYTHON) $(TARGET_DIR)/esn0_edge.py --spec $(PBD_ROOT)/doc/interface.rst \
	  --gen $(addprefix $(BUILD)/gen/,$(ESN0_EDGE_PLANS)) --float-only

# Parts of the interpolation floor per coefficient set, from the pulses and a
# bit-true burst, outside make test
.PHONY: float-floor_parts
float-floor_parts:
	@$(PYTHON) $(TARGET_DIR)/floor_parts.py --seed $(SEED) $(FLOOR_ARGS)

# About half an hour per Es/N0 point for the multi-block loss campaign
$(eval $(call target_split,target_loss_mcb_full,esn0,7,19000000,target_loss.py))

.PHONY: targets-full
targets-full: run-target_loss_qpsk_full run-target_loss_apsk_full run-target_detect_full run-target_esn0_full \
              run-target_loss_mcb_full run-target_throughput run-target_esn0_full_r005 run-target_esn0_full_r010 \
              run-target_esn0_full_r020 run-target_loss_apsk_full_r005
