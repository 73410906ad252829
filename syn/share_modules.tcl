# KEPT MODULES
# The slang frontend gives every instance a module of its own, named after
# its path. Kept modules whose bodies match are pointed at one of them, so
# that each shape is mapped once. Internal names are numbered across the
# whole design, so they are numbered afresh in each kept module first.
yosys rename -enumerate A:keep_hierarchy
set kept [tee -q -s result.string select -list-mod =A:keep_hierarchy]
set first [dict create]
set shared 0

foreach module [split [string trim $kept] "\n"] {
  set body [tee -q -s result.string dump =$module]
  regsub -line {^module .*$} $body {} body
  if {[dict exists $first $body]} {
    chtype -set [dict get $first $body] t:$module
    incr shared
  } else {
    dict set first $body $module
  }
}

puts "Kept modules: [dict size $first] shapes, $shared instances shared"
hierarchy -top $::env(DESIGN_NAME)
