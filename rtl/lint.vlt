`verilator_config
// package constants are shared by all units, not every build uses every one
lint_off -rule UNUSEDPARAM -file "*/olm_pkg.sv"
// the synchronizer chain output is the asynchronous reset of the logic it feeds, by design
lint_off -rule SYNCASYNCNET -file "*/olm_rst_sync.sv"
// the downlink output is not built in this release, its tready is accepted and ignored
lint_off -rule UNUSEDSIGNAL -file "*/olm_top.sv" -match "*m_dl_ant_tready*"
