# the virtual port clock follows the arrival of the clock tree at the registers, from here to the
# final report, because the odb keeps the setting
align_virtual_clocks -follow
