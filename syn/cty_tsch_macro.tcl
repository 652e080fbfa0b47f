# Packet RAM placement

# Center the macro at the top of the core, unmirrored so that its pins on the
# lower edge face the logic, on the row and site grid
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set row [lindex [$block getRows] 0]
set site [$row getSite]
set site_width [$site getWidth]
set row_height [$site getHeight]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} { continue }
  set x [expr {[$core xMin] + ([$core dx] - [$master getWidth]) / 2}]
  set x [expr {$x - ($x - [$core xMin]) % $site_width}]
  set y [expr {[$core yMax] - [$master getHeight]}]
  set y [expr {$y - ($y - [$core yMin]) % $row_height}]
  place_macro -macro_name [$inst getName] \
    -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] \
    -orientation R0
}
