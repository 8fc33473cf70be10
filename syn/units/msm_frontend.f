rtl/msm_pkg.sv
rtl/msm_fe_pkg.sv
rtl/common/msm_skid.sv
rtl/common/msm_fifo.sv
rtl/common/msm_ram_sp.sv
rtl/common/msm_ram_1r1w.sv
rtl/common/msm_csa_tree.sv
rtl/msm_row_locate.sv
rtl/msm_fe_bag.sv
rtl/msm_fe_classify.sv
rtl/msm_fe_dispatch.sv
rtl/msm_fe_elem.sv
rtl/msm_fe_fetch.sv
rtl/msm_fe_job.sv
rtl/msm_fe_offs.sv
rtl/msm_fe_chunk.sv
rtl/msm_fe_refs.sv
rtl/msm_fe_bwd_tables.sv
rtl/msm_fe_bwd_walk.sv
rtl/msm_fe_bwd_disp.sv
rtl/msm_fe_bwd.sv
rtl/msm_fe_streams.sv
rtl/msm_fe_fwd.sv
rtl/msm_fe_pl_select.sv
rtl/msm_frontend.sv
