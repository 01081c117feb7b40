# the ports' virtual clock takes the latency of the tree at every later step, and the .odb keeps the setting
align_virtual_clocks -follow
