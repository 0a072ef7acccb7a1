+incdir+${PBD_ROOT}/rtl/common
-f ${PBD_ROOT}/rtl/common/common.f
${PBD_ROOT}/rtl/pkg/pbd_pkg.sv
${PBD_ROOT}/rtl/estim/pbd_estim_farrow.sv
${PBD_ROOT}/rtl/estim/pbd_estim_interp_rot.sv
${PBD_ROOT}/rtl/estim/pbd_estim_interp.sv
${PBD_ROOT}/dv/unit/estim/tb_estim_interp.sv
