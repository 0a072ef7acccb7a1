+incdir+${PBD_ROOT}/rtl/common
${PBD_ROOT}/rtl/pkg/pbd_pkg.sv
${PBD_ROOT}/rtl/common/pbd_fifo.sv
${PBD_ROOT}/rtl/common/pbd_slice.sv
-f ${PBD_ROOT}/rtl/out/out.f
${PBD_ROOT}/dv/unit/out/tb_pbd_out.sv
