# Keep the listed submodules of a unit

set keep [expr {[info exists ::env(BNV_KEEP)] ? $::env(BNV_KEEP) : ""}]

# Match parameterized copies too, whose names carry a suffix after a dollar sign
foreach module [tee -q -s result.string select -list-mod *] {
  set base [lindex [split $module "\$"] 0]
  if {[lsearch -exact $keep $base] >= 0} {
    puts "keep: $module"
    setattr -mod -set keep_hierarchy 1 $module
  }
}
