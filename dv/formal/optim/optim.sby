[tasks]
admit stage
admit_cover stage
admit_bmc stage
pair_stage staged
pair_stage_cover reach
pair_stage_bmc staged
pair whole
pair_bmc whole
pair_cover whole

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
pair: mode prove
pair: depth 1
pair_bmc: mode bmc
pair_bmc: depth 14
pair_cover: mode cover
pair_cover: depth 16

[engines]
admit: smtbmc bitwuzla
admit_cover: smtbmc yices
admit_bmc: abc bmc3
pair_stage: abc pdr
pair_stage_cover: smtbmc yices
pair_stage_bmc: abc bmc3
pair: smtbmc bitwuzla
pair_bmc: abc bmc3
pair_cover: smtbmc yices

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
whole: read_slang --blackboxed-module msm_fifo --blackboxed-module msm_ram_1r1w --blackboxed-module msm_optim_sumsq --blackboxed-module msm_optim_step --blackboxed-module msm_optim_update --blackboxed-module msm_optim_write --blackboxed-module msm_recip_rom --blackboxed-module msm_fp32_add --blackboxed-module msm_fp32_mul --blackboxed-module msm_fp32_sqrt --blackboxed-module msm_fp32_div --blackboxed-module msm_fp_pack msm_pkg.sv msm_fifo.sv msm_skid.sv msm_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv msm_lead_zeros.sv msm_csa_tree.sv msm_fp32_operand.sv msm_radix4_digit.sv msm_fp32_add.sv msm_fp32_mul.sv msm_fp32_sqrt.sv msm_fp32_div.sv msm_fp_pack.sv msm_recip_rom.sv msm_optim_sumsq.sv msm_optim_step.sv msm_optim_update.sv msm_optim_write.sv msm_optim_stage.sv msm_optim.sv msm_optim_formal.sv --top msm_optim_formal
whole: hierarchy -top msm_optim_formal
whole: chformal -assert -remove c:a_buf_bound c:a_bags_bound c:a_live_bound c:a_job_between_jobs c:a_upd_stable c:a_rec_kind c:a_state_adagrad c:a_on_fmt c:a_off_fmt
pair: chformal -assert -remove c:a_*
pair: chformal -cover -remove
pair: chformal -assume -remove c:e_freed
pair_bmc: chformal -assert -remove c:h_*
whole: cutpoint -blackbox
whole: prep -top msm_optim_formal
whole: flatten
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
../../../rtl/common/msm_fifo.sv
../../../rtl/common/msm_skid.sv
../../../rtl/macros/fakeregfile_64x64.sv
../../../rtl/common/msm_lead_zeros.sv
../../../rtl/common/msm_csa_tree.sv
../../../rtl/common/msm_fp32_operand.sv
../../../rtl/common/msm_radix4_digit.sv
../../../rtl/msm_fp32_add.sv
../../../rtl/msm_fp32_mul.sv
../../../rtl/msm_fp32_sqrt.sv
../../../rtl/msm_fp32_div.sv
../../../rtl/msm_fp_pack.sv
../../../rtl/msm_recip_rom.sv
../../../rtl/msm_optim_sumsq.sv
../../../rtl/msm_optim_step.sv
../../../rtl/msm_optim_update.sv
../../../rtl/msm_optim_write.sv
../../../rtl/msm_optim_stage.sv
../../../rtl/msm_optim.sv
msm_optim_stage_formal.sv
msm_optim_formal.sv
