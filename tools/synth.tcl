# OPTIONS
set options [dict create -top tcr_top -threads 1 -goal balanced -effort medium]
foreach {name value} $argv {
  if {$name ni {-f -sdc -out -platform -top -threads -goal -effort}} {
    error "synth.tcl: unknown word $name"
  }
  dict set options $name $value
}
foreach name {-f -sdc -out -platform} {
  if {![dict exists $options $name]} {
    error "synth.tcl: $name is missing"
  }
}
set out [dict get $options -out]
set platform [dict get $options -platform]
set top [dict get $options -top]
file mkdir $out

# UNITS
# Each unit keeps its own module, so cells and paths can be told apart by the
# instance name in front of the first slash.
switch $top {
  tcr_top {
    set units {
      u_itr    tcr_itr
      u_eq     tcr_eq
      u_det    tcr_det
      u_sync   tcr_sync
      u_moddec tcr_moddec
      u_rsdec  tcr_rsdec
      u_regs   tcr_regs
    }
  }
  tcr_retry_top {
    set units {
      u_capture tcr_retry_capture
      u_rank    tcr_retry_rank
      u_sched   tcr_retry_sched
      u_out     tcr_retry_out
      u_regs    tcr_retry_regs
    }
  }
  tcr_servo_top {
    set units {
      u_phase  tcr_servo_phase
      u_corr   tcr_servo_corr
      u_bits   tcr_servo_bits
      u_cordic tcr_servo_cordic
      u_seq    tcr_servo_seq
      u_pes    tcr_servo_pes
      u_regs   tcr_servo_regs
    }
  }
  default {
    error "synth.tcl: no unit list for $top"
  }
}

# LIBRARIES
# The standard cells come first because the first library sets the time unit
# (ps). The macro views are in ns and must follow them.
set lib_dir $platform/lib/NLDM
foreach name {
  AO_RVT_SS_nldm_211120.lib.gz
  INVBUF_RVT_SS_nldm_220122.lib.gz
  OA_RVT_SS_nldm_211120.lib.gz
  SEQ_RVT_SS_nldm_220123.lib
  SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty $lib_dir/asap7sc7p5t_$name
}
read_liberty $lib_dir/fakeram_256x128.lib
read_liberty $lib_dir/fakeram7_64x256.lib

# Same barred cells as the platform's layout flow
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

read_lef -tech $platform/lef/asap7_tech_1x_201209.lef
read_lef -library $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef

# SETTINGS
set_thread_count [dict get $options -threads]
set_keep_hierarchy {*}[dict values $units]
set_design_rules -same_polarity -no_loops
set_reset_inputs rst_n

# DESIGN
set list_file [open [dict get $options -f]]
set sources {}
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
    lappend sources $line
  }
}
close $list_file

read_rtl -top $top {*}$sources
read_sdc [dict get $options -sdc]

# The stages guide the equivalence check of the routed netlist.
synthesize -goal [dict get $options -goal] -effort [dict get $options -effort] -stages $out/stages

# DESIGN REPORTS
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 50 -format end > $out/endpoints.txt
write_netlist $out/$top.v

# The elaboration check refuses latches already, so one here means that
# synthesis made it.
set latches [all_registers -level_sensitive -cells]
if {[llength $latches] > 0} {
  puts "synth.tcl: [llength $latches] latches, such as [get_full_name [lindex $latches 0]]"
  exit 1
}

# PER UNIT
proc tally_get {key default} {
  upvar tally tally
  if {[dict exists $tally $key]} {
    return [dict get $tally $key]
  }
  return $default
}

proc unit_of {name} {
  set cut [string first / $name]
  if {$cut < 0} {
    return top
  }
  return [string range $name 0 [expr {$cut - 1}]]
}

set tally [dict create]
foreach cell [get_cells *] {
  set unit [unit_of [get_full_name $cell]]
  dict incr tally $unit,cells
  dict set tally $unit,area [expr {[tally_get $unit,area 0.0] + [get_property $cell area]}]
}
foreach cell [all_registers -cells] {
  if {![get_property $cell is_macro]} {
    dict incr tally [unit_of [get_full_name $cell]],flops
  }
}

# Endpoints are flop and macro data pins, and outputs for the top.
set worst [dict create]
proc note_endpoint {pin unit} {
  upvar worst worst
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    return
  }
  if {![dict exists $worst $unit] || $slack < [lindex [dict get $worst $unit] 1]} {
    dict set worst $unit [list $pin $slack]
  }
}
foreach pin [all_registers -data_pins] {
  note_endpoint $pin [unit_of [get_full_name $pin]]
}
# The servo demodulator has no macro, and an empty search is an error.
set macros {}
if {$top ne "tcr_servo_top"} {
  set macros [get_cells -filter "is_macro==1" *]
}
foreach macro $macros {
  foreach pin [get_pins -of_objects $macro -filter "direction==input"] {
    note_endpoint $pin [unit_of [get_full_name $pin]]
  }
}
foreach port [all_outputs] {
  note_endpoint $port top
}

set summary [open $out/units.txt w]
puts $summary [format "%-9s %7s %6s %10s %8s %6s  %s" unit cells flops area slack depth "worst path"]
set total_cells 0
set total_flops 0
set total_area 0.0
foreach unit [concat [dict keys $units] top] {
  set cells [tally_get $unit,cells 0]
  set flops [tally_get $unit,flops 0]
  set area [tally_get $unit,area 0.0]
  incr total_cells $cells
  incr total_flops $flops
  set total_area [expr {$total_area + $area}]
  if {![dict exists $worst $unit]} {
    puts $summary [format "%-9s %7d %6d %10.1f %8s %6s  %s" $unit $cells $flops $area - - "no timed endpoint"]
    continue
  }
  lassign [dict get $worst $unit] pin slack
  set end [get_full_name $pin]
  set path_file $out/path_$unit.txt
  report_checks -to $pin -format full > $path_file

  # Depth counts the cells that the path passes after the launch.
  set path_text [open $path_file]
  set lines [split [read $path_text] "\n"]
  close $path_text
  set start ""
  set depth 0
  foreach line $lines {
    if {[regexp {^Startpoint (\S+),} $line -> start]} {
      continue
    }
    if {[string match "*arrival at*" $line]} {
      break
    }
    if {[string match "* -> *" $line]} {
      incr depth
    }
  }
  if {[string match -nocase "*/clk" $start]} {
    incr depth -1
  }
  puts $summary [format "%-9s %7d %6d %10.1f %8.1f %6d  %s -> %s" \
                   $unit $cells $flops $area $slack $depth $start $end]
}
puts $summary [format "%-9s %7d %6d %10.1f" total $total_cells $total_flops $total_area]
close $summary
