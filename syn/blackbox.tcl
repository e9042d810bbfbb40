# empty the units named in CRO_BLACKBOX, which leaves their ports as a black
# box, and give the box a cost because keep_hierarchy refuses one without
foreach unit $::env(CRO_BLACKBOX) {
  blackbox "${unit}\$cro_tre.*"
  setattr -mod -set gate_cost_equivalent 0 "=${unit}\$cro_tre.*"
}
