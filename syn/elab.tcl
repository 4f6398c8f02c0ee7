# =============================================================================
# elab.tcl : whole-design elaboration and structural checks
# =============================================================================
# Usage: yosys -c syn/elab.tcl -- <top> <build dir>

set top      [lindex $argv 0]
set work_dir [lindex $argv 1]

# read and elaborate
yosys read_slang -D SYNTHESIS -f rtl/${top}.f --top ${top}_top
yosys hierarchy -check -top ${top}_top

# Constant folding and the removal of unused logic are left out, because the
# checks need neither. This saves a tenth to a fifth of a 64-port run for about
# 1 GB more memory, and the loop and driver checks then also cover logic that
# nothing reads.
yosys proc -noopt
yosys flatten

# no latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# no undriven or multiply driven nets, no combinational loops
yosys check -assert -noinit

yosys tee -o ${work_dir}/${top}_stat.txt stat -top ${top}_top

# reset-domain crossings
source [file join [file dirname [info script]] rdc.tcl]
