[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -I rtl/common rtl/pkg/pbd_pkg.sv rtl/common/pbd_fifo.sv rtl/common/pbd_slice.sv rtl/demap/pbd_demap_core.sv rtl/demap/pbd_demap.sv fv_link.sv --top fv_link
prep -top fv_link
memory_map
opt -fast

[files]
rtl/pkg/pbd_pkg.sv ../../rtl/pkg/pbd_pkg.sv
rtl/common/pbd_fifo.sv ../../rtl/common/pbd_fifo.sv
rtl/common/pbd_slice.sv ../../rtl/common/pbd_slice.sv
rtl/common/pbd_assert.svh ../../rtl/common/pbd_assert.svh
rtl/demap/pbd_demap_core.sv ../../rtl/demap/pbd_demap_core.sv
rtl/demap/pbd_demap.sv ../../rtl/demap/pbd_demap.sv
fv_link.sv fv_link.sv
