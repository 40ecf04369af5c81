source $::env(SCRIPTS_DIR)/load.tcl

# final layout by default, or an earlier stage (PNR_STAGE=3_place)
set stage 6_final
if { [info exists ::env(PNR_STAGE)] } {
  set stage $::env(PNR_STAGE)
}
load_design $stage.odb $stage.sdc

# the floorplan stage has no placement and is timed without wire load
set spef $::env(RESULTS_DIR)/$stage.spef
if { [file exists $spef] } {
  set_propagated_clock [all_clocks]
  read_spef $spef
} elseif { $stage == "6_final" || $stage == "5_1_grt" } {
  set_propagated_clock [all_clocks]
  estimate_parasitics -global_routing
} elseif { $stage != "2_floorplan" } {
  estimate_parasitics -placement
}

# signal nets with two or more pins and no wire
if { $stage == "6_final" } {
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
      continue
    }
    if { [$net getITermCount] + [$net getBTermCount] >= 2 && [$net getWire] == "NULL" } {
      incr unrouted
    }
  }
  puts "unrouted nets: $unrouted"
}

# worst setup and hold path per corner
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    puts "== corner $corner $delay"
    report_checks -path_delay $delay -scenes $corner -group_path_count 1 -format full
  }
}

# paths named in the known issues, in the designs that hold them
if { [llength [get_ports -quiet phyupd_ack]] > 0 } {
  foreach corner $::env(CORNERS) {
    puts "== path phyupd_ack $corner max"
    report_checks -path_delay max -scenes $corner -from [get_ports phyupd_ack] -format full
  }
}

# Synthesis moves the read pointer into the entry array's read port as a
# second register on the same next-value nets, and only that copy drives the
# head, so the head is taken as every flop loaded from those nets.
set head {}
foreach pointer [get_cells -hierarchical -filter "ref_name =~ DFF*" *u_ledger*read_ptr*] {
  set next [get_nets -of_objects [get_pins -of_objects $pointer -filter "direction == input && name == D"]]
  foreach load [get_pins -of_objects $next -filter "direction == input && name == D"] {
    lappend head [get_cells -of_objects $load]
  }
}
set ledger [get_cells -quiet -hierarchical -filter "ref_name =~ DFF*" *u_ledger*]
foreach corner $::env(CORNERS) {
  if { [llength $ledger] == 0 } {
    break
  }
  puts "== path ledger_head $corner max"
  if { [llength $head] == 0 } {
    puts "no ledger head register found"
  } else {
    puts "ledger head flops: [llength $head]"
    report_checks -path_delay max -scenes $corner -from $head -format full
  }
}
