# ============================================================================
# mutant_42.eqy : pbd_plan_code 512-byte slot bits, wider cast
# ============================================================================

[options]

[gold]
plugin -i slang
read_slang -DSYNTHESIS -I @GOLD@/rtl/common \
  @GOLD@/rtl/pkg/pbd_pkg.sv \
  @GOLD@/rtl/plan/pbd_plan_code.sv \
  --top pbd_plan_code
prep -flatten -top pbd_plan_code
memory_map
opt_clean

[gate]
plugin -i slang
read_slang -DSYNTHESIS -I @GATE@/rtl/common \
  @GATE@/rtl/pkg/pbd_pkg.sv \
  @GATE@/rtl/plan/pbd_plan_code.sv \
  --top pbd_plan_code
prep -flatten -top pbd_plan_code
memory_map
opt_clean

[match *]
gold-nomatch \$*
gate-nomatch \$*

[strategy sby]
use sby
engine smtbmc
depth 5
