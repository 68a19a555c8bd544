# Flatten a synthesized unit onto the cell functions for simulation

yosys -import

set liberty_files $::env(GATE_LIBERTY)
set module $::env(GATE_MODULE)
set output $::env(GATE_OUTPUT)
set blocks [expr {[info exists ::env(GATE_BLOCKS)] ? $::env(GATE_BLOCKS) : ""}]
set glue [expr {[info exists ::env(GATE_GLUE)] ? $::env(GATE_GLUE) : ""}]

# Read the cell functions, and the macro models as black boxes
# The macro models stay instances, and Verilator compiles them as written. Flattened, the loop
# that clears a whole array on an unknown access became one write port per row.
foreach file $liberty_files {
  read_liberty -ignore_miss_func $file
}
logger -nowarn {Latch inferred for signal `\\ICGx1_ASAP7_75t_R}
read_verilog [file join [file dirname [info script]] icg.v]
foreach file $::env(GATE_MACRO_MODELS) {
  read_verilog -lib $file
}
yosys proc

# Read the blocks of a top, already flattened, as black boxes
foreach file $blocks {
  read_verilog -lib $file
}

# Read the netlist, or elaborate the glue of the top from its RTL
# The glue passes parameters that a block netlist no longer has, and connects enum signals to its
# plain ports, so slang is told to accept both. A port that the block lacks still fails.
if {$glue ne ""} {
  read_slang -D SYNTHESIS --ignore-assertions -Wno-undefined-param-override \
    --relax-enum-conversions --top $module {*}$glue
  yosys proc

  # Lower the multiplexer cells that the simulators cannot read
  bmuxmap
  demuxmap
  bwmuxmap
} else {
  read_verilog $::env(GATE_NETLIST)
}

# Flatten everything but the blocks and macros, and drop the internal net names
# Net names cost Icarus more than 6 GB on the whole design, and no check reads them.
hierarchy -check -top $module
flatten
opt_clean -purge
check -assert
write_verilog -noattr $output
