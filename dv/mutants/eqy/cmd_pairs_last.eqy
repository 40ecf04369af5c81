# gold/ holds the tree's rtl and gate/ the mutated copy
[gold]
read_slang --allow-toplevel-iface-ports gold/gly_pkg.sv gold/gly_cfg_if.sv gold/gly_job_if.sv gold/gly_ldg_if.sv gold/gly_code_if.sv gold/gly_cmd_ledger.sv gold/gly_cmd_wdata.sv gold/gly_cmd_gen.sv gold/gly_cmd_issue.sv gold/gly_cmd.sv --top gly_cmd -G RANKS=1 -G GROUPS=2 -G LEDGER_DEPTH=4
prep -top gly_cmd
memory_map

[gate]
read_slang --allow-toplevel-iface-ports gate/gly_pkg.sv gate/gly_cfg_if.sv gate/gly_job_if.sv gate/gly_ldg_if.sv gate/gly_code_if.sv gate/gly_cmd_ledger.sv gate/gly_cmd_wdata.sv gate/gly_cmd_gen.sv gate/gly_cmd_issue.sv gate/gly_cmd.sv --top gly_cmd -G RANKS=1 -G GROUPS=2 -G LEDGER_DEPTH=4
prep -top gly_cmd
memory_map

# the sat strategy closes most partitions inside one yosys process, and pdr
# takes the ones that it leaves open
[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
