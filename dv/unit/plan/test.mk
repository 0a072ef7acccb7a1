# ============================================================================
# test.mk : pbd_plan unit tests
# ============================================================================

$(BUILD)/plan_vectors.txt: $(PBD_ROOT)/dv/scripts/code_params.py
	@mkdir -p $(BUILD)
	@$(PYTHON) $< --out $@ --count 600 --seed 7

$(BUILD)/plan_guard.txt: $(PBD_ROOT)/dv/scripts/code_params.py
	@mkdir -p $(BUILD)
	@$(PYTHON) $< --guard --out $@

build-plan_unit: $(BUILD)/plan_vectors.txt $(BUILD)/plan_guard.txt

$(eval $(call vl_test,plan_unit,tb_pbd_plan,$(PBD_ROOT)/dv/unit/plan/tb_pbd_plan.f,+vectors=$(BUILD)/plan_vectors.txt +guard=$(BUILD)/plan_guard.txt))
