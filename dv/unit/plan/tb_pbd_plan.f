+incdir+${PBD_ROOT}/rtl/common
${PBD_ROOT}/rtl/pkg/pbd_pkg.sv
-f ${PBD_ROOT}/rtl/plan/plan.f
${PBD_ROOT}/dv/unit/plan/tb_pbd_plan.sv
