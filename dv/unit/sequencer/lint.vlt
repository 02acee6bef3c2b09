`verilator_config
// The package serves every unit, so most of its constants are unused here
lint_off -rule UNUSEDPARAM -file "*/lnl_pkg.sv"
// The sequencer needs no armed, running, halt, ended or LBIST-phase flag from the
// broadcast
lint_off -rule UNUSEDSIGNAL -file "*/lnl_session_if.sv" -match "*'armed'*"
lint_off -rule UNUSEDSIGNAL -file "*/lnl_session_if.sv" -match "*'running'*"
lint_off -rule UNUSEDSIGNAL -file "*/lnl_session_if.sv" -match "*'halt'*"
lint_off -rule UNUSEDSIGNAL -file "*/lnl_session_if.sv" -match "*'lbist_active'*"
lint_off -rule UNUSEDSIGNAL -file "*/lnl_session_if.sv" -match "*'ended'*"
