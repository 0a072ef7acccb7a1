# ============================================================================
# mutant_21.eqy : pbd_demap_core LLR saturation compare at the limit
# ============================================================================

[options]

[gold]
plugin -i slang
read_slang -DSYNTHESIS -I @GOLD@/rtl/common \
  @GOLD@/rtl/pkg/pbd_pkg.sv \
  @GOLD@/rtl/demap/pbd_demap_core.sv \
  --top pbd_demap_core
prep -flatten -top pbd_demap_core
memory_map
opt_clean

[gate]
plugin -i slang
read_slang -DSYNTHESIS -I @GATE@/rtl/common \
  @GATE@/rtl/pkg/pbd_pkg.sv \
  @GATE@/rtl/demap/pbd_demap_core.sv \
  --top pbd_demap_core
prep -flatten -top pbd_demap_core
memory_map
opt_clean

[match *]
gold-nomatch \$*
gate-nomatch \$*

# The max-log trees sit in one packed register, which eqy would split into
# about 3,100 partitions of one run each. The tree logic is the same text in
# both trees, so its partitions are merged into one, which proves the same
# outputs under fewer cut points. control_c1.eqy shows a fault inside the
# merged partition is still refuted.
[partition *]
merge tree_q tree_q

# Every tree register is an output of the merged partition, so k-induction
# of depth 2 closes it, where depth 5 took smtbmc over three minutes a step.
# The sat strategy is not used, because it did not refute control_c1.eqy.
[strategy tree]
use sby
engine smtbmc
depth 2
apply pbd_demap_core.tree_q

[strategy sby]
use sby
engine smtbmc
depth 5
