# Synthesis view of tpz_top against the ASAP7 macro blackboxes. Every macro pin
# must resolve, and no inferred memory may exceed the flow's limit.
yosys -import

set max_bits 4096
source syn/macro_views.tcl

read_slang -D SYNTHESIS --keep-hierarchy --top tpz_top -f rtl/tpz.f
hierarchy -check -top tpz_top
yosys proc
opt_clean
memory_collect

# Inferred memories
set failed 0
set memories 0
set largest 0
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if {$path eq ""} continue
  set slash [string first "/" $path]
  set module [string range $path 0 [expr {$slash - 1}]]
  set cell [string range $path [expr {$slash + 1}] end]
  set bits [expr {[rtlil::get_param -uint $module $cell WIDTH] * [rtlil::get_param -uint $module $cell SIZE]}]
  incr memories
  if {$bits > $largest} {
    set largest $bits
  }
  if {$bits > $max_bits} {
    puts "memory over $max_bits bits: $path, $bits bits"
    set failed 1
  }
}
puts "$memories inferred memories, the largest $largest bits"

# Macros per wrapper instance
flatten
set total 0
foreach macro [concat $single_port_macros $two_port_macros] {
  set tiles [dict create]
  foreach path [split [string trim [tee -q -s result.string select -list t:$macro]] "\n"] {
    if {$path eq ""} continue
    regsub {^[^/]*/} $path {} path
    regsub {\.g_tiled\..*$} $path {} path
    dict incr tiles $path
  }
  dict for {path count} $tiles {
    puts "$path: $count x $macro"
    incr total $count
  }
}
puts "$total macros"

if {$failed} {
  error "ram-map-check failed"
}
puts "ram-map-check passed"
