# -----------------------------------------------------------------------------
# pnr_align.tcl
# Port clock aligned to the unit's clock tree
# -----------------------------------------------------------------------------

# Sourced before the floorplan, the clock tree, global routing and the final
# report. The virtual clock of the port delays takes the arrival of the built
# tree at the unit's registers as its source latency, and follows it through
# every later step, report and written SDC. Before the tree the arrival is the
# ideal latency that the SDC gives.
align_virtual_clocks -follow
