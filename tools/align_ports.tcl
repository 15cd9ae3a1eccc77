# Layout hook of a unit: the virtual clock of its ports follows the unit's own clock tree
align_virtual_clocks -follow
