+incdir+${PBD_ROOT}/rtl/common
${PBD_ROOT}/rtl/pkg/pbd_pkg.sv
-f ${PBD_ROOT}/rtl/ctrl/ctrl.f
${PBD_ROOT}/dv/unit/ctrl/tb_pbd_ctrl.sv
