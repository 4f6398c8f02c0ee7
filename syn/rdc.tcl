# =============================================================================
# rdc.tcl : reset-domain crossing check of the flattened design
# =============================================================================
# Sourced by elab.tcl after its checks, with top and work_dir set.

set module      ${top}_top
set resets      {rst_n presetn}
set async_types {$adff $adffe $aldff $aldffe $dffsr $dffsre}
set other_types {$sr $ff $dff $dffe $sdff $sdffe $sdffce $dlatch $adlatch
                 $dlatchsr $mem $mem_v2 $memrd $memrd_v2 $memwr $memwr_v2
                 $meminit $meminit_v2}
set stop        -[join [concat $async_types $other_types] ,]
set reset_stop  -[join $other_types ,]
set inputs      {+[D,EN,SRST]}
set reset_pins  {+[ARST,ALOAD,CLR,SET]}
set sel_file    ${work_dir}/${top}_rdc.sel
set report_file ${work_dir}/${top}_rdc.txt

proc objects {args} {
  global module sel_file
  yosys select -write $sel_file {*}$args
  set names {}
  set handle [open $sel_file]
  foreach line [split [read $handle] \n] {
    if {$line ne ""} {
      lappend names [string range $line [string length $module/] end]
    }
  }
  close $handle
  return $names
}

proc quote {name} {
  return [string map {\\ \\\\ * \\* ? \\? [ \\[ ] \\]} $name]
}

proc flop_name {name} {
  return [string map {$driver$ ""} $name]
}

# Cleaning merges the aliases, which a cone does not cross, and removes the
# port buffers, which join unrelated bits. Nets are then split by driver so
# that a cone names only the flops that drive it.
yosys opt_clean
yosys splitnets -driver
yosys cd $module

# -----------------------------------------------------------------------------
# flops of each reset
# -----------------------------------------------------------------------------

yosys select -set async {*}[lmap type $async_types {string cat t:$type}]

foreach reset $resets {
  yosys select -set $reset w:$reset %co*:$stop %co1:$reset_pins @async %i
}

# reset synchronizers and reset logic
foreach net [objects @async @rst_n @presetn %u %d %x:$reset_pins @async %d] {
  set ports [objects w:[quote $net] %ci*:-\[CLK,D,EN,AD,SRST\]:$reset_stop \
                 {*}[lmap reset $resets {string cat w:$reset}] %u %i]
  if {[llength $ports] != 1} {
    error "rdc: reset net $net comes from [llength $ports] reset ports"
  }
  yosys select -set $ports @$ports w:[quote $net] %co1:$reset_pins @async %i %u
}

set both [objects @rst_n @presetn %i]
if {$both ne {}} {
  error "rdc: flops reset by both ports: [lmap flop $both {flop_name $flop}]"
}
foreach reset $resets {
  set count($reset) [llength [objects @$reset]]
  if {$count($reset) == 0} {
    error "rdc: no flop is reset by $reset"
  }
}

# The first stage of a synchronizer may sample the other domain.
yosys select -set exempt @async a:src=*lps_sync.sv* %i c:*.stage\[0\] %i

# -----------------------------------------------------------------------------
# crossings
# -----------------------------------------------------------------------------

# The cones are taken from the side with fewer flops, backward from its
# destinations and forward from its sources, because the cones of the other
# side cover most of the design. Only destinations found this way are traced
# one by one.
if {$count(rst_n) < $count(presetn)} {
  set small rst_n
  set large presetn
} else {
  set small presetn
  set large rst_n
}

set candidates {}
if {[objects @$small @exempt %d %x:$inputs @$small %d %ci*:$stop \
         %ci1:+\[Q\] @$large w:$large %u %i] ne {}} {
  set candidates [objects @$small @exempt %d]
}
lappend candidates {*}[objects @$small %x:+\[Q\] @$small %d w:$small %u \
                           %co*:$stop %co1:$inputs @$large %i @exempt %d]

set small_flops [objects @$small]
set findings {}
foreach destination $candidates {
  set own [expr {$destination in $small_flops ? $small : $large}]
  set other [expr {$own eq $small ? $large : $small}]
  set flop c:[quote $destination]
  foreach source [objects $flop %x:$inputs $flop %d %ci*:$stop \
                      %ci1:+\[Q\] @$other w:$other %u %i] {
    lappend findings [format "%-48s %-8s %-48s %s" [flop_name $destination] \
                          $own [flop_name $source] $other]
  }
}

yosys cd ..

# -----------------------------------------------------------------------------
# report
# -----------------------------------------------------------------------------

set handle [open $report_file w]
puts $handle [format "%-48s %-8s %-48s %s" destination reset source reset]
foreach line $findings {
  puts $handle $line
}
puts $handle "flops: rst_n $count(rst_n), presetn $count(presetn),\
              crossings [llength $findings]"
close $handle
file delete $sel_file

if {$findings ne {}} {
  foreach line $findings {
    puts stderr "rdc: $line"
  }
  error "rdc: [llength $findings] reset-domain crossings in $module"
}
