rtl/msm_pkg.sv
rtl/msm_fe_pkg.sv
rtl/common/msm_skid.sv
rtl/common/msm_fifo.sv
rtl/common/msm_ram_sp.sv
rtl/common/msm_ram_1r1w.sv
rtl/common/msm_lead_zeros.sv
rtl/common/msm_csa_tree.sv
rtl/common/msm_fp32_operand.sv
rtl/msm_fp32_add.sv
rtl/msm_fp32_mul.sv
rtl/msm_fp_unpack.sv
rtl/msm_fp_pack.sv
rtl/common/msm_radix4_digit.sv
rtl/msm_fp32_sqrt.sv
rtl/msm_fp32_div.sv
rtl/msm_optim_step.sv
rtl/msm_regs_access.sv
rtl/msm_regs_ring.sv
rtl/msm_regs_map.sv
rtl/msm_regs.sv
rtl/msm_placement.sv
rtl/msm_status.sv
rtl/msm_row_locate.sv
rtl/msm_fe_fetch.sv
rtl/msm_fe_job.sv
rtl/msm_fe_offs.sv
rtl/msm_fe_bag.sv
rtl/msm_fe_elem.sv
rtl/msm_fe_classify.sv
rtl/msm_fe_dispatch.sv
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
rtl/msm_sched_hist.sv
rtl/msm_sched.sv
rtl/msm_rde_ids.sv
rtl/msm_rde_port.sv
rtl/msm_rde_wr.sv
rtl/msm_rde.sv
rtl/msm_reducer_accum.sv
rtl/msm_reducer_combine.sv
rtl/msm_reducer.sv
rtl/msm_recip_rom.sv
rtl/msm_merger_add.sv
rtl/msm_merger_release.sv
rtl/msm_merger.sv
rtl/msm_output.sv
rtl/msm_optim_stage.sv
rtl/msm_optim_sumsq.sv
rtl/msm_optim_update.sv
rtl/msm_optim_write.sv
rtl/msm_optim.sv
rtl/msm_landing_span.sv
rtl/msm_landing_issue.sv
rtl/msm_landing_slots.sv
rtl/msm_landing_write.sv
rtl/msm_landing_read.sv
rtl/msm_landing.sv
rtl/msm_secded_enc.sv
rtl/msm_secded_dec.sv
rtl/msm_onchip_enc.sv
rtl/msm_onchip_dec.sv
rtl/msm_onchip_rows.sv
rtl/msm_onchip_merge.sv
rtl/msm_onchip_load.sv
rtl/msm_onchip_scrub.sv
rtl/msm_onchip_turns.sv
rtl/msm_onchip_maint.sv
rtl/msm_onchip_update.sv
rtl/msm_onchip.sv
rtl/msm_top.sv
