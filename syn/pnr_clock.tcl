# ============================================================================
# pnr_clock.tcl : fast-corner clock arrival of one routed block
# ============================================================================

# Only the fast corner is read. With both corners, OpenSTA takes the pin
# capacitances and the internal clock latency of a part read as a macro from
# the library read first, the slow one, even at the fast scene.
set ::env(CORNERS) fast

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# ----------------------------------------------------------------------------
# Insertion delay of the port bounds
# ----------------------------------------------------------------------------

set sdc  [open $::env(SDC_FILE)]
set text [read $sdc]
close $sdc
set found [regexp -all -inline -line {^\s*set\s+insertion_fast\s+(\S+)\s*$} $text]
if { [llength $found] != 2 || ![string is double -strict [lindex $found 1]] } {
  error "no single numeric insertion_fast in $::env(SDC_FILE)"
}
set insertion_fast [lindex $found 1]

# ----------------------------------------------------------------------------
# Clock latency at the fast corner
# ----------------------------------------------------------------------------

# Only rising-edge latencies are kept, because every register and SRAM macro
# launches and captures on the rising edge. A register on the falling edge
# would be missed, so it stops the step.
set falling [llength [all_registers -fall_clock [all_clocks]]]
if { $falling > 0 } {
  error "$falling registers on the falling clock edge"
}

# The internal latency of a part read as a macro is the clock tree delay of
# its timing model, so the registers inside the part are counted.
sta::redirect_string_begin
report_clock_latency -scenes fast -include_internal_latency -digits 4
set latency_report [sta::redirect_string_end]

# Every other line of the report must have one of these forms
set number {-?[0-9]+\.[0-9]+}
set known  [list {^$} {^Clock \S+$} {^ +min +max$} {^-+$} \
  "^ *$number +$number source latency\$" \
  "^ +$number network latency .+\$" \
  "^ *$number +$number internal clock latency\$" \
  "^ +$number skew\$"]

set edge         ""
set earliest     ""
set latest       ""
set section_pin  ""
set earliest_pin ""
foreach line [split $latency_report "\n"] {
  if { [regexp {^(rise|fall) -> (rise|fall)$} $line -> edge] } {
    continue
  }
  if { [regexp "^ *($number) +($number) latency\$" $line -> low high] } {
    if { $edge eq "rise" } {
      if { $earliest eq "" || $low < $earliest } {
        set earliest     $low
        set earliest_pin $section_pin
      }
      if { $latest eq "" || $high > $latest } {
        set latest $high
      }
    }
    continue
  }
  if { [regexp "^ *$number {2,}network latency (.+)\$" $line -> name] } {
    set section_pin $name
    continue
  }
  set matched 0
  foreach pattern $known {
    if { [regexp $pattern $line] } {
      set matched 1
      break
    }
  }
  if { !$matched } {
    error "unparsed line in report_clock_latency: $line"
  }
}
if { $earliest eq "" } {
  error "no rising-edge clock latency at the fast corner"
}

set out [open $::env(REPORTS_DIR)/pbd_clock.rpt w]
puts $out [format "clock fast earliest %.4f latest %.4f insertion_fast %.4f pin %s" \
  $earliest $latest $insertion_fast $earliest_pin]
close $out
