# Port delays' virtual clock follows the clock tree from the floorplan on
#
# align_virtual_clocks gives clk_ports one latency for each mode. The stock
# flow times WC and BC in one mode, so the latency spans both corners
# (LPN-0102), and set_clock_latency -min/-max on clk_ports does not split it:
# the timer took the early value for setup capture and the late one for hold
# capture at both corners.
align_virtual_clocks -follow
