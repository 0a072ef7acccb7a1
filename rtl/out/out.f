+incdir+${PBD_ROOT}/rtl/common
${PBD_ROOT}/rtl/out/pbd_out_writer.sv
${PBD_ROOT}/rtl/out/pbd_out_stage.sv
${PBD_ROOT}/rtl/out/pbd_out.sv
