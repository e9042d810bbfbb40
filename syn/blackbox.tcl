# empty the units named in CRO_BLACKBOX, which leaves their ports as a black
# box, and give the box a cost because keep_hierarchy refuses one without
if {[info exists ::env(CRO_BLACKBOX)]} {
  foreach unit $::env(CRO_BLACKBOX) {
    blackbox "${unit}\$cro_tre.*"
    setattr -mod -set gate_cost_equivalent 0 "=${unit}\$cro_tre.*"
  }
}

# a unit laid out alone becomes the top under its own name
if {[info exists ::env(CRO_UNIT_INSTANCE)] && $::env(CRO_UNIT_INSTANCE) ne ""} {
  hierarchy -top $::env(CRO_UNIT_INSTANCE)
  yosys rename $::env(CRO_UNIT_INSTANCE) $::env(CRO_UNIT)
}
