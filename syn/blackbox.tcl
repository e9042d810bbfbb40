# empty the units named in CRO_BLACKBOX, which leaves their ports as a black box
foreach unit $::env(CRO_BLACKBOX) {
  blackbox "${unit}\$cro_tre.*"
}
