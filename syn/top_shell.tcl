# ============================================================================
# top_shell.tcl : jl2_top netlist with its units as black boxes
# ============================================================================
yosys -import

set output $::env(JL2_SHELL_OUT)
set rtlil  [file rootname $output].il

# Sources
read_liberty -lib {*}$::env(JL2_SHELL_LIBS)

set slang_args [list -D SYNTHESIS --compat=vcs --ignore-assertions --top jl2_top \
  -I$::env(JL2_SHELL_INCLUDE)]
foreach {name value} $::env(JL2_SHELL_PARAMS) {
  lappend slang_args -G $name=$value
}
foreach module [concat $::env(JL2_SHELL_UNITS) $::env(JL2_SHELL_MACROS)] {
  lappend slang_args --blackboxed-module $module
}
read_slang {*}$slang_args {*}$::env(JL2_SHELL_FILES)

# Unit parameters
# A block's Liberty cell has no parameters, and the flow stops on an
# instance that sets one. Yosys has no pass that drops every parameter of a
# cell, so they are cut from the RTLIL text, in which only cell parameters
# are indented by four spaces.
write_rtlil $rtlil
set file [open $rtlil r]
set text [read $file]
close $file
regsub -all -line {^ {4}parameter .*\n} $text {} text
set file [open $rtlil w]
puts -nonewline $file $text
close $file

# Netlist
design -reset
read_rtlil $rtlil
delete A:blackbox
hierarchy -top jl2_top
write_verilog -noattr $output
