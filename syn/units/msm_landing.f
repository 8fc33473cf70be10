rtl/msm_pkg.sv
rtl/common/msm_skid.sv
rtl/common/msm_fifo.sv
rtl/common/msm_ram_sp.sv
rtl/common/msm_ram_1r1w.sv
rtl/msm_landing_span.sv
rtl/msm_landing_issue.sv
rtl/msm_landing_read.sv
rtl/msm_landing_slots.sv
rtl/msm_landing_write.sv
rtl/msm_landing.sv
