rtl/msm_pkg.sv
rtl/common/msm_skid.sv
rtl/common/msm_fifo.sv
rtl/common/msm_ram_sp.sv
rtl/common/msm_ram_1r1w.sv
rtl/msm_secded_enc.sv
rtl/msm_secded_dec.sv
rtl/msm_onchip_enc.sv
rtl/msm_onchip_dec.sv
rtl/msm_onchip_merge.sv
rtl/msm_onchip_load.sv
rtl/msm_onchip_rows.sv
rtl/msm_onchip_scrub.sv
rtl/msm_onchip_turns.sv
rtl/msm_onchip_maint.sv
rtl/msm_onchip_update.sv
rtl/msm_onchip.sv
