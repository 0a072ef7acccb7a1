# ============================================================================
# control_c2.eqy : control, pbd_estim_rot load flag set in clear
# ============================================================================

[options]

[gold]
plugin -i slang
read_slang -DSYNTHESIS -I @GOLD@/rtl/common \
  @GOLD@/rtl/pkg/pbd_pkg.sv \
  @GOLD@/rtl/common/pbd_cordic_iter.sv \
  @GOLD@/rtl/common/pbd_cordic_rot.sv \
  @GOLD@/rtl/common/pbd_fifo.sv \
  @GOLD@/rtl/estim/pbd_estim_seg.sv \
  @GOLD@/rtl/estim/pbd_estim_lag.sv \
  @GOLD@/rtl/estim/pbd_estim_rot.sv \
  @GOLD@/rtl/estim/pbd_estim_shape.sv \
  @GOLD@/rtl/estim/pbd_estim_timing.sv \
  @GOLD@/rtl/estim/pbd_estim_uw.sv \
  @GOLD@/rtl/estim/pbd_estim_solve.sv \
  @GOLD@/rtl/estim/pbd_estim_farrow.sv \
  @GOLD@/rtl/estim/pbd_estim_interp_rot.sv \
  @GOLD@/rtl/estim/pbd_estim_interp.sv \
  @GOLD@/rtl/estim/pbd_estim.sv \
  --blackboxed-module pbd_estim_seg \
  --blackboxed-module pbd_estim_lag \
  --blackboxed-module pbd_estim_timing \
  --blackboxed-module pbd_estim_uw \
  --blackboxed-module pbd_cordic_iter \
  --blackboxed-module pbd_estim_interp \
  --top pbd_estim
prep -flatten -top pbd_estim
memory_map
rename -hide w:u_solve.*_i w:u_solve.*_o
opt_clean

[gate]
plugin -i slang
read_slang -DSYNTHESIS -I @GATE@/rtl/common \
  @GATE@/rtl/pkg/pbd_pkg.sv \
  @GATE@/rtl/common/pbd_cordic_iter.sv \
  @GATE@/rtl/common/pbd_cordic_rot.sv \
  @GATE@/rtl/common/pbd_fifo.sv \
  @GATE@/rtl/estim/pbd_estim_seg.sv \
  @GATE@/rtl/estim/pbd_estim_lag.sv \
  @GATE@/rtl/estim/pbd_estim_rot.sv \
  @GATE@/rtl/estim/pbd_estim_shape.sv \
  @GATE@/rtl/estim/pbd_estim_timing.sv \
  @GATE@/rtl/estim/pbd_estim_uw.sv \
  @GATE@/rtl/estim/pbd_estim_solve.sv \
  @GATE@/rtl/estim/pbd_estim_farrow.sv \
  @GATE@/rtl/estim/pbd_estim_interp_rot.sv \
  @GATE@/rtl/estim/pbd_estim_interp.sv \
  @GATE@/rtl/estim/pbd_estim.sv \
  --blackboxed-module pbd_estim_seg \
  --blackboxed-module pbd_estim_lag \
  --blackboxed-module pbd_estim_timing \
  --blackboxed-module pbd_estim_uw \
  --blackboxed-module pbd_cordic_iter \
  --blackboxed-module pbd_estim_interp \
  --top pbd_estim
prep -flatten -top pbd_estim
memory_map
rename -hide w:u_solve.*_i w:u_solve.*_o
opt_clean

# The reset value of load_q is read only by issue_q, on the first edge after
# reset, when state_q is ES_IDLE and the solver clear is asserted. load_q is
# left unmatched, and state_q, pre_clear, ctx_ready_o and issue_q are proved
# as one partition, so that the clear comes from the reset state and is not a
# free input. ctx_ready_o is included because the clear shares its ES_IDLE
# decode. The port names inside u_solve are hidden after flattening, because
# each of their aliases would cut the clear path or add a partition per bit.
# pbd_estim_seg, pbd_estim_interp and every unit of the solver other than
# pbd_estim_rot are black boxes whose inputs must match.
[match *]
gold-nomatch \$*
gate-nomatch \$*
gold-nomatch u_solve.u_rot.load_q
gate-nomatch u_solve.u_rot.load_q

[partition *]
merge /state_q|pre_clear|ctx_ready_o|u_solve\.u_rot\.issue_q/

[strategy sby]
use sby
engine smtbmc
depth 5
