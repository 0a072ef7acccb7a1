[tasks]
depth3
depth4
depth3_reg
depth5_reg

[options]
mode prove
depth 8

[engines]
abc pdr

[script]
depth3: read_slang -DSYNTHESIS -I rtl/common -G DEPTH=3 rtl/pkg/pbd_pkg.sv rtl/common/pbd_fifo.sv fv_fifo.sv --top fv_fifo
depth4: read_slang -DSYNTHESIS -I rtl/common -G DEPTH=4 rtl/pkg/pbd_pkg.sv rtl/common/pbd_fifo.sv fv_fifo.sv --top fv_fifo
depth3_reg: read_slang -DSYNTHESIS -I rtl/common -G DEPTH=3 -G REG_OUT=1 rtl/pkg/pbd_pkg.sv rtl/common/pbd_fifo.sv fv_fifo.sv --top fv_fifo
depth5_reg: read_slang -DSYNTHESIS -I rtl/common -G DEPTH=5 -G REG_OUT=1 rtl/pkg/pbd_pkg.sv rtl/common/pbd_fifo.sv fv_fifo.sv --top fv_fifo
prep -top fv_fifo

[files]
rtl/pkg/pbd_pkg.sv ../../rtl/pkg/pbd_pkg.sv
rtl/common/pbd_fifo.sv ../../rtl/common/pbd_fifo.sv
rtl/common/pbd_assert.svh ../../rtl/common/pbd_assert.svh
fv_fifo.sv fv_fifo.sv
