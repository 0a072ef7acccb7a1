# ============================================================================
# test.mk : pbd_estim unit tests
# ============================================================================

$(BUILD)/gen_estim/slots.txt: $(PBD_ROOT)/dv/unit/estim/estim_gen.py $(PBD_ROOT)/dv/unit/detect/fe_model.py
	@mkdir -p $(BUILD)/gen_estim
	@$(PYTHON) $< --out $(BUILD)/gen_estim --seed 5

build-estim_unit: $(BUILD)/gen_estim/slots.txt

$(eval $(call vl_test,estim_unit,tb_estim,$(PBD_ROOT)/dv/unit/estim/estim.f,+GEN=$(BUILD)/gen_estim +VERBOSE))

$(eval $(call vl_test,estim_interp,tb_estim_interp,$(PBD_ROOT)/dv/unit/estim/estim_interp.f,))
