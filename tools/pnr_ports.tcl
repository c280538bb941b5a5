# Port delays' virtual clock follows the clock tree from the floorplan on
align_virtual_clocks -follow
