# opens, dead ends, rings and joints of the routed metal, as a count
check_wiring
