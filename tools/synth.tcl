# ============================================================================
# synth.tcl : gatesyn synthesis and timing report of one block
# ============================================================================

# gatesyn tools/synth.tcl -top T -f LIST -out DIR -sdc FILE -lib FILE..
#                         [-macro_lib FILE..] [-define NAME..] [-dont_use CELL..]
#                         [-threads N] [-netlist FILE] [-fail_on_slack 0|1]
#                         [-memory_max_bits N] [-keep MODULE..] [-reset PORT..]
#                         [-stages DIR] [-seed N]

# ============================================================================
# Arguments
# ============================================================================

array set opt {top {} out {} sdc {} threads 1 seed 0 netlist {} stages {} fail_on_slack 1 memory_max_bits 4096}
set file_lists {}
set libs       {}
set macro_libs {}
set defines    {}
set dont_use   {}
set keep       {}
set resets     {}

set words $argv
while {[llength $words] > 0} {
  set words [lassign $words key value]
  switch -- $key {
    -top           { set opt(top) $value }
    -out           { set opt(out) $value }
    -sdc           { set opt(sdc) $value }
    -threads       { set opt(threads) $value }
    -seed          { set opt(seed) $value }
    -netlist       { set opt(netlist) $value }
    -stages        { set opt(stages) $value }
    -fail_on_slack { set opt(fail_on_slack) $value }
    -memory_max_bits { set opt(memory_max_bits) $value }
    -f             { lappend file_lists $value }
    -lib           { lappend libs $value }
    -macro_lib     { lappend macro_libs $value }
    -define        { lappend defines $value }
    -dont_use      { lappend dont_use $value }
    -keep          { lappend keep $value }
    -reset         { lappend resets $value }
    default        { error "synth.tcl: unknown argument $key" }
  }
}

foreach key {top out sdc} {
  if {$opt($key) eq {}} {
    error "synth.tcl: -$key is required"
  }
}
if {[llength $file_lists] == 0 || [llength $libs] == 0} {
  error "synth.tcl: at least one -f and one -lib are required"
}

# ============================================================================
# File lists
# ============================================================================

# Paths in a list count from the folder where the run starts, as with -f.
proc read_file_list {path sources includes macros} {
  upvar $sources source_list
  upvar $includes include_list
  upvar $macros macro_list
  if {![file readable $path]} {
    error "synth.tcl: cannot read file list $path"
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set pending_list 0
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      if {$pending_list} {
        read_file_list $word source_list include_list macro_list
        set pending_list 0
      } elseif {$word eq "-f" || $word eq "-F"} {
        set pending_list 1
      } elseif {[string match +incdir+* $word]} {
        foreach dir [split [string range $word 8 end] +] {
          if {$dir ne {}} { lappend include_list $dir }
        }
      } elseif {[string match +define+* $word]} {
        foreach name [split [string range $word 8 end] +] {
          if {$name ne {}} { lappend macro_list $name }
        }
      } elseif {[string match -* $word] || [string match +* $word]} {
        error "synth.tcl: $path holds an option that is not read here: $word"
      } else {
        if {![file readable $word]} {
          error "synth.tcl: $path names a missing source $word"
        }
        lappend source_list $word
      }
    }
  }
}

set sources  {}
set includes {}
foreach list_file $file_lists {
  read_file_list $list_file sources includes defines
}

# ============================================================================
# Libraries and settings
# ============================================================================

set_thread_count $opt(threads)

# the first library sets the units, the macros come last
foreach lib [concat $libs $macro_libs] {
  if {![file readable $lib]} {
    error "synth.tcl: cannot read library $lib"
  }
  read_liberty $lib
}

if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}

# arrays in flops, as the layout flow allows them
set_memory_limit $opt(memory_max_bits)

# registers keep their polarity, so the netlist pairs with the RTL
set_design_rules -same_polarity

if {[llength $resets] > 0} {
  set_reset_inputs $resets
}

# a repeated block is built once and placed in every instance
if {[llength $keep] > 0} {
  set_keep_hierarchy -ports {*}$keep
}

# ============================================================================
# Design
# ============================================================================

set read_words [list -top $opt(top)]
foreach dir [lsort -unique $includes] {
  lappend read_words -include $dir
}
foreach name [lsort -unique $defines] {
  lappend read_words -define $name
}
read_rtl {*}$read_words $sources

read_sdc $opt(sdc)

# The seed fixes the order in which gatesyn meets the gates, and with it the
# cells of one text. Inner stages guide the equivalence check and leave the
# netlist as it is.
if {$opt(stages) ne {}} {
  file delete -force $opt(stages)
  synthesize -seed $opt(seed) -stages $opt(stages)
} else {
  synthesize -seed $opt(seed)
}

# ============================================================================
# Reports
# ============================================================================

file mkdir $opt(out)

report_results                                   > $opt(out)/results.rpt
report_estimate -path_count 4                    > $opt(out)/estimate.rpt
report_checks -path_count 50                     > $opt(out)/paths.rpt
report_checks -path_count 100000 -format end -slack_max 0 > $opt(out)/failing_ends.rpt
report_cell_usage                                > $opt(out)/cells.rpt
report_memories                                  > $opt(out)/memories.rpt

set wns   [worst_slack -max]
if {$wns >= 1e29} {
  error "synth.tcl: no path of $opt(top) was timed"
}
set tns   [total_negative_slack -max]
set macros [llength [get_cells -filter "is_macro == true" *]]

# cells and area as report_results gives them
set cells {}
set area  {}
set channel [open $opt(out)/results.rpt r]
foreach line [split [read $channel] "\n"] {
  regexp {^cells ([0-9]+)$} $line -> cells
  regexp {^area ([0-9.]+)$} $line -> area
}
close $channel
if {$cells eq {} || $area eq {}} {
  error "synth.tcl: results.rpt of $opt(top) lacks cells or area"
}

# worst slack of the layout estimate, the figure behind FLOW-040
set estimate_wns {}
set channel [open $opt(out)/estimate.rpt r]
foreach line [split [read $channel] "\n"] {
  if {[regexp {^Path from .* slack (-?[0-9.]+)$} $line -> slack]} {
    if {$estimate_wns eq {} || $slack < $estimate_wns} {
      set estimate_wns $slack
    }
  }
}
close $channel
if {$estimate_wns eq {}} {
  error "synth.tcl: the layout estimate of $opt(top) holds no timed path"
}

set summary [open $opt(out)/summary.rpt w]
puts $summary [format "%-12s %s" top $opt(top)]
puts $summary [format "%-12s %s" period [get_property [get_clocks clk_i] period]]
puts $summary [format "%-12s %.1f" wns $wns]
puts $summary [format "%-12s %.1f" tns $tns]
puts $summary [format "%-12s %.1f" estimate_wns $estimate_wns]
puts $summary [format "%-12s %d" cells $cells]
puts $summary [format "%-12s %d" macros $macros]
puts $summary [format "%-12s %.2f" area $area]
close $summary

if {$opt(netlist) ne {}} {
  write_netlist $opt(netlist)
}

puts "synth.tcl: $opt(top) wns $wns tns $tns estimate_wns $estimate_wns cells $cells macros $macros area [format %.2f $area]"

if {$opt(fail_on_slack) && $wns < 0} {
  puts "synth.tcl: $opt(top) misses the clock by [expr {-$wns}]"
  exit 1
}
