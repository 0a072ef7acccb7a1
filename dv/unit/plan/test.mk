# ============================================================================
# test.mk : pbd_plan unit tests
# ============================================================================

$(BUILD)/plan_vectors.txt: $(PBD_ROOT)/dv/scripts/code_params.py
	@mkdir -p $(BUILD)
	@$(PYTHON) $< --out $@ --count 600 --seed 7

build-plan_unit: $(BUILD)/plan_vectors.txt

$(eval $(call vl_test,plan_unit,tb_pbd_plan,$(PBD_ROOT)/dv/unit/plan/tb_pbd_plan.f,+vectors=$(BUILD)/plan_vectors.txt))
