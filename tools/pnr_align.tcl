# Hook after the floorplan: the virtual I/O clocks follow the unit's clock tree
# from here on, and the setting stays in the database for every later step.
align_virtual_clocks -follow
