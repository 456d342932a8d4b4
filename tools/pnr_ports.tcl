# The port delays count from neighbours on a clock tree like this unit's own,
# so the virtual clock of the ports follows the tree through every later step.
align_virtual_clocks -follow
