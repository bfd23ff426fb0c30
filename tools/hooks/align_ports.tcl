# ============================================================================
# align_ports.tcl : laypnr hook aligning port clocks with the tree
# ============================================================================

# Port delays count from a virtual clock. -follow keeps its latency at the
# arrival of the real tree through every later step, and the odb keeps it.
align_virtual_clocks -follow
