+incdir+${PBD_ROOT}/rtl/common
${PBD_ROOT}/rtl/pkg/pbd_pkg.sv
-f ${PBD_ROOT}/rtl/common/common.f
-f ${PBD_ROOT}/rtl/ldpc/ldpc.f
${PBD_ROOT}/dv/unit/ldpc/tb_ldpc.sv
