# ============================================================================
# keep_hierarchy.tcl
# Keep every module of a flat-script build
# ============================================================================

setattr -mod -set keep_hierarchy 1 *
