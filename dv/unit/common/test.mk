# ============================================================================
# test.mk : common block unit tests
# ============================================================================

$(eval $(call vl_test,common_secded,tb_secded,$(PBD_ROOT)/dv/unit/common/secded.f,))
$(eval $(call vl_test,common_fifo,tb_fifo,$(PBD_ROOT)/dv/unit/common/fifo.f,))
$(eval $(call vl_test,common_fifo_reg,tb_fifo_reg,$(PBD_ROOT)/dv/unit/common/fifo_reg.f,))
$(eval $(call vl_test,common_ecc_ram,tb_ecc_ram,$(PBD_ROOT)/dv/unit/common/ecc_ram.f,))
$(eval $(call vl_test,common_ecc_stage,tb_ecc_ram_stage,$(PBD_ROOT)/dv/unit/common/ecc_ram_stage.f,))
$(eval $(call vl_test,common_cordic,tb_cordic,$(PBD_ROOT)/dv/unit/common/cordic.f,))
$(eval $(call vl_test,common_cordic_iter,tb_cordic_iter,$(PBD_ROOT)/dv/unit/common/cordic_iter.f,))
