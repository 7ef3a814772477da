# Layout hook: the virtual port clock of the SDC takes the latency of the unit's
# own tree, before the tree too, and keeps it at every later step and report
align_virtual_clocks -follow
