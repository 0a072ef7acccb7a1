+incdir+${PBD_ROOT}/rtl/common
+incdir+${PBD_ROOT}/dv/top
+incdir+${PBD_ROOT}/dv/model
-f ${PBD_ROOT}/rtl/pbd_top.f
--coverage-user
-GINSTANCES=2
--timescale 1ns/100ps
${PBD_ROOT}/dv/top/pbd_tb_if.sv
${PBD_ROOT}/dv/top/pbd_tb_pkg.sv
${PBD_ROOT}/dv/top/pbd_tb_inject.sv
${PBD_ROOT}/dv/top/pbd_tb_top.sv
