# ============================================================================
# test.mk : pbd_ingest unit tests
# ============================================================================

$(eval $(call vl_test,ingest_random,tb_ingest,$(PBD_ROOT)/dv/unit/ingest/ingest.f,))
