# The virtual clock of the unit ports takes the latency of the clock tree at
# every later step; the setting is kept in the database.
align_virtual_clocks -follow
