+incdir+${PBD_ROOT}/rtl/common
${PBD_ROOT}/rtl/ctrl/pbd_ctrl_bank.sv
${PBD_ROOT}/rtl/ctrl/pbd_ctrl_wdog.sv
${PBD_ROOT}/rtl/ctrl/pbd_ctrl_irq.sv
${PBD_ROOT}/rtl/ctrl/pbd_ctrl.sv
