# Synthesis of one top

# Read the options
array set opt {-lefs {} -dont_use {} -threads 8 -keep {} -stages {}}
foreach {key value} $argv {
  set opt($key) $value
}
foreach key {-top -out -flist -sdc -libs} {
  if {![info exists opt($key)]} {
    error "synth.tcl: $key is missing"
  }
}
set top $opt(-top)
set out $opt(-out)
file mkdir $out

# Read the file list
proc read_list {flist} {
  set fh [open $flist r]
  set text [read $fh]
  close $fh
  set files {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    foreach word [regexp -all -inline {\S+} $line] {
      if {[string match {[-+]*} $word]} {
        error "synth.tcl: $flist: option $word is not read here"
      }
      lappend files $word
    }
  }
  return $files
}

proc in_folders {file folders} {
  foreach folder $folders {
    if {[string match "$folder/*" $file]} {
      return 1
    }
  }
  return 0
}

# Pick the sources. A unit reads only rtl/common and its own folders, so that
# it builds while other units are still being written.
set listed [read_list $opt(-flist)]
set unlisted {}
if {[llength $opt(-keep)] == 0} {
  set sources $listed
} else {
  set folders [concat rtl/common $opt(-keep)]
  set packages {}
  set modules {}
  foreach file $listed {
    if {[in_folders $file $folders]} {
      if {[string match *_pkg.sv $file]} {
        lappend packages $file
      } else {
        lappend modules $file
      }
    }
  }

  # Add unit files that the list does not name yet, packages first
  foreach folder $opt(-keep) {
    foreach file [lsort [glob -nocomplain -directory $folder *.sv]] {
      if {[lsearch -exact $listed $file] < 0} {
        lappend unlisted $file
        if {[string match *_pkg.sv $file]} {
          lappend packages $file
        } else {
          lappend modules $file
        }
      }
    }
  }
  set sources [concat $packages $modules]
}

# Keep the list of sources, for the reference of an equivalence check
set fh [open $out/sources.f w]
puts $fh [join $sources "\n"]
close $fh

# Set up libraries and rules
read_liberty $opt(-libs)
if {[llength $opt(-lefs)] > 0} {
  read_lef $opt(-lefs)
}
if {[llength $opt(-dont_use)] > 0} {
  set_dont_use $opt(-dont_use)
}
set_thread_count $opt(-threads)
set_design_rules -same_polarity
set_reset_inputs rst_n

# Build
puts "synthesizing $top from [llength $sources] sources"
read_rtl -top $top $sources
read_sdc $opt(-sdc)
set build [list -removed $out/removed_registers.txt]
if {$opt(-stages) ne ""} {
  lappend build -stages $opt(-stages)
}
synthesize {*}$build

# Write netlist and reports
puts "writing the netlist and reports to $out"
write_netlist $out/$top.v
report_results > $out/results.txt
report_checks -path_count 1 > $out/worst_path.txt
report_checks -path_count 20 -format end > $out/endpoints.txt
report_estimate -path_count 2 > $out/estimate.txt
report_checks -path_count 1 -to [all_registers -async_pins] > $out/recovery.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt

proc read_text {path} {
  set fh [open $path r]
  set text [read $fh]
  close $fh
  return $text
}

# Find the worst path and the cells on it
set path_text [read_text $out/worst_path.txt]
set start none
set end none
regexp {Startpoint ([^\s,]+)} $path_text -> start
regexp {Endpoint ([^\s,]+)} $path_text -> end
set path_cells {}
foreach {-> cell} [regexp -all -inline {\-> \S+ \(([^)]+)\)} $path_text] {
  lappend path_cells [regsub {_ASAP7_75t_[A-Z]+$} $cell {}]
}
set kinds {}
foreach cell [lsort -unique $path_cells] {
  lappend kinds [list $cell [llength [lsearch -all -exact $path_cells $cell]]]
}
set kinds [lsort -integer -decreasing -index 1 $kinds]
set logic {}
foreach kind [lrange $kinds 0 5] {
  lappend logic "[lindex $kind 0] x[lindex $kind 1]"
}

# Take the latest path of the layout estimate
set estimate none
set estimate_path none
set pattern {Path from (\S+) to (\S+): [^\n]*slack (-?[0-9.]+)}
foreach {-> from to value} [regexp -all -inline $pattern [read_text $out/estimate.txt]] {
  if {$estimate eq "none" || $value < $estimate} {
    set estimate $value
    set estimate_path "$from to $to"
  }
}

# Take the recovery slack of the reset release at the asynchronous pins
set recovery none
regexp {(-?[0-9.]+)\s+slack} [read_text $out/recovery.txt] -> recovery
if {$recovery eq "none"} {
  error "synth.tcl: no recovery check in $out/recovery.txt"
}

# Count the macros
set macros {}
foreach cell [get_cells -filter "is_macro==true"] {
  lappend macros [get_property $cell ref_name]
}
set macro_counts {}
foreach name [lsort -unique $macros] {
  lappend macro_counts "$name x[llength [lsearch -all -exact $macros $name]]"
}
if {[llength $macro_counts] == 0} {
  set macro_counts none
}

# Judge the clock by the layout estimate, which counts wires, clock tree and
# port buffers. The ideal-clock slack can be slightly negative where the
# estimate meets the clock, because spare time is traded for area.
set slack [worst_slack -max]
set status met
if {$estimate ne "none" && $estimate < 0} {
  set status missed
} elseif {$slack < 0} {
  set status marginal
}

# Write the summary
set results [read_text $out/results.txt]
regexp {cells (\d+)} $results -> cells
regexp {registers (\d+)} $results -> registers
regexp {area ([0-9.]+)} $results -> area
set macro_area 0.0
foreach cell [get_cells -filter "is_macro==true"] {
  set macro_area [expr {$macro_area + [get_property $cell area]}]
}
if {$estimate ne "none"} {
  set estimate [format %.0f $estimate]
}
set lines [list \
  top $top \
  status $status \
  cells $cells \
  registers $registers \
  area_um2 [format %.1f $area] \
  macro_area_um2 [format %.1f $macro_area] \
  slack_ps [format %.0f $slack] \
  start $start \
  end $end \
  path_cells "[llength $path_cells] ([join $logic {, }])" \
  estimate_ps $estimate \
  estimate_path $estimate_path \
  recovery_ps [format %.0f $recovery] \
  macros [join $macro_counts {, }]]
if {[llength $unlisted] > 0} {
  lappend lines unlisted [join $unlisted { }]
}
set fh [open $out/summary.txt w]
foreach {key value} $lines {
  puts $fh [format {%-15s %s} $key $value]
}
close $fh
puts [read_text $out/summary.txt]
