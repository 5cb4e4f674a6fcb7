# laypnr script: checks that the constraints give every data port of the
# synthesized netlist both a minimum and a maximum delay, and reports the
# shortest and longest paths through the ports at the slow corner.
#
#   laypnr -exit tools/port_check.tcl   with TOP NETLIST SDC OUT_DIR PLATFORM_DIR in the environment
#   (PORT_CHECK_TOP, PORT_CHECK_NETLIST, PORT_CHECK_SDC, PORT_CHECK_OUT, PORT_CHECK_PLATFORM)

foreach name {TOP NETLIST SDC OUT PLATFORM} {
  if {![info exists ::env(PORT_CHECK_$name)]} {
    puts stderr "port_check: PORT_CHECK_$name is not set"
    exit 2
  }
  set [string tolower $name] $::env(PORT_CHECK_$name)
}
# Ports that the constraints leave without delays on purpose: the clock, and
# the reset, which only the synchronizer's asynchronous pins read
set exempt {clk_i rst_ni}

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
foreach lib [lsort [concat [glob $lib_dir/fakeram7_*.lib] [glob $lib_dir/fakeregfile_*.lib]]] {
  read_liberty $lib
}
read_verilog $netlist
link_design $top
read_sdc $sdc
file mkdir $out

# Delays as the timer holds them, one line a port and bound
write_sdc $out/ports_applied.sdc
set channel [open $out/ports_applied.sdc r]
set text [read $channel]
close $channel
foreach line [split $text "\n"] {
  if {[regexp {^set_(input|output)_delay\s+\S+\s.*-(min|max)\s.*get_ports \{([^\}]+)\}} $line -> kind bound ports]} {
    foreach port $ports {
      set delay($kind,$bound,$port) 1
    }
  }
}

set missing {}
set checked 0
foreach {kind ports} [list input [all_inputs] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    regsub {\[\d+\]$} $name {} base
    if {[lsearch -exact $exempt $base] >= 0} {continue}
    incr checked
    foreach bound {min max} {
      if {![info exists delay($kind,$bound,$name)]} {
        lappend missing "$kind $bound $name"
      }
    }
  }
}

set channel [open $out/ports.txt w]
puts $channel "ports checked $checked"
puts $channel "delays missing [llength $missing]"
foreach line [lrange $missing 0 49] {
  puts $channel "missing $line"
}
close $channel

report_checks -path_delay min -from [all_inputs] -format full > $out/ports_min_in.txt
report_checks -path_delay min -to [all_outputs] -format full > $out/ports_min_out.txt
report_checks -path_delay max -from [all_inputs] -format full > $out/ports_max_in.txt

if {$checked == 0 || [llength $missing] > 0} {
  puts stderr "port_check: [llength $missing] of [expr {2 * $checked}] port delays missing (see $out/ports.txt)"
  exit 1
}
puts "port_check: $checked ports, each with a minimum and a maximum delay"
