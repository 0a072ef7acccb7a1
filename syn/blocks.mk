# ============================================================================
# blocks.mk : sub-modules laid out ahead of their unit
# ============================================================================

# Units past about 40,000 cells after buffer removal, with the sub-modules
# that each one reads as macros. The four cursors of pbd_rrec share one
# layout.
PBD_BLOCKS_pbd_track = pbd_track_input pbd_track_loop
PBD_BLOCKS_pbd_rrec  = pbd_rrec_cursor

PBD_SPLIT_UNITS = pbd_track pbd_rrec
PBD_BLOCK_NAMES = $(foreach unit,$(PBD_SPLIT_UNITS),$(PBD_BLOCKS_$(unit)))
