# Router hook after the floorplan: the virtual clock of the port delays
# follows the clock tree's arrival at the registers from here on
align_virtual_clocks -follow
