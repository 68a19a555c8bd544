# Flatten a synthesized unit onto the cell functions for Verilator

yosys -import

set liberty_files $::env(GATE_LIBERTY)
set netlist $::env(GATE_NETLIST)
set module $::env(GATE_MODULE)
set output $::env(GATE_OUTPUT)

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

# Flatten the unit onto plain logic around the macros
read_verilog $netlist
hierarchy -check -top $module
flatten

# Check the netlist of a unit, and drop the internal net names of the whole design
# The check of the whole design needs more than 6 GB, and with its net names Icarus needs more
# than 6 GB for it.
if {[info exists ::env(GATE_WHOLE)] && $::env(GATE_WHOLE)} {
  opt_clean -purge
} else {
  opt_clean
  check -assert
}
write_verilog -noattr $output
