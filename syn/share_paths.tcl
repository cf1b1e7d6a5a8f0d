# fold the per-path copies of gal_node's modules into the copy of path 0
set shared_modules {gal_node_prep gal_node_rate1 gal_node_rep gal_node_spc}

set module_names [split [string trim [yosys tee -q -s result.string select -list-mod *]] "\n"]
set module_names [lmap name $module_names { string trimleft [string trim $name] "\\" }]
foreach name $module_names {
  if { ![regexp {^([^$]+)\$(.*\.g_path)\[([0-9]+)\](\..*)$} $name -> base prefix index suffix] } {
    continue
  }
  if { [lsearch -exact $shared_modules $base] < 0 || $index == 0 } {
    continue
  }
  set first "$base\$$prefix\[0\]$suffix"
  if { [lsearch -exact $module_names $first] < 0 } {
    error "share_paths: $name has no copy for path 0"
  }
  yosys chtype -map "\\$name" "\\$first"
}

yosys hierarchy -top $::env(DESIGN_NAME)
