+incdir+${PBD_ROOT}/rtl/common
${PBD_ROOT}/rtl/pkg/pbd_pkg.sv
-f ${PBD_ROOT}/rtl/common/common.f
${PBD_ROOT}/dv/unit/common/tb_fifo.sv
${PBD_ROOT}/dv/unit/common/tb_fifo_reg.sv
