# Constraints again, now that rst_n is buffered
read_sdc [file join [file dirname [info script]] atl_layout.sdc]
