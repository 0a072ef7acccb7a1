[tasks]
prove
cover
held

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24
held: mode prove
held: depth 4

[engines]
smtbmc yices

[script]
~held: read_slang -DSYNTHESIS -I rtl/common rtl/pkg/pbd_pkg.sv fv_ecc_ram_stub.sv rtl/rrec/pbd_llr_buffer.sv rtl/rrec/pbd_llr_store.sv fv_llr_store.sv --top fv_llr_store
held: read_slang -DSYNTHESIS -I rtl/common -G HELD=1 rtl/pkg/pbd_pkg.sv fv_ecc_ram_stub.sv rtl/rrec/pbd_llr_buffer.sv rtl/rrec/pbd_llr_store.sv rtl/ctrl/pbd_ctrl_wdog.sv fv_llr_store.sv --top fv_llr_store
prep -top fv_llr_store

[files]
rtl/pkg/pbd_pkg.sv ../../rtl/pkg/pbd_pkg.sv
rtl/rrec/pbd_llr_buffer.sv ../../rtl/rrec/pbd_llr_buffer.sv
rtl/rrec/pbd_llr_store.sv ../../rtl/rrec/pbd_llr_store.sv
rtl/ctrl/pbd_ctrl_wdog.sv ../../rtl/ctrl/pbd_ctrl_wdog.sv
rtl/common/pbd_assert.svh ../../rtl/common/pbd_assert.svh
fv_ecc_ram_stub.sv fv_ecc_ram_stub.sv
fv_llr_store.sv fv_llr_store.sv
