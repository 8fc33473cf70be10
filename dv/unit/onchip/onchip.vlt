`verilator_config
// the shared package serves every unit, so one unit alone leaves parts of it unused
lint_off -rule UNUSEDPARAM -file "*/msm_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/msm_pkg.sv" -match "*port_hash*"
