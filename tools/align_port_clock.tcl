# Port clock alignment for the router

# Keep the virtual port clock at the clock tree's arrival from the floorplan on
align_virtual_clocks -follow clk_port
