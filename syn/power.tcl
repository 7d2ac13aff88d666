# Dynamic power of the gate-level power run, one report per SAIF window

set top $::env(MSL_POWER_TOP)
set scope $::env(MSL_POWER_SCOPE)
set out $::env(MSL_POWER_DIR)

foreach lib $::env(MSL_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(MSL_NETLISTS) {
  read_verilog $netlist
}
link_design $top

# Clocks of the scenario, 450 MHz core and 8 MHz samples
# The clocks are virtual, because OpenSTA gives every pin of a clock network the full clock rate
# and ignores its annotation, which would clock every gated flop on every edge. The SAIF
# activity of a pin is read relative to the fastest clock, so the core clock must have the
# period that was simulated.
create_clock -name core_clk -period 2222
create_clock -name fe_clk -period 125000

# Hierarchical instances for the per-unit table, and black boxes
# A unit simulated in another build is linked as an empty black box, which the caller checks.
set units {}
set boxes {}
set box_pins 0
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    lappend units $cell
  } elseif {[get_property $cell liberty_cell] in {"" NULL}} {
    puts "POWER_BLACKBOX [get_full_name $cell] [get_property $cell ref_name]"
    lappend boxes [get_full_name $cell]
    incr box_pins [llength [get_pins -of_objects $cell]]
  }
}

foreach {window file} $::env(MSL_POWER_WINDOWS) {
  sta::redirect_string_begin
  read_saif -scope $scope $file
  set text [sta::redirect_string_end]
  if {![regexp {Annotated (\d+) pin activities} $text -> annotated]} {
    puts "POWER_ERROR $window: read_saif gave no count for $file: $text"
    exit 1
  }

  # Every category of report_activity_annotation adds up to the pins of the design. The pins of
  # black boxes are left out of the share, because their unit is counted in its own run.
  sta::redirect_string_begin
  report_activity_annotation -report_unannotated
  set text [sta::redirect_string_end]
  set pins 0
  foreach {line category count} [regexp -all -inline -line {^(\w+)\s+(\d+)\s*$} $text] {
    incr pins $count
  }
  set missing 0
  foreach {line pin} [regexp -all -inline -line {^ (\S+)$} $text] {
    set owner [lindex [split $pin /] 0]
    if {[lsearch -exact $boxes $owner] < 0} {
      incr missing
    }
  }
  set pins [expr {$pins - $box_pins}]
  puts "POWER_PINS $window [expr {$pins - $missing}] $pins"

  sta::redirect_string_begin
  report_power -digits 6
  set text [sta::redirect_string_end]
  set channel [open $out/power_$window.rpt w]
  puts $channel $text
  if {[llength $units] > 0} {
    sta::redirect_string_begin
    report_power -instances $units -digits 6
    puts $channel [sta::redirect_string_end]
  }
  close $channel
  if {![regexp -line {^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)} $text -> internal switching leakage total]} {
    puts "POWER_ERROR $window: no Total line in report_power"
    exit 1
  }
  puts "POWER_WINDOW $window $internal $switching $leakage $total"
}
