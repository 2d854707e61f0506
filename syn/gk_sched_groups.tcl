# Scheduler module groups

# Write a module in a form that leaves out source positions and numbers private names in order
proc module_form {text} {
  set form {}
  set names [dict create]
  set last 0
  foreach span [regexp -all -indices -inline {\$[0-9]+} $text] {
    lassign $span first end
    set token [string range $text $first $end]
    if { ![dict exists $names $token] } {
      dict set names $token "\$[dict size $names]"
    }
    append form [string range $text $last [expr {$first - 1}]] [dict get $names $token]
    set last [expr {$end + 1}]
  }
  append form [string range $text $last end]
  return $form
}

# Share one module among the instances of a family
# The front end elaborates every instance as its own module, so the head fronts, leaves and class
# pickers were each mapped 64 times, and a run that grouped them reached 10 GB in techmap, most of
# it in the fronts. A copy is replaced by the first module of its family only
# if both read the same once source positions and private name numbers are set aside.
set families {gk_sched_front gk_sched_leaf gk_sched_class gk_sched_argmin gk_sched_scale}
set dump [file join $::env(OBJECTS_DIR) gk_sched_modules.rtlil]
yosys write_rtlil $dump
set input [open $dump r]
set lines [split [read $input] "\n"]
close $input
file delete $dump

set forms [dict create]
set count [dict create]
set shared [dict create]
set maps {}
set name {}
set body {}
foreach line $lines {
  if { [regexp {^module \\(\S+)$} $line -> name] } {
    set body {}
    continue
  }
  if { $name eq {} } {
    continue
  }
  if { $line eq "end" } {
    set family [lindex [split $name "\$"] 0]
    if { $family in $families } {
      set key [list $family [module_form $body]]
      dict incr count $family
      if { [dict exists $forms $key] } {
        lappend maps -map $name [dict get $forms $key]
      } else {
        dict set forms $key $name
        dict incr shared $family
      }
    }
    set name {}
    continue
  }
  if { ![string match {*attribute \\src *} $line] } {
    append body $line "\n"
  }
}
unset lines

foreach family $families {
  if { ![dict exists $count $family] } {
    error "groups: no module of family $family"
  }
  puts "groups: kept [dict get $shared $family] of [dict get $count $family] $family modules"
}
if { [llength $maps] > 0 } {
  yosys chtype {*}$maps
}
yosys hierarchy -top $::env(DESIGN_NAME)

# Keep the shared modules and the head
# The flow is given a keep size that no module reaches, so every other module is flattened into
# its parent and ABC maps a handful of modules instead of about 470.
foreach family [concat $families gk_sched_head] {
  yosys select -assert-min 1 "$family\$*"
  yosys setattr -mod -set keep_hierarchy 1 "$family\$*"
}
