# ============================================================================
# test.mk : pbd_out unit tests
# ============================================================================

OUT_GEN := $(PBD_ROOT)/dv/unit/out/out_cases.py

$(BUILD)/gen_out/out_cases.txt: $(OUT_GEN) $(PBD_ROOT)/dv/unit/ldpc/ldpc_cases.py
	@mkdir -p $(BUILD)/gen_out
	@$(PYTHON) $(OUT_GEN) $@ 11 > $(BUILD)/gen_out/out_cases.log

run-out_unit: $(BUILD)/gen_out/out_cases.txt

$(eval $(call vl_test,out_unit,tb_pbd_out,$(PBD_ROOT)/dv/unit/out/tb_pbd_out.f,+cases=$(BUILD)/gen_out/out_cases.txt))
