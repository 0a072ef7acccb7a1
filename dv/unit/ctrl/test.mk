# ============================================================================
# test.mk : pbd_ctrl unit tests
# ============================================================================

$(eval $(call vl_test,ctrl_unit,tb_pbd_ctrl,$(PBD_ROOT)/dv/unit/ctrl/tb_pbd_ctrl.f,))
