+incdir+${PBD_ROOT}/rtl/common
${PBD_ROOT}/rtl/demap/pbd_demap_core.sv
${PBD_ROOT}/rtl/demap/pbd_demap.sv
