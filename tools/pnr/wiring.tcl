# laypnr's own check of the routed wiring, for the sign-off figures

# Opens, dead ends, rings and joints by metal alone, which laypnr's
# check_wiring counts and the router's DRC does not mark
proc open_wiring_count {} {
  return [check_wiring]
}
