# Yosys blackboxes of the ASAP7 macros that the RAM tiling can pick
if {![info exists ::env(FLOW_HOME)] || ![file isdirectory $::env(FLOW_HOME)/platforms/asap7]} {
  error "FLOW_HOME does not point to an OpenROAD flow with the asap7 platform"
}
set asap7 $::env(FLOW_HOME)/platforms/asap7
set single_port_macros {fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64}
set two_port_macros {fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46}

# We take the .sv stubs where they exist. Yosys cannot parse the specify blocks
# of the .v models, and the regfile .v files describe a single-port RAM, so the
# other macros take their pins from the Liberty view that the flow reads.
foreach macro [concat $single_port_macros $two_port_macros] {
  if {[file exists $asap7/verilog/$macro.sv]} {
    yosys read_verilog -lib -sv $asap7/verilog/$macro.sv
  } else {
    yosys read_liberty -lib $asap7/lib/NLDM/$macro.lib
  }
}
