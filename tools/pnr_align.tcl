# Floorplan hook: the virtual clock of the port delays follows the arrival of
# core_clock at the registers from here on, through every later stage
align_virtual_clocks -follow
