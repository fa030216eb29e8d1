# Keep the listed submodules of a unit

set keep [expr {[info exists ::env(BNV_KEEP)] ? $::env(BNV_KEEP) : ""}]
set share [expr {[info exists ::env(BNV_SHARE)] ? $::env(BNV_SHARE) : ""}]

# Match parameterized copies too, whose names carry a suffix after a dollar sign
foreach module [tee -q -s result.string select -list-mod *] {
  set base [lindex [split $module "\$"] 0]
  if {[lsearch -exact $keep $base] >= 0} {
    puts "keep: $module"
    setattr -mod -set keep_hierarchy 1 $module
  }
}

# RTLIL of a module without its name, with the front end's numbered names renumbered in order
proc bnv_normalized {module} {
  set text [tee -q -s result.string dump $module]
  set text [regsub -line {^module .*$} $text {}]
  set ids [dict create]
  set out {}
  set last 0
  foreach match [regexp -all -indices -inline {\$[A-Za-z_]+\$[0-9]+} $text] {
    lassign $match first final
    set token [string range $text $first $final]
    if {![dict exists $ids $token]} {
      dict set ids $token "#[dict size $ids]"
    }
    append out [string range $text $last [expr {$first - 1}]] [dict get $ids $token]
    set last [expr {$final + 1}]
  }
  append out [string range $text $last end]
  return $out
}

# The front end gives every instance its own module, so ABC would map the same group of logic
# once per copy. Point the instances of identical copies of a listed module at the first copy.
set shared 0
foreach base $share {
  set copies {}
  foreach module [tee -q -s result.string select -list-mod *] {
    if {[lindex [split $module "\$"] 0] eq $base} {
      lappend copies $module
    }
  }
  set copies [lsort -dictionary $copies]
  if {[llength $copies] < 2} {
    continue
  }
  set first [lindex $copies 0]
  set reference [bnv_normalized $first]
  foreach module [lrange $copies 1 end] {
    if {[bnv_normalized $module] eq $reference} {
      chtype -map $module $first
      incr shared
    } else {
      puts "share: $module differs from $first and keeps its own module"
    }
  }
  puts "share: [llength $copies] copies of $base checked against $first"
}
if {$shared > 0} {
  hierarchy -top $::env(DESIGN_NAME)
}
