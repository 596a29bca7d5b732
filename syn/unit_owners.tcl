# OWNERS
set unit_cells [dict create]
set module_of [dict create]
foreach cell [get_cells -hierarchical *] {
  regexp {^[^$]+} [get_property $cell ref_name] module
  if {[lsearch -exact $units $module] >= 0} {
    dict set unit_cells [get_full_name $cell] $cell
    dict set module_of [get_full_name $cell] $module
  }
}
set glue_registers [dict create]
set owner_cache [dict create]

proc instance_owner {instance} {
  global module_of glue_registers owner_cache
  if {[dict exists $owner_cache $instance]} {
    return [dict get $owner_cache $instance]
  }
  set owner ""
  set prefix ""
  foreach part [split $instance /] {
    set prefix [expr {$prefix eq "" ? $part : "$prefix/$part"}]
    if {[dict exists $module_of $prefix]} {
      set owner $prefix
      break
    }
  }
  if {$owner eq "" && [dict exists $glue_registers $instance]} {
    set owner $instance
  }
  dict set owner_cache $instance $owner
  return $owner
}
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  if {[instance_owner $name] eq ""} {
    dict set glue_registers $name 1
    dict unset owner_cache $name
  }
}

# A top-level port has no hierarchy in its name.
proc is_port {object} {
  return [expr {[string first "/" [get_full_name $object]] < 0}]
}

proc pin_owner {pin} {
  global port_owner
  if {[is_port $pin]} {
    return $port_owner
  }
  return [instance_owner [file dirname [get_full_name $pin]]]
}
