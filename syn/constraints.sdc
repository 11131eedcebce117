set clk_name core_clock
set clk_port_name clk_i
set clk_period 1876

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# PORT DELAYS
# The peers launch and capture on the same clock. Each side of a port takes
# at most 20 % of the period, and at least 5 % for the hold checks.
set io_max [expr {round($clk_period * 0.20)}]
set io_min [expr {round($clk_period * 0.05)}]
set non_clock_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max -clock $clk_name $non_clock_inputs
set_input_delay -min $io_min -clock $clk_name $non_clock_inputs
set_output_delay -max $io_max -clock $clk_name [all_outputs]
set_output_delay -min $io_min -clock $clk_name [all_outputs]

# RESET
# At the top level rst_ni asserts asynchronously and is released through the
# two-flop synchronizer, so its path into the synchronizer is not timed. A unit
# laid out on its own gets the synchronized reset, whose release is timed like
# any other input.
if {$::env(DESIGN_NAME) eq "amu_top"} {
  set_false_path -from [get_ports rst_ni]
}

# INNER UNITS
# Laid out alone, an inner unit sees its inputs at ports. In the top level most
# of them are launched by a flop on the same clock tree, so their hold window
# starts at the tree's insertion delay, and their minimum delay is referenced
# to a clock pin inside the unit (a line store macro in the datapath block).
# OpenSTA keeps one reference pin per port and clock, so their maximum delay
# goes on a virtual clock of the same period to stay at the ideal edge.
#
# The inputs listed in chip_inputs are wired from the chip ports, directly or
# through the port logic without a flop, so the peer launches them at the ideal
# edge. They keep the port delays set above.
set chip_inputs [dict create \
  amu_ingress {fab_req_flit_i* tail_push_i} \
  amu_coh_req {home_gnt_valid_i home_gnt_flit_i* gnt_take_i home_rsp_flit_i* rsp_take_i} \
  amu_sync {setup_i*}]

if {$::env(DESIGN_NAME) ni {amu_top amu_always_on}} {
  if {$::env(DESIGN_NAME) eq "amu_datapath"} {
    set reference_pin [get_pins -quiet \
      {u_line_store.g_bank\[0\].u_bank.g_macro.g_row\[0\].g_col\[0\].u_macro/wclk}]
  } else {
    set reference_pin [lindex [all_registers -clock_pins] 0]
  }

  set unit_inputs $non_clock_inputs
  if {[dict exists $chip_inputs $::env(DESIGN_NAME)]} {
    set patterns [dict get $chip_inputs $::env(DESIGN_NAME)]
    foreach pattern $patterns {
      if {[llength [get_ports -quiet $pattern]] == 0} {
        error "$::env(DESIGN_NAME): no port matches $pattern"
      }
    }
    set unit_inputs {}
    foreach port $non_clock_inputs {
      set name [get_full_name $port]
      set from_chip 0
      foreach pattern $patterns {
        if {[string match $pattern $name]} {
          set from_chip 1
        }
      }
      if {!$from_chip} {
        lappend unit_inputs $port
      }
    }
  }

  if {[llength $reference_pin] != 1 || [llength $unit_inputs] == 0} {
    error "$::env(DESIGN_NAME): no clock pin to reference the unit inputs to"
  }

  create_clock -name core_clock_ideal -period $clk_period
  set_input_delay -max $io_max -clock core_clock_ideal $unit_inputs
  set_input_delay -min $io_min -clock $clk_name -reference_pin $reference_pin \
    -add_delay $unit_inputs
}
