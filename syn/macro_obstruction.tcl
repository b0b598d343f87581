# The register file abstracts stop their M4 obstruction 0.1 um short of the
# edges, which leaves a strip beside the pins that no wire fits in. The router
# then lands pin vias against the obstruction's edge. The obstruction is
# widened to the whole macro, as in the single-port abstracts, so that pins are
# entered from above only.
foreach master_name {fakeregfile_128x64 fakeregfile_64x64} {
  set master [[ord::get_db] findMaster $master_name]
  if {$master eq "NULL" || $master eq ""} {
    continue
  }
  foreach box [$master getObstructions] {
    set layer [$box getTechLayer]
    if {$layer ne "NULL" && [$layer getName] eq "M4"} {
      odb::dbBox_create $master $layer 0 0 [$master getWidth] [$master getHeight]
      break
    }
  }
}
