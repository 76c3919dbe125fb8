# Takes the instances in TN_CUT out of the top module of a layout part

set top $::env(DESIGN_NAME)
set cut [env_var_or_empty TN_CUT]
if { [llength $cut] == 0 } {
  error "TN_CUT names no instance to take out of $top"
}

proc selected { args } {
  return [tee -q -s result.string select -list {*}$args]
}

# Instances below the top
# An instance inside a submodule is given by its path (u_rd/g_buf[2].u_rbuf).
# We keep that instance whole, flatten the submodules around it into the top
# and give it back its own name (u_rbuf), so it is cut like any other.
# Brackets are wildcards in a selection, so its patterns match them with ?.
proc pattern { name } {
  return [string map {[ ? ] ?} $name]
}

set parents {}
foreach path $cut {
  set names [split $path /]
  set module $top
  foreach name [lrange $names 0 end-1] {
    set modules [lsearch -all -inline -not [selected [pattern $module]/c:[pattern $name] %M] */*]
    if { [llength $modules] != 1 } {
      error "$top has no instance $path"
    }
    set module [lindex $modules 0]
  }
  set leaf [pattern $module]/c:[pattern [lindex $names end]]
  if { [llength [selected $leaf]] != 1 } {
    error "$top has no instance $path"
  }
  if { [llength $names] > 1 } {
    setattr -set keep_hierarchy 1 $leaf
    if { [lsearch -exact $parents [lindex $names 0]] < 0 } {
      lappend parents [lindex $names 0]
    }
  }
}

foreach parent $parents {
  flatten $top/c:[pattern $parent]
}

set instances {}
foreach path $cut {
  set names [split $path /]
  set instance [lindex $names end]
  if { [llength $names] > 1 } {
    set instance [lindex [split $instance .] end]
    if { [llength [selected $top/c:[pattern $instance]]] != 0 } {
      error "$top already has an instance $instance"
    }
    yosys cd $top
    yosys rename [join $names .] $instance
    yosys cd ..
  }
  if { [llength [selected $top/c:[pattern $instance]]] != 1 } {
    error "$top has no instance $path"
  }
  lappend instances $top/c:[pattern $instance]
}

# Cut
# expose -evert removes each instance and turns its connections into ports
# of the top, named <instance>__<port>.
opt_clean
set cells_before [llength [selected $top/c:*]]
expose -evert -sep __ {*}$instances
hierarchy -top $top
opt_clean

# Feedthroughs
# A net between two cut instances, or between a cut instance and a port of
# the unit, now passes straight through the top. The parts at its ends
# connect to each other, so we drop the output and keep the input only if
# our own logic reads it. An output that only partly aliases an input would
# lose logic here, so it stops the run.
select -set feedthrough $top/i:* %a $top/o:* %i
if { [llength [selected @feedthrough %ci1 c:* %i]] } {
  error "an output of $top is partly a feedthrough"
}
select @feedthrough
delete -port
select -clear
opt_clean

set unused {}
foreach port [selected $top/i:*] {
  if {
    [llength [selected $port %co1 c:* %i]] == 0 &&
    [llength [selected $port %a $top/o:* %i]] == 0
  } {
    lappend unused $port
  }
}
if { [llength $unused] } {
  select {*}$unused
  delete -port
  select -clear
  opt_clean
}

# Checks
# Every cell of the top but the cut instances must still be there, with
# every input driven.
set cells_after [llength [selected $top/c:*]]
if { $cells_after != $cells_before - [llength $cut] } {
  error "$top kept $cells_after of [expr {$cells_before - [llength $cut]}] cells after the cut"
}
check -assert
