rtl/msm_pkg.sv
rtl/common/msm_skid.sv
rtl/common/msm_fifo.sv
rtl/common/msm_ram_sp.sv
rtl/common/msm_ram_1r1w.sv
rtl/common/msm_lead_zeros.sv
rtl/common/msm_csa_tree.sv
rtl/common/msm_fp32_operand.sv
rtl/msm_fp32_add.sv
rtl/msm_fp32_mul.sv
rtl/msm_recip_rom.sv
rtl/msm_merger_add.sv
rtl/msm_merger_release.sv
rtl/msm_merger.sv
