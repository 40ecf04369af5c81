yosys -import

# generic cell count of every module of the top, with hierarchy kept, for the
# table of cells per unit (UNIT_TOP_PARAMS empty for the default build)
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
hierarchy -top gly_top
synth -top gly_top -noabc
tee -o $::env(UNIT_CELLS) stat
