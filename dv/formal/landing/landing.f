msm_pkg.sv
msm_fifo.sv
msm_ram_sp.sv
msm_ram_1r1w.sv
msm_landing_span.sv
msm_landing_issue.sv
msm_landing_slots.sv
msm_landing_write.sv
msm_landing_read.sv
msm_landing.sv
msm_landing_check.sv
msm_landing_formal.sv
