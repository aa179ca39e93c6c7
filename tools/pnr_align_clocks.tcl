# Port clock alignment hook

# Give the port clock the tree's latency at the registers, at this step and
# every later one
align_virtual_clocks -follow
