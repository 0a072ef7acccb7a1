# ============================================================================
# mutant_43.eqy : pbd_llr_store drop-return loop bound
# ============================================================================

[options]

# The RAM wrapper is a black box whose inputs must match. Its synthesis view
# is still elaborated by the reader and instantiates SG13G2 two-port macros,
# so their Liberty views are read as black boxes first.
[gold]
read_liberty -lib @PDK_ROOT@/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_2P_*_slow_1p08V_125C.lib
plugin -i slang
read_slang -DSYNTHESIS -I @GOLD@/rtl/common \
  @GOLD@/rtl/pkg/pbd_pkg.sv \
  @GOLD@/rtl/common/pbd_ram_1r1w.sv \
  @GOLD@/rtl/common/pbd_secded_enc.sv \
  @GOLD@/rtl/common/pbd_secded_dec.sv \
  @GOLD@/rtl/common/pbd_ecc_check.sv \
  @GOLD@/rtl/common/pbd_ecc_scrub.sv \
  @GOLD@/rtl/common/pbd_ecc_ram_1r1w.sv \
  @GOLD@/rtl/rrec/pbd_llr_buffer.sv \
  @GOLD@/rtl/rrec/pbd_llr_store.sv \
  --blackboxed-module pbd_ecc_ram_1r1w \
  --top pbd_llr_store
prep -flatten -top pbd_llr_store
memory_map
opt_clean

[gate]
read_liberty -lib @PDK_ROOT@/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_2P_*_slow_1p08V_125C.lib
plugin -i slang
read_slang -DSYNTHESIS -I @GATE@/rtl/common \
  @GATE@/rtl/pkg/pbd_pkg.sv \
  @GATE@/rtl/common/pbd_ram_1r1w.sv \
  @GATE@/rtl/common/pbd_secded_enc.sv \
  @GATE@/rtl/common/pbd_secded_dec.sv \
  @GATE@/rtl/common/pbd_ecc_check.sv \
  @GATE@/rtl/common/pbd_ecc_scrub.sv \
  @GATE@/rtl/common/pbd_ecc_ram_1r1w.sv \
  @GATE@/rtl/rrec/pbd_llr_buffer.sv \
  @GATE@/rtl/rrec/pbd_llr_store.sv \
  --blackboxed-module pbd_ecc_ram_1r1w \
  --top pbd_llr_store
prep -flatten -top pbd_llr_store
memory_map
opt_clean

[match *]
gold-nomatch \$*
gate-nomatch \$*

[strategy sby]
use sby
engine smtbmc
depth 5
