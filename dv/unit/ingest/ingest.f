+incdir+${PBD_ROOT}/rtl/common
${PBD_ROOT}/rtl/pkg/pbd_pkg.sv
-f ${PBD_ROOT}/rtl/common/common.f
${PBD_ROOT}/rtl/ingest/pbd_ingest.sv
${PBD_ROOT}/dv/unit/ingest/tb_ingest.sv
