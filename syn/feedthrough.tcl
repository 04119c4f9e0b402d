# =============================================================================
# feedthrough.tcl : combinational port-to-port paths of one unit (Yosys)
# =============================================================================
# Run as yosys -c with DGN_DESIGN, DGN_FILES, DGN_MACRO_LIBS and DGN_OUT set,
# and DGN_BOXES naming modules to keep as black boxes.
# The unit is read as in the flow, flattened and mapped onto generic gates
# without ABC, so flop arrays become flops and every remaining cell that is
# not a flop or a macro is combinational. Each line of DGN_OUT names one
# output port and the input ports in its combinational cone.

yosys -import

set design $::env(DGN_DESIGN)
set out    $::env(DGN_OUT)
set work   [file dirname $out]

# -----------------------------------------------------------------------------
# Read and map
# -----------------------------------------------------------------------------
set boxes {}
foreach lib $::env(DGN_MACRO_LIBS) {
  read_liberty -lib $lib
  lappend boxes --blackboxed-module [file rootname [file tail $lib]]
}
if {[info exists ::env(DGN_BOXES)]} {
  foreach module $::env(DGN_BOXES) {
    lappend boxes --blackboxed-module $module
  }
}

read_slang -D SYNTHESIS -D DGN_ASAP7_MACROS --keep-hierarchy --compat=vcs \
  --ignore-assertions --top $design {*}$boxes {*}$::env(DGN_FILES)
setattr -unset init
hierarchy -check -top $design
synth -run :fine -top $design
flatten
memory_map
opt -fast
techmap
opt -fast

# -----------------------------------------------------------------------------
# Input cone of every output
# -----------------------------------------------------------------------------
# Only combinational cells are crossed (%cie), so flops and macros end a cone.
tee -q -o $work/$design.outputs select -list o:*
set handle [open $work/$design.outputs r]
set outputs [lsort [split [string trim [read $handle]] "\n"]]
close $handle
if {[llength $outputs] == 0} {
  error "feedthrough: $design has no outputs"
}

set result [open $out.part w]
foreach wire $outputs {
  set name [lindex [split $wire /] end]
  tee -q -o $work/$design.cone select -list o:$name %cie* i:* %i
  set handle [open $work/$design.cone r]
  set inputs {}
  foreach line [split [string trim [read $handle]] "\n"] {
    if {$line ne ""} {
      lappend inputs [lindex [split $line /] end]
    }
  }
  close $handle
  puts $result "$name [lsort $inputs]"
}
close $result
file rename -force $out.part $out
