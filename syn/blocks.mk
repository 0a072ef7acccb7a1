# ============================================================================
# blocks.mk : units laid out reduced or in parts
# ============================================================================

# pbd_ldpc is laid out with 16 lanes and lifting sizes up to 16, one eighth
# of its array, because at 128 lanes it is several times the size that one
# flow finishes. The define applies to its layout and gate test only.
PBD_DEFINES_pbd_ldpc = PBD_LANES=16

# Units past about 40,000 cells after buffer removal, with the sub-modules
# that each one reads as macros. The four cursors of pbd_rrec share one
# layout. pbd_estim_timing, pbd_estim_uw and the two halves of
# pbd_estim_pass sit inside pbd_estim_solve, which is too large to lay out
# whole and is flattened into its unit. The pass is split because it is
# itself past the limit whole. The two SECDED buffers of pbd_llr_store share
# one layout, and so do the eleven lane units of the pbd_detect correlator.
PBD_BLOCKS_pbd_track     = pbd_track_input pbd_track_loop
PBD_BLOCKS_pbd_rrec      = pbd_rrec_cursor
PBD_BLOCKS_pbd_estim     = pbd_estim_interp pbd_estim_seg pbd_estim_timing pbd_estim_uw \
                           pbd_estim_points pbd_estim_step
PBD_BLOCKS_pbd_llr_store = pbd_llr_buffer
PBD_BLOCKS_pbd_detect    = pbd_detect_lane

PBD_SPLIT_UNITS = pbd_track pbd_rrec pbd_estim pbd_llr_store pbd_detect
PBD_BLOCK_NAMES = $(foreach unit,$(PBD_SPLIT_UNITS),$(PBD_BLOCKS_$(unit)))
