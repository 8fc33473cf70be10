[tasks]
admit stage
admit_cover stage
admit_bmc stage
pair_stage staged
pair_stage_cover reach
pair_stage_bmc staged

[options]
admit: mode prove
admit: depth 1
admit_cover: mode cover
admit_cover: depth 24
admit_bmc: mode bmc
admit_bmc: depth 20
pair_stage: mode prove
pair_stage_cover: mode cover
pair_stage_cover: depth 20
pair_stage_bmc: mode bmc
pair_stage_bmc: depth 16

[engines]
admit: smtbmc bitwuzla
admit_cover: smtbmc yices
admit_bmc: abc bmc3
pair_stage: abc pdr
pair_stage_cover: smtbmc yices
pair_stage_bmc: abc bmc3

[script]
stage: read_slang --blackboxed-module msm_ram_1r1w msm_pkg.sv msm_ram_1r1w.sv fakeregfile_32x46.sv msm_optim_stage.sv msm_optim_stage_formal.sv --top msm_optim_stage_formal
stage: hierarchy -top msm_optim_stage_formal
stage: chformal -assert -remove c:a_*_stable c:a_on_no_state c:a_load_row c:a_on_fmt c:a_off_fmt c:a_state_adagrad
stage: cutpoint -blackbox
stage: prep -top msm_optim_stage_formal
stage: flatten
staged: read_slang -G PAIR=1 msm_pkg.sv msm_ram_1r1w.sv fakeregfile_32x46.sv msm_optim_stage.sv msm_optim_stage_formal.sv --top msm_optim_stage_formal
staged: hierarchy -top msm_optim_stage_formal
staged: chformal -assert -remove c:a_*_stable c:a_on_no_state c:a_load_row c:a_on_fmt c:a_off_fmt c:a_state_adagrad
staged: prep -top msm_optim_stage_formal
staged: flatten
reach: read_slang -G PAIR=1 -G RAM_KEPT=0 --blackboxed-module msm_ram_1r1w msm_pkg.sv msm_ram_1r1w.sv fakeregfile_32x46.sv msm_optim_stage.sv msm_optim_stage_formal.sv --top msm_optim_stage_formal
reach: hierarchy -top msm_optim_stage_formal
reach: chformal -assert -remove
reach: cutpoint -blackbox
reach: prep -top msm_optim_stage_formal
reach: flatten
memory_map
opt -fast
simplemap t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce
splitcells
opt_clean
splitcells
opt_clean

[files]
../../../rtl/msm_pkg.sv
../../../rtl/common/msm_ram_1r1w.sv
../../../rtl/macros/fakeregfile_32x46.sv
../../../rtl/msm_optim_stage.sv
msm_optim_stage_formal.sv
