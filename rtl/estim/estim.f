+incdir+${PBD_ROOT}/rtl/common
${PBD_ROOT}/rtl/estim/pbd_estim_seg.sv
${PBD_ROOT}/rtl/estim/pbd_estim_lag.sv
${PBD_ROOT}/rtl/estim/pbd_estim_rot.sv
${PBD_ROOT}/rtl/estim/pbd_estim_shape.sv
${PBD_ROOT}/rtl/estim/pbd_estim_timing.sv
${PBD_ROOT}/rtl/estim/pbd_estim_uw.sv
${PBD_ROOT}/rtl/estim/pbd_estim_slope.sv
${PBD_ROOT}/rtl/estim/pbd_estim_step.sv
${PBD_ROOT}/rtl/estim/pbd_estim_points.sv
${PBD_ROOT}/rtl/estim/pbd_estim_blocks.sv
${PBD_ROOT}/rtl/estim/pbd_estim_pass.sv
${PBD_ROOT}/rtl/estim/pbd_estim_solve.sv
${PBD_ROOT}/rtl/estim/pbd_estim_farrow.sv
${PBD_ROOT}/rtl/estim/pbd_estim_interp_rot.sv
${PBD_ROOT}/rtl/estim/pbd_estim_interp.sv
${PBD_ROOT}/rtl/estim/pbd_estim.sv
