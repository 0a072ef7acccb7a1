+incdir+${PBD_ROOT}/rtl/common
${PBD_ROOT}/rtl/track/pbd_track_pkg.sv
${PBD_ROOT}/rtl/track/pbd_track_input.sv
${PBD_ROOT}/rtl/track/pbd_track_stats.sv
${PBD_ROOT}/rtl/track/pbd_track_anchor.sv
${PBD_ROOT}/rtl/track/pbd_track_est.sv
${PBD_ROOT}/rtl/track/pbd_track_loop.sv
${PBD_ROOT}/rtl/track/pbd_track.sv
