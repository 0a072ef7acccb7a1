+incdir+${PBD_ROOT}/rtl/common
${PBD_ROOT}/rtl/ldpc/pbd_ldpc_pkg.sv
${PBD_ROOT}/rtl/ldpc/pbd_ldpc_rom.sv
${PBD_ROOT}/rtl/ldpc/pbd_ldpc_rotate.sv
${PBD_ROOT}/rtl/ldpc/pbd_ldpc_shift.sv
${PBD_ROOT}/rtl/ldpc/pbd_ldpc_check.sv
${PBD_ROOT}/rtl/ldpc/pbd_ldpc_update.sv
${PBD_ROOT}/rtl/ldpc/pbd_ldpc_pack.sv
${PBD_ROOT}/rtl/ldpc/pbd_ldpc_stop.sv
${PBD_ROOT}/rtl/ldpc/pbd_ldpc_sched.sv
${PBD_ROOT}/rtl/ldpc/pbd_ldpc.sv
