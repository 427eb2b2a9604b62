# The virtual clock of the port delays follows the arrival of the unit's own
# tree at every later step. The setting is kept in the database.
align_virtual_clocks -follow
