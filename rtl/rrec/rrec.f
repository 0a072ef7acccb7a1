${PBD_ROOT}/rtl/rrec/pbd_rrec_cursor.sv
${PBD_ROOT}/rtl/rrec/pbd_rrec_start.sv
${PBD_ROOT}/rtl/rrec/pbd_rrec_rmw.sv
${PBD_ROOT}/rtl/rrec/pbd_rrec.sv
${PBD_ROOT}/rtl/rrec/pbd_llr_buffer.sv
${PBD_ROOT}/rtl/rrec/pbd_llr_store.sv
