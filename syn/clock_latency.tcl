# ============================================================================
# clock_latency.tcl : procedures shared by cts_clock_delay.tcl and
# pnr_clock.tcl
# ============================================================================

# The insertion delay that the port bounds of pbd.sdc assume
proc ::pbd_insertion_fast { sdc_file } {
  set sdc  [open $sdc_file]
  set text [read $sdc]
  close $sdc
  set found [regexp -all -inline -line {^\s*set\s+insertion_fast\s+(\S+)\s*$} $text]
  if { [llength $found] != 2 || ![string is double -strict [lindex $found 1]] } {
    error "no single numeric insertion_fast in $sdc_file"
  }
  return [lindex $found 1]
}

# Earliest and latest rising-edge clock arrival at a register or SRAM macro
# at the fast scene, and the pin of the earliest, as a list of three.
#
# Only rising-edge latencies are kept, because every register and SRAM macro
# launches and captures on the rising edge. A register on the falling edge
# would be missed, so it stops the step. The internal latency of a part read
# as a macro is the clock tree delay of its timing model, so the registers
# inside the part are counted. Every line of the report must parse.
proc ::pbd_fast_clock_latency { } {
  set falling [llength [all_registers -fall_clock [all_clocks]]]
  if { $falling > 0 } {
    error "$falling registers on the falling clock edge"
  }

  sta::redirect_string_begin
  report_clock_latency -scenes fast -include_internal_latency -digits 4
  set latency_report [sta::redirect_string_end]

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
  return [list $earliest $latest $earliest_pin]
}
