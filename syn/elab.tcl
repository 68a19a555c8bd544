# Elaboration check

set top [expr {[info exists ::env(ELAB_TOP)] ? $::env(ELAB_TOP) : "ol_bpu"}]
set filelist [expr {[info exists ::env(ELAB_FILELIST)] ? $::env(ELAB_FILELIST) : "rtl/ol_bpu.f"}]
set outdir [expr {[info exists ::env(ELAB_DIR)] ? $::env(ELAB_DIR) : "build/elab"}]
file mkdir $outdir

# Read and elaborate
puts "elab: reading $filelist, top $top"
yosys read_slang --ignore-assertions -f $filelist --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys tee -q -o $outdir/stat.txt stat

# Reject latches outside the clock gate
puts "elab: checking for latches outside ol_clock_gate"
yosys select -set latches t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr %u %u %u
yosys select -assert-none @latches a:src=*ol_clock_gate.sv:* %d

# Reject variables left undriven
# The frontend drives an unassigned variable with constant x through a buffer, which check does not see.
puts "elab: checking for undriven variables"
yosys select t:\$buf
yosys write_rtlil -selected $outdir/buffers.il
yosys select -clear
set handle [open $outdir/buffers.il]
set buffers [read $handle]
close $handle
set undriven {}
foreach {match value target} [regexp -all -inline {connect \\A ([^\n]*)\n\s*connect \\Y ([^\n]*)} $buffers] {
  if {[regexp {(^|[\s\{])[0-9]+'[01xz]*[xz]} $value]} {
    lappend undriven $target
  }
}
if {[llength $undriven] > 0} {
  set handle [open $outdir/undriven.txt w]
  puts $handle [join $undriven "\n"]
  close $handle
  puts "elab: undriven variables, first 20: [join [lrange $undriven 0 19] {, }]"
  error "found [llength $undriven] undriven variables, listed in $outdir/undriven.txt"
}

# Reject loops, conflicting drivers and undriven nets
puts "elab: checking for loops, multiple drivers and undriven nets"
yosys check -assert

puts "elab: passed"
