# ============================================================================
# mutant_22.eqy : pbd_demap leading-one loop bound
# ============================================================================

[options]

[gold]
plugin -i slang
read_slang -DSYNTHESIS -I @GOLD@/rtl/common \
  @GOLD@/rtl/pkg/pbd_pkg.sv \
  @GOLD@/rtl/common/pbd_fifo.sv \
  @GOLD@/rtl/common/pbd_slice.sv \
  @GOLD@/rtl/demap/pbd_demap_core.sv \
  @GOLD@/rtl/demap/pbd_demap.sv \
  --blackboxed-module pbd_demap_core \
  --top pbd_demap
prep -flatten -top pbd_demap
memory_map
opt_clean

[gate]
plugin -i slang
read_slang -DSYNTHESIS -I @GATE@/rtl/common \
  @GATE@/rtl/pkg/pbd_pkg.sv \
  @GATE@/rtl/common/pbd_fifo.sv \
  @GATE@/rtl/common/pbd_slice.sv \
  @GATE@/rtl/demap/pbd_demap_core.sv \
  @GATE@/rtl/demap/pbd_demap.sv \
  --blackboxed-module pbd_demap_core \
  --top pbd_demap
prep -flatten -top pbd_demap
memory_map
opt_clean

# The mutant is in pbd_demap itself. The core is the same text in both
# trees, so it is kept as a black box whose inputs must match, which leaves
# its several thousand register bits out of the run.
[match *]
gold-nomatch \$*
gate-nomatch \$*

[strategy sby]
use sby
engine smtbmc
depth 5
