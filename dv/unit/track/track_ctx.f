+incdir+${PBD_ROOT}/rtl/common
${PBD_ROOT}/rtl/pkg/pbd_pkg.sv
${PBD_ROOT}/rtl/common/pbd_fifo.sv
${PBD_ROOT}/rtl/common/pbd_skid.sv
${PBD_ROOT}/rtl/common/pbd_cordic_vec.sv
-f ${PBD_ROOT}/rtl/track/track.f
${PBD_ROOT}/dv/unit/track/tb_track_ctx.sv
