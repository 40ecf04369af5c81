yosys -import

# Each unit is elaborated inside the top at the layout size and taken out as
# its own top module. Its interface ports then carry the parameters that the
# top gives them, which a unit elaborated alone as top cannot have (slang
# gives a top-level interface port the interface's default parameters).
set unit $::env(UNIT)
set files {}
foreach line [split [read [open $::env(PROJECT_ROOT)/rtl/gly.f]] "\n"] {
  set line [string trim [regsub {#.*} $line ""]]
  if { $line != "" } {
    lappend files $::env(PROJECT_ROOT)/$line
  }
}
set params {}
dict for {key value} $::env(UNIT_TOP_PARAMS) {
  lappend params -G "$key=$value"
}

read_liberty -lib $::env(MACRO_LIB)
read_slang -D SYNTHESIS -D GLY_ASAP7_MACROS --keep-hierarchy --compat=vcs --ignore-assertions \
  --blackboxed-module fakeram7_256x32 --top gly_top {*}$params {*}$files
setattr -unset init

set instance [lindex [split $unit _] 1]
set module "${unit}\$gly_top.u_${instance}"
yosys rename $module $unit
hierarchy -top $unit
opt_clean -purge

# write_verilog has no expression for a bitwise mux and writes it as an
# instance of a module that the flow cannot find
bwmuxmap
write_verilog -noattr $::env(UNIT_VERILOG)
