# =====================================================================
# test.mk : pbd_estim unit tests
# =====================================================================

$(BUILD)/gen_estim/slots.txt: $(PBD_ROOT)/dv/unit/estim/estim_gen.py $(PBD_ROOT)/dv/unit/detect/fe_model.py \
                           $(PBD_ROOT)/dv/model/float_rx.py
	@mkdir -p $(BUILD)/gen_estim
	@$(PYTHON) $< --out $(BUILD)/gen_estim --seed 5

build-estim_unit: $(BUILD)/gen_estim/slots.txt

$(eval $(call vl_test,estim_unit,tb_estim,$(PBD_ROOT)/dv/unit/estim/estim.f,+GEN=$(BUILD)/gen_estim +VERBOSE))

$(eval $(call vl_test,estim_interp,tb_estim_interp,$(PBD_ROOT)/dv/unit/estim/estim_interp.f,))

# The same cases shaped and filtered at roll-off 0.35, coefficient set 3
$(BUILD)/gen_estim_set3/slots.txt: $(PBD_ROOT)/dv/unit/estim/estim_gen.py $(PBD_ROOT)/dv/unit/detect/fe_model.py \
                                $(PBD_ROOT)/dv/model/float_rx.py
	@mkdir -p $(BUILD)/gen_estim_set3
	@$(PYTHON) $< --out $(BUILD)/gen_estim_set3 --seed 6 --rolloff 0.35

run-estim_set3: $(BUILD)/gen_estim_set3/slots.txt

$(eval $(call vl_run,estim_set3,estim_unit,+GEN=$(BUILD)/gen_estim_set3 +MF_SET=3 +VERBOSE))
