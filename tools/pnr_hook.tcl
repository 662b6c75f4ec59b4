# after the floorplan: the virtual clock of the ports takes the arrival of the
# unit's tree as its source latency from here on, kept in the database
align_virtual_clocks -follow
