`verilator_config

// abort is a control signal name shared by several interfaces; Verilator only
// warns that it is also a C++ library word and renames it in its output
lint_off -rule SYMRSVDWORD -file "*" -match "*'abort'*"

// every interface takes the block's parameter list, even where a width does
// not depend on one of them
lint_off -rule UNUSEDPARAM -file "*/gly_cfg_if.sv" -match "*'FINE_W'*"

// the job port reports each accepted command and the ledger state to its
// master; the sequencer and the tracker wait on the compare engine's idle
// instead, and the command unit testbench checks these outputs
lint_off -rule UNUSEDSIGNAL -file "*/gly_job_if.sv" -match "*'accepted*"
lint_off -rule UNUSEDSIGNAL -file "*/gly_job_if.sv" -match "*'ledger_empty'*"
