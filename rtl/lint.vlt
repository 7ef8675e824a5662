`verilator_config
// package constants are shared by all units, not every build uses every one
lint_off -rule UNUSEDPARAM -file "*/olm_pkg.sv"
// the configuration class sits in the package beside the types it uses
lint_off -rule DECLFILENAME -file "*/olm_pkg.sv" -match "*CLASS name*"
// the synchronizer chain output is the asynchronous reset of the logic it feeds, by design
lint_off -rule SYNCASYNCNET -file "*/olm_rst_sync.sv"
// olm_sizes reads only the configuration fields that set a size
lint_off -rule UNUSEDSIGNAL -file "*/olm_pkg.sv" -match "*function variable*'cfg'*"
// the K-best type class sits in the package beside the constants it uses
lint_off -rule DECLFILENAME -file "*/olm_kbest_pkg.sv" -match "*CLASS name*"
