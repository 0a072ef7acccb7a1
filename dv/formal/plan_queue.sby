[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I rtl/common -G DEPTH=4 rtl/pkg/pbd_pkg.sv rtl/plan/pbd_plan_queue.sv fv_plan_queue.sv --top fv_plan_queue
prep -top fv_plan_queue

[files]
rtl/pkg/pbd_pkg.sv ../../rtl/pkg/pbd_pkg.sv
rtl/plan/pbd_plan_queue.sv ../../rtl/plan/pbd_plan_queue.sv
rtl/common/pbd_assert.svh ../../rtl/common/pbd_assert.svh
fv_plan_queue.sv fv_plan_queue.sv
