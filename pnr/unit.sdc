# Lancelet-CRI unit constraints for layout (ASAP7, picoseconds)

set clock_period 2220
set clock_uncertainty 60
set input_min 40
set output_min 40

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

# Port budgets
# Each entry is the maximum delay outside the unit at a group of ports: the
# input delay of an input, the output delay of an output. On every link
# between two units the output delay of one and the input delay of the other
# add up to at least the period less the uncertainty (2,160 ps), so the
# sender's and the receiver's share together fit one cycle. Where a path runs
# from an input to an output of one unit, the two delays leave that unit its
# own share. The cluster's own ports keep 600 ps on each side.
set external 600

set budgets [dict create]

dict set budgets lnc_ring_stop {
  slot_i           560
  bypass_i         560
  cmd_i            1240
  insert_data_i    1240
  take_i           1240
  slot_o           1600
  view_o           1680
  view_data_o      1680
  link_view_o      1440
  link_view_data_o 1440
  events_o         300
}

dict set budgets lnc_ring_master {
  slot_i       560
  slot_o       1600
  ring_ready_o 1600
  events_o     300
}

dict set budgets lnc_node {
  view_i        720
  view_data_i   720
  ready_i       660
  rt_cfg_i      560
  power_i       560
  cmd_o         920
  insert_data_o 920
  take_o        920
  power_o       300
  events_o      300
}

dict set budgets lnc_home {
  view_i        480
  view_data_i   480
  cmd_o         920
  insert_data_o 920
  take_o        920
  init_done_o   1600
  events_o      300
}

dict set budgets lnc_io_bridge {
  view_i        480
  view_data_i   480
  ready_i       660
  rt_cfg_i      560
  cmd_o         920
  insert_data_o 920
  take_o        920
  events_o      300
}

dict set budgets lnc_power {
  down_i      560
  reset_i     560
  status_i    1860
  ctrl_o      1600
  node_rst_no 1600
  report_o    300
}

dict set budgets lnc_regs {
  node_events_i     1860
  ring_events_i     1860
  stop_events_i     1860
  home_events_i     1860
  bridge_events_i   1860
  power_report_i    1860
  node_power_down_o 1600
  node_reset_o      1600
  rt_cfg_o          1600
}

# The link view's valid and parity flags come through the stop's header
# parity tree, so they get a later budget than its header and data, which
# pass straight through. These are the two top bits of the view.
set late_view_bits 1120
set late_node_view_bits 1040

# Every data port starts at the external budget. The unit is the flow's
# top module.
set design $::env(DESIGN_NAME)
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -all -inline -not -exact $data_inputs [get_ports rst_ni]]

set_input_delay -clock clk -max $external $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $external [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Then the ports that face another unit
if {[dict exists $budgets $design]} {
  dict for {group delay} [dict get $budgets $design] {
    set ports [get_ports ${group}*]
    if {[llength $ports] == 0} {
      error "unit.sdc: $design has no port $group"
    }
    if {[string match *_i $group]} {
      set_input_delay -clock clk -max $delay $ports
    } else {
      set_output_delay -clock clk -max $delay $ports
    }
  }
}

proc top_bits {group count} {
  set width [llength [get_ports ${group}*]]
  set bits {}
  for {set bit [expr {$width - $count}]} {$bit < $width} {incr bit} {
    lappend bits [get_ports "${group}\[$bit\]"]
  }
  return $bits
}

if {$design eq "lnc_ring_stop"} {
  set_output_delay -clock clk -max $late_view_bits [top_bits link_view_o 2]
}
if {$design eq "lnc_node"} {
  set_input_delay -clock clk -max $late_node_view_bits [top_bits view_i 2]
}
