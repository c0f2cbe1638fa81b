# Router hook after the floorplan: in each corner's mode, the virtual clock
# of the port delays follows that corner's clock tree from here on
foreach mode [get_modes] {
  set_mode [get_name $mode]
  align_virtual_clocks -follow
}
