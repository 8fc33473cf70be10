rtl/msm_pkg.sv
rtl/common/msm_skid.sv
rtl/common/msm_fifo.sv
rtl/common/msm_ram_sp.sv
rtl/common/msm_ram_1r1w.sv
rtl/common/msm_lead_zeros.sv
rtl/common/msm_csa_tree.sv
rtl/common/msm_fp32_operand.sv
rtl/common/msm_radix4_digit.sv
rtl/msm_fp32_add.sv
rtl/msm_fp32_mul.sv
rtl/msm_fp32_sqrt.sv
rtl/msm_fp32_div.sv
rtl/msm_fp_pack.sv
rtl/msm_recip_rom.sv
rtl/msm_optim_step.sv
rtl/msm_optim_stage.sv
rtl/msm_optim_sumsq.sv
rtl/msm_optim_update.sv
rtl/msm_optim_write.sv
rtl/msm_optim.sv
