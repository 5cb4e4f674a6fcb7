# gatesyn script: one top for ASAP7 at the slow corner, with a timing and
# area report for every unit that syn/units.tsv names.
#
#   gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR THREADS PLATFORM_DIR UNIT_MAP

if {[llength $argv] != 7} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR THREADS PLATFORM_DIR UNIT_MAP"
  exit 2
}
lassign $argv top file_list sdc out_dir threads platform unit_map
file mkdir $out_dir

# File lists: sources, -f/-F lists, +define+ and +incdir+
proc read_file_list {path files_var defines_var includes_var} {
  upvar $files_var files $defines_var defines $includes_var includes
  set base [file dirname [file normalize $path]]
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    set words [regexp -all -inline {\S+} $line]
    for {set i 0} {$i < [llength $words]} {incr i} {
      set word [lindex $words $i]
      if {$word eq "-F"} {
        incr i
        read_file_list [file join $base [lindex $words $i]] files defines includes
      } elseif {$word eq "-f"} {
        incr i
        read_file_list [lindex $words $i] files defines includes
      } elseif {[string match "+define+*" $word]} {
        foreach define [lrange [split $word +] 2 end] {
          if {$define ne ""} {lappend defines $define}
        }
      } elseif {[string match "+incdir+*" $word]} {
        foreach dir [lrange [split $word +] 2 end] {
          if {$dir ne ""} {lappend includes [file join $base $dir]}
        }
      } else {
        lappend files [file join $base $word]
      }
    }
  }
}

set files {}
set defines {}
set includes {}
read_file_list $file_list files defines includes

# Units: name and the instance path that holds it, first match wins
set units {}
set channel [open $unit_map r]
foreach line [split [read $channel] "\n"] {
  if {[regexp {^\s*(#|$)} $line]} {continue}
  lassign [regexp -all -inline {\S+} $line] name module pattern
  lappend units [list $name $pattern $module]
}
close $channel
if {[llength $units] == 0} {
  puts stderr "no units in $unit_map"
  exit 1
}

proc unit_of {name} {
  foreach unit $::units {
    if {[regexp -- [lindex $unit 1] $name]} {return [lindex $unit 0]}
  }
  return ""
}

# Slow corner, RVT, as the platform's WC corner; macros last because the
# first library sets the time unit
set lib_dir $platform/lib/NLDM
foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty $lib_dir/$lib
}
set macro_libs [lsort [concat [glob $lib_dir/fakeram7_*.lib] [glob $lib_dir/fakeregfile_*.lib]]]
foreach lib $macro_libs {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lef [lsort [concat [glob $platform/lef/fakeram7_*.lef] [glob $platform/lef/fakeregfile_*.lef]]] {
  read_lef $lef
}

set_thread_count $threads
set_design_rules -same_polarity

# Units stay modules, each built in its place with the times of the whole
# design, so that area and paths can be told apart by unit
foreach unit $units {
  set module [lindex $unit 2]
  if {$module ne $top} {set_keep_hierarchy -in_place $module}
}

# Fan-out trees, those to register and macro data pins too, are built here
# and not left to placement, so that the paths below are timed on the
# netlist as written. Paths between registers are built 10% faster than the
# layout estimate asks, since the reports time the netlist before repair.
set_layout_estimate -figures {hand_over 0 pin_trees 4 derate 0.1}

set options [list -top $top]
foreach define $defines {lappend options -define $define}
foreach dir $includes {lappend options -include $dir}
read_rtl {*}$options {*}$files

read_sdc $sdc
synthesize

# Whole design
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_checks -slack_max 0 -path_count 200 -format end > $out_dir/failing.txt
write_netlist $out_dir/$top.v

# Endpoints by unit: register data pins, macro input pins and output ports
set unit_names {}
foreach unit $units {
  set name [lindex $unit 0]
  if {[lsearch -exact $unit_names $name] < 0} {lappend unit_names $name}
  set ends($name) {}
  set registers($name) 0
  set macros($name) 0
}

set unassigned 0
foreach pin [all_registers -data_pins] {
  set unit [unit_of [get_full_name $pin]]
  if {$unit eq ""} {incr unassigned; continue}
  lappend ends($unit) $pin
}
foreach cell [get_cells -filter "is_macro == true" *] {
  set unit [unit_of [get_full_name $cell]]
  if {$unit eq ""} {incr unassigned; continue}
  incr macros($unit)
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    lappend ends($unit) $pin
  }
}
foreach port [all_outputs] {
  set unit [unit_of [get_full_name $port]]
  if {$unit eq ""} {incr unassigned; continue}
  lappend ends($unit) $port
}
foreach cell [all_registers -cells] {
  set unit [unit_of [get_full_name $cell]]
  if {$unit ne ""} {incr registers($unit)}
}

# One block per unit, read by tools/synth_table.py
set channel [open $out_dir/units.txt w]
puts $channel "# units of $top, endpoints assigned by instance path"
puts $channel "unassigned $unassigned"
close $channel
foreach name $unit_names {
  set channel [open $out_dir/units.txt a]
  puts $channel "unit $name"
  puts $channel "module [lindex [lsearch -inline -index 0 $units $name] 2]"
  puts $channel "registers $registers($name)"
  puts $channel "macros $macros($name)"
  puts $channel "endpoints [llength $ends($name)]"
  close $channel
  if {[llength $ends($name)] > 0} {
    report_checks -to $ends($name) -path_count 1 -digits 1 >> $out_dir/units.txt
  }
  set channel [open $out_dir/units.txt a]
  puts $channel "end $name"
  close $channel
}
