[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -I rtl/common rtl/pkg/pbd_pkg.sv rtl/common/pbd_fifo.sv rtl/common/pbd_slice.sv rtl/out/pbd_out_stage.sv rtl/out/pbd_out_writer.sv rtl/out/pbd_out.sv fv_out.sv --top fv_out
prep -top fv_out
memory_map
opt -fast

[files]
rtl/pkg/pbd_pkg.sv ../../rtl/pkg/pbd_pkg.sv
rtl/common/pbd_fifo.sv ../../rtl/common/pbd_fifo.sv
rtl/common/pbd_slice.sv ../../rtl/common/pbd_slice.sv
rtl/common/pbd_assert.svh ../../rtl/common/pbd_assert.svh
rtl/out/pbd_out_stage.sv ../../rtl/out/pbd_out_stage.sv
rtl/out/pbd_out_writer.sv ../../rtl/out/pbd_out_writer.sv
rtl/out/pbd_out.sv ../../rtl/out/pbd_out.sv
fv_out.sv fv_out.sv
