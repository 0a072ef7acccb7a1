# ============================================================================
# control_c1.eqy : control, pbd_demap_core running maximum keeps the smaller
# ============================================================================

[options]

[gold]
plugin -i slang
read_slang -DSYNTHESIS -I @GOLD@/rtl/common \
  @GOLD@/rtl/pkg/pbd_pkg.sv \
  @GOLD@/rtl/common/pbd_fifo.sv \
  @GOLD@/rtl/demap/pbd_demap_core.sv \
  --top pbd_demap_core
prep -flatten -top pbd_demap_core
memory_map
opt_clean

[gate]
plugin -i slang
read_slang -DSYNTHESIS -I @GATE@/rtl/common \
  @GATE@/rtl/pkg/pbd_pkg.sv \
  @GATE@/rtl/common/pbd_fifo.sv \
  @GATE@/rtl/demap/pbd_demap_core.sv \
  --top pbd_demap_core
prep -flatten -top pbd_demap_core
memory_map
opt_clean

[match *]
gold-nomatch \$*
gate-nomatch \$*

[strategy sby]
use sby
engine smtbmc
depth 5
