[tasks]
slots
order
accept
cover
bmc

[options]
slots: mode prove
slots: depth 1
order: mode prove
order: depth 1
accept: mode prove
cover: mode cover
cover: depth 18
bmc: mode bmc
bmc: depth 24

[engines]
slots: smtbmc bitwuzla
order: smtbmc bitwuzla
accept: abc pdr
cover: smtbmc yices
bmc: abc bmc3

[script]
slots: read_slang -G CREDIT_AT_RELEASE=1 --blackboxed-module msm_fp32_add --blackboxed-module msm_fp32_mul --blackboxed-module msm_recip_rom msm_pkg.sv msm_fifo.sv msm_ram_sp.sv msm_ram_1r1w.sv msm_skid.sv fakeram7_64x256.sv fakeregfile_32x46.sv msm_lead_zeros.sv msm_csa_tree.sv msm_fp32_operand.sv msm_fp32_add.sv msm_fp32_mul.sv msm_recip_rom.sv msm_merger_add.sv msm_merger_release.sv msm_merger.sv msm_merger_formal.sv --top msm_merger_formal
order: read_slang -G PATHS_IDLE=1 --blackboxed-module msm_fp32_add --blackboxed-module msm_fp32_mul --blackboxed-module msm_recip_rom msm_pkg.sv msm_fifo.sv msm_ram_sp.sv msm_ram_1r1w.sv msm_skid.sv fakeram7_64x256.sv fakeregfile_32x46.sv msm_lead_zeros.sv msm_csa_tree.sv msm_fp32_operand.sv msm_fp32_add.sv msm_fp32_mul.sv msm_recip_rom.sv msm_merger_add.sv msm_merger_release.sv msm_merger.sv msm_merger_formal.sv --top msm_merger_formal
accept: read_slang -G CREDIT_AT_RELEASE=1 --blackboxed-module msm_fp32_add --blackboxed-module msm_fp32_mul --blackboxed-module msm_recip_rom msm_pkg.sv msm_fifo.sv msm_ram_sp.sv msm_ram_1r1w.sv msm_skid.sv fakeram7_64x256.sv fakeregfile_32x46.sv msm_lead_zeros.sv msm_csa_tree.sv msm_fp32_operand.sv msm_fp32_add.sv msm_fp32_mul.sv msm_recip_rom.sv msm_merger_add.sv msm_merger_release.sv msm_merger.sv msm_merger_formal.sv --top msm_merger_formal
cover: read_slang -G DIM_LIMIT=16 --blackboxed-module msm_fp32_add --blackboxed-module msm_fp32_mul --blackboxed-module msm_recip_rom msm_pkg.sv msm_fifo.sv msm_ram_sp.sv msm_ram_1r1w.sv msm_skid.sv fakeram7_64x256.sv fakeregfile_32x46.sv msm_lead_zeros.sv msm_csa_tree.sv msm_fp32_operand.sv msm_fp32_add.sv msm_fp32_mul.sv msm_recip_rom.sv msm_merger_add.sv msm_merger_release.sv msm_merger.sv msm_merger_formal.sv --top msm_merger_formal
bmc: read_slang -G DIM_LIMIT=16 --blackboxed-module msm_fp32_add --blackboxed-module msm_fp32_mul --blackboxed-module msm_recip_rom msm_pkg.sv msm_fifo.sv msm_ram_sp.sv msm_ram_1r1w.sv msm_skid.sv fakeram7_64x256.sv fakeregfile_32x46.sv msm_lead_zeros.sv msm_csa_tree.sv msm_fp32_operand.sv msm_fp32_add.sv msm_fp32_mul.sv msm_recip_rom.sv msm_merger_add.sv msm_merger_release.sv msm_merger.sv msm_merger_formal.sv --top msm_merger_formal
cutpoint -blackbox
cutpoint t:$mem_v2 n:*g_64x256.u_macro.mem %i
cutpoint t:$mem_v2 n:*g_32x46.u_macro.mem %i n:*g_col[0].g_32x46.u_macro.mem %d
slots: cutpoint w:u_dut.u_release.fifo_count
accept: cutpoint w:u_dut.u_release.fifo_count w:u_dut.rel_rd_valid w:u_dut.rel_rd_bank w:u_dut.head_first*
slots: chformal -assert -remove c:f_order c:f_slot_free c:f_accept c:h_out
order: cutpoint w:u_dut.complete w:u_dut.wb_busy
order: chformal -assert2assume c:h_complete
order: chformal -assert -remove c:h_slots c:h_skid c:h_commit c:h_add c:f_release c:f_slot_clean c:f_add_once c:f_no_hazard c:f_accept
accept: chformal -assert2assume c:f_read_spacing
accept: chformal -assert -remove c:* c:f_accept %d
hierarchy -top msm_merger_formal
prep -top msm_merger_formal
memory_map
opt -fast
simplemap t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce
splitcells
opt_clean
splitcells
opt_clean

[files]
../../../rtl/msm_pkg.sv
../../../rtl/common/msm_fifo.sv
../../../rtl/common/msm_ram_sp.sv
../../../rtl/common/msm_ram_1r1w.sv
../../../rtl/common/msm_skid.sv
../../../rtl/macros/fakeram7_64x256.sv
../../../rtl/macros/fakeregfile_32x46.sv
../../../rtl/common/msm_lead_zeros.sv
../../../rtl/common/msm_csa_tree.sv
../../../rtl/common/msm_fp32_operand.sv
../../../rtl/msm_fp32_add.sv
../../../rtl/msm_fp32_mul.sv
../../../rtl/msm_recip_rom.sv
../../../rtl/msm_merger_add.sv
../../../rtl/msm_merger_release.sv
../../../rtl/msm_merger.sv
msm_merger_formal.sv
