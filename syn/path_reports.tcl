# Path reports shared by the timing of a unit and of the stitched design

# Bus name of a pin or register, without its bit index and Yosys suffix
proc bus_of {name} {
  regsub {\[[0-9]+\].*$} $name {} name
  regsub {\$_.*$} $name {} name
  return $name
}

# Places a path passes through in order, each named by place_of from a pin
proc path_places {path_end place_of} {
  set places {}
  foreach point [get_property $path_end points] {
    set place [$place_of [get_full_name [get_property $point pin]]]
    if {[lindex $places end] ne $place} {
      lappend places $place
    }
  }
  return [join $places " > "]
}

# Ten worst paths, the worst path into each register bus (the ten worst often
# all end on one bus, so this shows the next problems as well), the checks of
# the worst paths and the total negative slack. With place_of, every path in
# the first two is followed by the places it crosses.
proc write_path_reports {path_ends endpoints report_dir path_count {place_of ""}} {
  set report [open $report_dir/paths.rpt w]
  puts $report [format "%-9s %-55s %s" slack startpoint endpoint]
  foreach path_end $path_ends {
    puts $report [format "%-9.1f %-55s %s" [get_property $path_end slack] \
                    [get_full_name [get_property $path_end startpoint]] \
                    [get_full_name [get_property $path_end endpoint]]]
    if {$place_of ne ""} {
      puts $report "          [path_places $path_end $place_of]"
    }
  }
  close $report

  set bus_ends [find_timing_paths -path_delay max -to $endpoints \
                  -group_path_count 3000 -endpoint_path_count 1 -sort_by_slack]
  set buses [dict create]
  set report [open $report_dir/buses.rpt w]
  puts $report [format "%-9s %-55s %s" slack "startpoint bus" "endpoint bus"]
  foreach path_end $bus_ends {
    set bus [bus_of [get_full_name [get_property $path_end endpoint]]]
    if {[dict exists $buses $bus]} {
      continue
    }
    dict set buses $bus 1
    puts $report [format "%-9.1f %-55s %s" [get_property $path_end slack] \
                    [bus_of [get_full_name [get_property $path_end startpoint]]] $bus]
    if {$place_of ne ""} {
      puts $report "          [path_places $path_end $place_of]"
    }
    if {[dict size $buses] >= 25} {
      break
    }
  }
  close $report

  report_checks -path_delay max -to $endpoints -group_path_count $path_count \
    -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 > $report_dir/timing.rpt
  report_tns > $report_dir/tns.rpt
}
