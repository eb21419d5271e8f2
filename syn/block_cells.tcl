# the slang frontend carries every parameter of a black box onto its instances, which the hierarchy
# check rejects against a liberty cell, so each child block is elaborated and then swapped here for
# the cell of its abstract
foreach lib $::env(IRZ_BLOCK_WC_LIBS) {
  read_liberty -overwrite -setattr liberty_cell -lib $lib
}

set listing $::env(OBJECTS_DIR)/block_modules.txt
tee -q -o $listing ls
set file [open $listing]
set modules [split [read $file] "\n"]
close $file

foreach lib $::env(IRZ_BLOCK_WC_LIBS) {
  set block [regsub {_WC$} [file rootname [file tail $lib]] ""]
  foreach line $modules {
    set module [string trim $line]
    if { [string first "$block\$" $module] == 0 } {
      chtype -map $module $block
    }
  }
}
hierarchy -top $::env(DESIGN_NAME)
