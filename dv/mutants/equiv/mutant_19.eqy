# ============================================================================
# mutant_19.eqy : pbd_track_loop saturation compare at the limit
# ============================================================================

[options]

[gold]
plugin -i slang
read_slang -DSYNTHESIS -I @GOLD@/rtl/common \
  @GOLD@/rtl/pkg/pbd_pkg.sv \
  @GOLD@/rtl/track/pbd_track_pkg.sv \
  @GOLD@/rtl/common/pbd_cordic_rot.sv \
  @GOLD@/rtl/common/pbd_cordic_vec.sv \
  @GOLD@/rtl/common/pbd_fifo.sv \
  @GOLD@/rtl/track/pbd_track_loop.sv \
  --top pbd_track_loop
prep -flatten -top pbd_track_loop
memory_map
opt_clean

[gate]
plugin -i slang
read_slang -DSYNTHESIS -I @GATE@/rtl/common \
  @GATE@/rtl/pkg/pbd_pkg.sv \
  @GATE@/rtl/track/pbd_track_pkg.sv \
  @GATE@/rtl/common/pbd_cordic_rot.sv \
  @GATE@/rtl/common/pbd_cordic_vec.sv \
  @GATE@/rtl/common/pbd_fifo.sv \
  @GATE@/rtl/track/pbd_track_loop.sv \
  --top pbd_track_loop
prep -flatten -top pbd_track_loop
memory_map
opt_clean

[match *]
gold-nomatch \$*
gate-nomatch \$*

[strategy sby]
use sby
engine smtbmc
depth 5
