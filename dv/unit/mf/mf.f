+incdir+${PBD_ROOT}/rtl/common
${PBD_ROOT}/rtl/pkg/pbd_pkg.sv
-f ${PBD_ROOT}/rtl/common/common.f
${PBD_ROOT}/rtl/mf/pbd_mf.sv
${PBD_ROOT}/dv/unit/mf/tb_mf.sv
