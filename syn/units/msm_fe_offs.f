rtl/msm_pkg.sv
rtl/common/msm_fifo.sv
rtl/common/msm_ram_sp.sv
rtl/common/msm_ram_1r1w.sv
rtl/msm_fe_offs.sv
