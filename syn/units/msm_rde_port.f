rtl/msm_pkg.sv
rtl/common/msm_skid.sv
rtl/common/msm_fifo.sv
rtl/common/msm_ram_sp.sv
rtl/common/msm_ram_1r1w.sv
rtl/msm_rde_ids.sv
rtl/msm_rde_port.sv
