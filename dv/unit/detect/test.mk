# ============================================================================
# test.mk : pbd_detect unit tests
# ============================================================================

$(BUILD)/gen_detect/slots.txt: $(PBD_ROOT)/dv/unit/detect/detect_gen.py $(PBD_ROOT)/dv/unit/detect/fe_model.py
	@mkdir -p $(BUILD)/gen_detect
	@$(PYTHON) $< --out $(BUILD)/gen_detect --seed 3

build-detect_unit: $(BUILD)/gen_detect/slots.txt

$(eval $(call vl_test,detect_unit,tb_detect,$(PBD_ROOT)/dv/unit/detect/detect.f,+GEN=$(BUILD)/gen_detect))
