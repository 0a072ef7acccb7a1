+incdir+${PBD_ROOT}/rtl/common
${PBD_ROOT}/rtl/pkg/pbd_pkg.sv
${PBD_ROOT}/rtl/common/pbd_fifo.sv
${PBD_ROOT}/rtl/common/pbd_slice.sv
-f ${PBD_ROOT}/rtl/demap/demap.f
${PBD_ROOT}/dv/unit/demap/tb_demap.sv
${PBD_ROOT}/dv/formal/pbd_link_check.sv
