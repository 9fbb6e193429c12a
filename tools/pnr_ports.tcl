# Keep the virtual clock of the ports on the clock tree

# The arrival of the tree at the registers becomes the source latency of the
# virtual clock, at every step from the floorplan on.
align_virtual_clocks -follow
