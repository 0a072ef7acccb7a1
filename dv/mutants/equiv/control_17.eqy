# ============================================================================
# control_17.eqy : control, pbd_track_est Es/N0 valid at zero signal
# ============================================================================

[options]

[gold]
plugin -i slang
read_slang -DSYNTHESIS -I @GOLD@/rtl/common \
  @GOLD@/rtl/pkg/pbd_pkg.sv \
  @GOLD@/rtl/track/pbd_track_pkg.sv \
  @GOLD@/rtl/track/pbd_track_est.sv \
  --top pbd_track_est
prep -flatten -top pbd_track_est
memory_map
opt_clean

[gate]
plugin -i slang
read_slang -DSYNTHESIS -I @GATE@/rtl/common \
  @GATE@/rtl/pkg/pbd_pkg.sv \
  @GATE@/rtl/track/pbd_track_pkg.sv \
  @GATE@/rtl/track/pbd_track_est.sv \
  --top pbd_track_est
prep -flatten -top pbd_track_est
memory_map
opt_clean

[match *]
gold-nomatch \$*
gate-nomatch \$*

[strategy sby]
use sby
engine smtbmc
depth 5
