# Release sign-off figures, written at the end of the layout flow's final
# report (routed design and extracted parasitics loaded) for flow/pnr_check.py.
set report [open $::env(REPORTS_DIR)/signoff.rpt w]

# Writes the path of least slack among the given path ends (the worst of each
# path group) as "<label> <corner> <slack> <start pin> <end pin>"; nothing
# when there is none.
proc put_worst_path {report label corner path_ends} {
  set worst ""
  foreach path_end $path_ends {
    if {$worst eq "" || [get_property $path_end slack] < [get_property $worst slack]} {
      set worst $path_end
    }
  }
  if {$worst ne ""} {
    puts $report [format "%s %s %.3f %s %s" $label $corner [get_property $worst slack] \
      [get_full_name [get_property $worst startpoint]] [get_full_name [get_property $worst endpoint]]]
  }
}

foreach corner $::env(CORNERS) {
  foreach check {setup hold} min_max {-max -min} {
    puts $report [format "%s_slack %s %.3f" $check $corner [sta::worst_slack -corner $corner $min_max]]
  }
  # The worst setup path over every path group, by its start and end pins.
  put_worst_path $report setup_path $corner \
    [find_timing_paths -path_delay max -corner $corner -group_path_count 1]
}
# Inputs whose paths a block's settings name (NS_WATCHED_INPUTS, port
# patterns): their worst setup and hold paths at each corner, beside the
# worst path of the design, which may lie elsewhere.
if {[info exists ::env(NS_WATCHED_INPUTS)]} {
  set watched [get_ports $::env(NS_WATCHED_INPUTS)]
  puts $report "watched_inputs [join $::env(NS_WATCHED_INPUTS) ,]"
  foreach corner $::env(CORNERS) {
    foreach check {setup hold} min_max {max min} {
      put_worst_path $report watched_${check}_path $corner \
        [find_timing_paths -from $watched -path_delay $min_max -corner $corner -group_path_count 1]
    }
  }
}
# A signal net with two or more pins and no wire was left unrouted.
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  incr nets
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
puts $report "routed_nets $nets"
puts $report "unrouted_nets $unrouted"
close $report
