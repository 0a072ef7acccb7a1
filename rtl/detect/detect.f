+incdir+${PBD_ROOT}/rtl/common
${PBD_ROOT}/rtl/detect/pbd_detect_lane.sv
${PBD_ROOT}/rtl/detect/pbd_detect_corr.sv
${PBD_ROOT}/rtl/detect/pbd_detect_peak.sv
${PBD_ROOT}/rtl/detect/pbd_detect.sv
