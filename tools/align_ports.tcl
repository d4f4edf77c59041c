# Port timing against the clock tree

# Keep the virtual clock of the port delays at the tree's arrival
#
# The setting is kept in the database, so one call after the floorplan holds
# for every later step, reports and written constraints included.
align_virtual_clocks -follow
