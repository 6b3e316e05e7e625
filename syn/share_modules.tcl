# ============================================================================
# share_modules.tcl : merge identical instance copies into one module
# ============================================================================

# The slang front end elaborates every instance into a module of its own,
# so the eight posterior planes of the large build would be mapped eight
# times. The copies of every module named in LBP_SHARED_MODULES are merged
# into one module, kept as hierarchy, once they are checked to be
# identical. A copy that differs stops the run. The modules inside the
# copies are merged first, deepest first, because a copy names its own
# submodules.

# ----------------------------------------------------------------------------
# Module text without names
# ----------------------------------------------------------------------------
# The dump of a copy differs from another only in the module name and in
# the numbers of internal names, which are renumbered in order of first use.
proc module_body { module } {
  set pattern [string map {[ ? ] ?} $module]
  set text [tee -q -s result.string dump $pattern]
  regsub -all -line {^\s*(autoidx|module) .*$} $text {} text

  set numbers [dict create]
  set body ""
  set next 0
  foreach range [regexp -all -inline -indices {\$[0-9]+} $text] {
    lassign $range first last
    set token [string range $text $first $last]
    if { ![dict exists $numbers $token] } {
      dict set numbers $token [dict size $numbers]
    }
    append body [string range $text $next [expr { $first - 1 }]] "\$#" [dict get $numbers $token]
    set next [expr { $last + 1 }]
  }
  append body [string range $text $next end]
  return $body
}

# ----------------------------------------------------------------------------
# Equivalence of two copies
# ----------------------------------------------------------------------------
# The front end may emit the cells of one copy in another order, which the
# text comparison cannot see through. Such a copy is merged only after an
# equivalence proof.
proc copies_equivalent { gold gate } {
  # A copy that holds instances of other modules cannot be proven here
  foreach module [list $gold $gate] {
    if { [regexp -line {^\s*cell \\} [module_body $module]] } {
      return 0
    }
  }

  equiv_make $gold $gate share_check
  async2sync share_check
  equiv_simple share_check
  equiv_induct share_check
  set status [tee -q -s result.string equiv_status share_check]
  delete share_check
  return [string match "*Equivalence successfully proven!*" $status]
}

# ----------------------------------------------------------------------------
# Merge
# ----------------------------------------------------------------------------
# Copies with the same text, or proven equivalent to the first copy, become
# one module. It is named after the base module when all copies agree, and
# after the first copy of each group otherwise.
proc merge_copies { base copies required } {
  set groups {}
  foreach copy [lsort $copies] {
    set body [module_body $copy]
    set found 0
    for { set index 0 } { $index < [llength $groups] } { incr index } {
      if { [lindex $groups $index 0] eq $body } {
        lset groups $index 1 [concat [lindex $groups $index 1] [list $copy]]
        set found 1
        break
      }
    }
    if { !$found } {
      lappend groups [list $body [list $copy]]
    }
  }
  set first [lindex $groups 0 1 0]
  set kept [list [lindex $groups 0]]
  foreach group [lrange $groups 1 end] {
    if { [copies_equivalent $first [lindex $group 1 0]] } {
      lset kept 0 1 [concat [lindex $kept 0 1] [lindex $group 1]]
    } else {
      lappend kept $group
    }
  }
  set groups $kept

  if { $required && [llength $groups] > 1 } {
    error "share_modules: the copies of $base differ"
  }

  foreach group $groups {
    set names [lindex $group 1]
    set target [lindex $names 0]
    if { [llength $groups] == 1 } {
      set target $base
      yosys rename [lindex $names 0] $target
    }
    foreach name $names {
      chtype -map $name $target
    }
  }
  return [llength $groups]
}

proc copy_path { module } {
  return [string range $module [expr { [string first "\$" $module] + 1 }] end]
}

set design_modules {}
foreach line [split [tee -q -s result.string ls] "\n"] {
  set name [string trimleft [string trim $line] "\\"]
  if { [string match {*$*} $name] } {
    lappend design_modules $name
  }
}

foreach base $::env(LBP_SHARED_MODULES) {
  set copies [lsearch -all -inline -glob $design_modules "${base}\$*"]
  if { [llength $copies] == 0 } {
    continue
  }

  # Submodules of the copies, by base module, deepest first
  set inner [dict create]
  foreach module $design_modules {
    foreach copy $copies {
      if { [string first "[copy_path $copy]." [copy_path $module]] == 0 } {
        set depth [regexp -all {\.} [copy_path $module]]
        set inner_base [string range $module 0 [expr { [string first "\$" $module] - 1 }]]
        dict lappend inner $inner_base [list $depth $module]
        break
      }
    }
  }
  set order {}
  dict for {inner_base entries} $inner {
    set deepest [lindex [lsort -integer -decreasing -index 0 $entries] 0 0]
    lappend order [list $deepest $inner_base]
  }
  foreach entry [lsort -integer -decreasing -index 0 $order] {
    set inner_base [lindex $entry 1]
    set modules {}
    foreach item [dict get $inner $inner_base] {
      lappend modules [lindex $item 1]
    }
    merge_copies $inner_base $modules 0
  }

  merge_copies $base $copies 1
  setattr -mod -set keep_hierarchy 1 $base
  puts "share_modules: $base stands for [llength $copies] instances"
}

hierarchy -check -top $::env(DESIGN_NAME)
