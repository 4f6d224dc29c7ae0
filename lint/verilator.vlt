`verilator_config
// the include files hold the shared constants, and each module uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*rtl/fbs/include/*.vh" -match "*"
// the stop flag of a layer end and the deposit strobe are read only by the bound checkers and
// the testbench
lint_off -rule UNUSEDSIGNAL -file "*rtl/mpc_top.v" -match "*pb_end_stopped*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mpc_top.v" -match "*'adm_dep_valid'*"
// the charged bias estimate of an admission is an observation point for the testbench
lint_off -rule UNUSEDSIGNAL -file "*rtl/mpc_top.v" -match "*'adm_charge_*"
// a build without the log leaves the log's event and control nets without a reader
lint_off -rule UNUSEDSIGNAL -file "*rtl/mpc_top.v" -match "*_log_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mpc_top.v" -match "*'reg_time'*"
// two 39-bit program memory macros hold 78 bits, of which a program word uses 65
lint_off -rule UNUSEDSIGNAL -file "*rtl/fbs/mpc_fbs_fetch.v" -match "*'fet_ram_rdata'[77:65]*"
