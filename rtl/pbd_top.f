+incdir+${PBD_ROOT}/rtl/common
${PBD_ROOT}/rtl/pkg/pbd_pkg.sv
-f ${PBD_ROOT}/rtl/common/common.f
-f ${PBD_ROOT}/rtl/ctrl/ctrl.f
-f ${PBD_ROOT}/rtl/plan/plan.f
${PBD_ROOT}/rtl/ingest/pbd_ingest.sv
${PBD_ROOT}/rtl/mf/pbd_mf.sv
-f ${PBD_ROOT}/rtl/detect/detect.f
-f ${PBD_ROOT}/rtl/estim/estim.f
-f ${PBD_ROOT}/rtl/track/track.f
-f ${PBD_ROOT}/rtl/demap/demap.f
-f ${PBD_ROOT}/rtl/rrec/rrec.f
-f ${PBD_ROOT}/rtl/ldpc/ldpc.f
-f ${PBD_ROOT}/rtl/out/out.f
${PBD_ROOT}/rtl/pbd_top.sv
