# the glue run keeps the top's own logic; every unit leaves it, and the unit's connections become
# ports of the top, named after the instance and its port
set top $::env(DESIGN_NAME)
set units {}
foreach unit $::env(IRZ_GLUE_UNITS) {
  lappend units "$top/t:${unit}\$*"
}
expose -evert -sep . {*}$units

# the clock reaches each unit through its own tree, not through the glue
delete -port "$top/w:*.clk_i"

# a bit that passes from one port to another without a cell is a wire of the full top, whose length
# only the floorplan of the units sets, so it leaves the run, as does an input that nothing reads
splitnets -ports $top
opt_clean $top
delete -port $top/i:* %a $top/o:* %i
opt_clean $top
delete -port $top/i:* $top/c:* %ci1 %d
opt_clean $top
hierarchy -top $top
