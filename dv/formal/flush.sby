[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -I rtl/common rtl/pkg/pbd_pkg.sv rtl/ctrl/pbd_ctrl_wdog.sv fv_flush.sv --top fv_flush
prep -top fv_flush

[files]
rtl/pkg/pbd_pkg.sv ../../rtl/pkg/pbd_pkg.sv
rtl/ctrl/pbd_ctrl_wdog.sv ../../rtl/ctrl/pbd_ctrl_wdog.sv
rtl/common/pbd_assert.svh ../../rtl/common/pbd_assert.svh
fv_flush.sv fv_flush.sv
