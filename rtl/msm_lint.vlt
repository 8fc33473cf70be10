`verilator_config
// unused package constants document the specification
lint_off -rule UNUSEDPARAM -file "*/msm_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/msm_fe_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/msm_xchg_pkg.sv"
