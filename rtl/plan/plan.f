+incdir+${PBD_ROOT}/rtl/common
${PBD_ROOT}/rtl/plan/pbd_plan_code.sv
${PBD_ROOT}/rtl/plan/pbd_plan_fetch.sv
${PBD_ROOT}/rtl/plan/pbd_plan_queue.sv
${PBD_ROOT}/rtl/plan/pbd_plan_check.sv
${PBD_ROOT}/rtl/plan/pbd_plan.sv
