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
	@$(PYTHON) $(TOP_GEN) $(2) --seed $(SEED) --out $(BUILD)/gen/$(1) --check-py3gpp
run-top_$(1): gen-top_$(1)
$(eval $(call vl_run,top_$(1),top_sim,+test=$(1) +gen=$(BUILD)/gen/$(1) $(3)))
endef

# One binary serves every single-instance test
$(eval $(call vl_build,top_sim,pbd_tb_top,$(TOP_LIST)))

$(eval $(call top_test,e2e_qpsk,e2e_qpsk,+max_cycles=1500000))
$(eval $(call top_test,reset,reset,+max_cycles=600000))
$(eval $(call top_test,regs,regs,+max_cycles=100000))
$(eval $(call top_test,commit,commit,+max_cycles=800000))
$(eval $(call top_test,reject,reject,+max_cycles=600000))
$(eval $(call top_test,muted,muted,+max_cycles=300000))

# two instances on one memory model
.PHONY: gen-top_e2e_dual
gen-top_e2e_dual:
	@mkdir -p $(BUILD)/gen/e2e_dual
	@$(PYTHON) $(TOP_GEN) e2e_qpsk --seed $(SEED) --out $(BUILD)/gen/e2e_dual
run-top_e2e_dual: gen-top_e2e_dual
$(eval $(call vl_build,top_dual,pbd_tb_top,$(PBD_ROOT)/dv/top/pbd_tb_dual.f))
$(eval $(call vl_run,top_e2e_dual,top_dual,+test=e2e_dual +gen=$(BUILD)/gen/e2e_dual +max_cycles=1500000))
