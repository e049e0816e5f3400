# Synthesis of one module with gatesyn

# Read the words of the command line
set usage "gatesyn tools/synth.tcl top=NAME list=FILE.f sdc=FILE out=DIR\
 \[define=NAME\]... \[keep=MODULE\]... \[threads=N\] \[platform=DIR\] \[stages=DIR\]"
array set option {top "" list "" sdc "" out "" threads 1 platform "" stages ""}
set defines {}
set kept {}
foreach word $argv {
  if {![regexp {^([a-z]+)=(.*)$} $word -> key value]} {
    puts stderr "synth: unknown word '$word'\nusage: $usage"
    exit 2
  }
  if {$key eq "define"} {
    lappend defines $value
  } elseif {$key eq "keep"} {
    lappend kept $value
  } elseif {[info exists option($key)]} {
    set option($key) $value
  } else {
    puts stderr "synth: unknown word '$word'\nusage: $usage"
    exit 2
  }
}
foreach key {top list sdc out} {
  if {$option($key) eq ""} {
    puts stderr "synth: $key= is missing\nusage: $usage"
    exit 2
  }
}
if {$option(platform) eq ""} {
  if {![info exists env(FLOW_HOME)]} {
    puts stderr "synth: set FLOW_HOME or give platform="
    exit 2
  }
  set option(platform) [file join $env(FLOW_HOME) platforms asap7]
}
set top $option(top)
set out $option(out)
file mkdir $out

# Read the slow-corner RVT cells ahead of the macros, because the first library sets
# the time unit (ps) and the macro libraries are in ns
set lib_dir [file join $option(platform) lib NLDM]
set cell_libs {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
}
set macros {fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64}
set libs {}
foreach name $cell_libs {
  lappend libs [file join $lib_dir $name]
}
foreach macro $macros {
  lappend libs [file join $lib_dir $macro.lib]
}
puts "synth: $top: reading [llength $libs] libraries from $lib_dir"
read_liberty $libs

# Read the layout views for the wire estimate
set lef_dir [file join $option(platform) lef]
set lefs [list [file join $lef_dir asap7_tech_1x_201209.lef] [file join $lef_dir asap7sc7p5t_28_R_1x_220121a.lef]]
foreach macro $macros {
  lappend lefs [file join $lef_dir $macro.lef]
}
read_lef $lefs
flow_source [file join $option(platform) setRC.tcl]

# Bar the cells that the platform's flow bars
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $option(threads)

# Read the file list
set sources {}
set includes {}
set list_file [open $option(list)]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[regexp {^\+incdir\+(.*?)\+?$} $line -> dir]} {
    lappend includes $dir
  } else {
    lappend sources $line
  }
}
close $list_file
set read_words [list -top $top]
foreach dir $includes {
  lappend read_words -include $dir
}
foreach name $defines {
  lappend read_words -define $name
}
# Keep every register in its source polarity and the steps as hints when the
# netlist goes on to an equivalence check
set synth_words {}
if {$option(stages) ne ""} {
  set_design_rules -same_polarity
  file mkdir $option(stages)
  lappend synth_words -stages $option(stages)
}

puts "synth: $top: [llength $sources] sources, defines {$defines}"
read_rtl {*}$read_words $sources

# Keep the named modules apart so that each can be reported
if {[llength $kept] > 0} {
  set_keep_hierarchy -in_place $kept
}

read_sdc $option(sdc)

# Synthesize
set start [clock seconds]
puts "synth: $top: synthesizing on $option(threads) threads"
synthesize {*}$synth_words
puts "synth: $top: done in [expr {[clock seconds] - $start}] s"

# Write the netlist and reports
write_netlist [file join $out $top.v]
report_results > [file join $out results.txt]
report_cell_usage > [file join $out cells.txt]
report_cell_usage -flat > [file join $out cells_flat.txt]
report_estimate -path_count 4 > [file join $out paths.txt]
report_memories > [file join $out memories.txt]

# Read a report back
proc read_report {path} {
  set channel [open $path]
  set text [read $channel]
  close $channel
  return $text
}

# Take the totals from the reports
set results [read_report [file join $out results.txt]]
regexp -line {^cells (\d+)} $results -> cells
regexp -line {^registers (\d+)} $results -> registers
regexp -line {^area (\S+)} $results -> area
set macro_count 0
foreach line [split [read_report [file join $out cells_flat.txt]] "\n"] {
  if {[regexp {^\s*(\d+)\s+\S+\s+fakeregfile_} $line -> count]} {
    incr macro_count $count
  }
}

# Collect the estimated paths, the worst first
set paths {}
foreach line [split [read_report [file join $out paths.txt]] "\n"] {
  if {[regexp {^Path from (\S+) to (\S+): .* slack (\S+)$} $line -> from to slack]} {
    lappend paths [list $slack $from $to]
  }
}
set paths [lsort -real -index 0 $paths]
if {[llength $paths] == 0} {
  puts stderr "synth: $top: no timed path in the estimate"
  exit 1
}

# Write the summary that the report is assembled from
set summary [open [file join $out summary.txt] w]
puts $summary "top $top"
puts $summary "cells $cells"
puts $summary "registers $registers"
puts $summary "macros $macro_count"
puts $summary "area $area"
puts $summary "slack [lindex $paths 0 0]"
foreach path $paths {
  puts $summary "path [join $path { }]"
}
close $summary
puts "synth: $top: $cells cells, $registers registers, $macro_count macros, worst slack [lindex $paths 0 0] ps"
