# figures of the routed unit, read by scripts/pnr_table.py; runs after the
# final report, with the extracted parasitics loaded and clocks propagated

set out_dir $::env(REPORTS_DIR)
set block [ord::get_db_block]

proc write_line {channel key value} {
  puts $channel "$key $value"
}

# cells, flops and macros
set cells 0
set flops 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type eq "CORE_WELLTAP" || $type eq "CORE_SPACER" || [string match "ENDCAP*" $type]} {
    continue
  }
  if {[string match "TAPCELL*" [$master getName]] || [string match "FILLER*" [$master getName]]
      || [string match "DECAP*" [$master getName]]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isSequential]} {
    incr flops
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}

# nets that connect two or more pins but carry no routed wire
set unrouted 0
set unrouted_names {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] eq "POWER" || [$net getSigType] eq "GROUND"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {[llength $unrouted_names] < 20} {
      lappend unrouted_names [$net getName]
    }
  }
}

set channel [open $out_dir/signoff.txt w]
write_line $channel cells $cells
write_line $channel flops $flops
write_line $channel macros $macros
write_line $channel area_um2 [format %.1f $area]
write_line $channel unrouted_nets $unrouted
foreach corner {WC BC} {
  write_line $channel setup_slack_$corner [format %.1f [worst_slack -corner $corner -max]]
  write_line $channel hold_slack_$corner [format %.1f [worst_slack -corner $corner -min]]
}
close $channel

# worst paths of each corner for the designers
foreach corner {WC BC} {
  report_checks -corner $corner -path_delay max -group_path_count 20 -format end \
    > $out_dir/signoff_setup_$corner.end.txt
  report_checks -corner $corner -path_delay max -group_path_count 3 \
    -fields {fanout cap slew} > $out_dir/signoff_setup_$corner.paths.txt
  report_checks -corner $corner -path_delay min -group_path_count 20 -format end \
    > $out_dir/signoff_hold_$corner.end.txt
  report_checks -corner $corner -path_delay min -group_path_count 3 \
    > $out_dir/signoff_hold_$corner.paths.txt
}

# setup between registers alone, without the port budgets: the port delays
# count from the ideal clock edge while the registers sit behind the tree
foreach corner {WC BC} {
  report_checks -corner $corner -path_delay max -from [all_registers] -to [all_registers] \
    -group_path_count 5 -format end > $out_dir/signoff_setup_reg_$corner.end.txt
}

if {[llength $unrouted_names] > 0} {
  set channel [open $out_dir/signoff_unrouted.txt w]
  puts $channel [join $unrouted_names "\n"]
  close $channel
}
