[tasks]
slot proof bitwuzla slots
ring proof yices positions
credit proof bitwuzla credits
apart proof yices lines
order proof bitwuzla readers
write proof yices landing
land proof bitwuzla landing
drain proof bitwuzla
bmc abc
cover bitwuzla

[options]
proof: mode prove
proof: depth 1
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 16

[engines]
bitwuzla: smtbmc bitwuzla
yices: smtbmc yices
abc: abc bmc3

[script]
read_slang -f landing.f --top msm_landing_formal
slot: chformal -assert -remove c:* c:h_slot_* c:p_alloc_slot %u c:p_free %u c:p_push %u c:p_waiters %u c:p_done %u %d
ring: chformal -assert -remove c:* c:h_ring_chain c:h_ring_order %u %d
credit: chformal -assert -remove c:* c:h_ring_credit c:p_credits %u %d
apart: chformal -assert -remove c:* c:p_alloc_lines %d
order: chformal -assert -remove c:* c:h_order_* c:p_order %u %d
write: chformal -assert -remove c:* c:h_land_queue c:h_land_request %u c:h_land_lines %u c:p_write %u %d
land: chformal -assert -remove c:* c:h_land_reader c:p_take %u c:p_read %u %d
drain: chformal -assert -remove c:* c:h_drain_* c:p_drain %u %d
bmc: chformal -assert -remove c:h_*
cover: chformal -assert -remove
proof: chformal -cover -remove
bmc: chformal -cover -remove
# each task keeps only the assumptions its proof rests on
slots: chformal -assume -remove c:held_ring_chain c:held_ring_order c:held_alloc_lines c:held_land_queue c:held_land_request c:held_land_lines c:held_land_reader c:held_take c:held_read c:held_write c:held_drain c:held_drain_bound c:held_drain_step c:held_drain_done %u %u %u %u %u %u %u %u %u %u %u %u %u
readers: chformal -assume -remove c:held_ring_chain c:held_ring_order c:held_ring_credit c:held_alloc_lines c:held_credits c:held_land_queue c:held_land_request c:held_land_lines c:held_land_reader c:held_take c:held_read c:held_write c:held_drain c:held_drain_bound c:held_drain_step c:held_drain_done %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u
credits: chformal -assume -remove c:held_order_walk c:held_order_refs c:held_land_queue c:held_land_request c:held_land_lines c:held_land_reader c:held_take c:held_read c:held_write c:held_drain c:held_drain_bound c:held_drain_step c:held_drain_done %u %u %u %u %u %u %u %u %u %u %u %u
lines: chformal -assume -remove c:held_order_rows c:held_order_walk c:held_order_refs c:held_land_queue c:held_land_request c:held_land_lines c:held_land_reader c:held_take c:held_read c:held_write c:held_drain c:held_drain_bound c:held_drain_step c:held_drain_done %u %u %u %u %u %u %u %u %u %u %u %u %u
positions: chformal -assume -remove c:held_order c:held_order_rows c:held_order_walk c:held_order_refs c:held_land_queue c:held_land_request c:held_land_lines c:held_land_reader c:held_take c:held_read c:held_write c:held_drain c:held_drain_bound c:held_drain_step c:held_drain_done c:held_alloc_lines c:held_waiters c:held_done %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u
landing: chformal -assume -remove c:held_drain c:held_drain_bound c:held_drain_step c:held_drain_done %u %u %u
cover: chformal -assume -remove c:held_*
bmc: chformal -assume -remove c:held_*
prep -top msm_landing_formal
# bank data and the merge directory are cut: the properties are about control
cutpoint w:u_dut.rd_data w:u_dut.u_issue.dir_rdata w:u_dut.u_issue.insert_word_r
memory_map
opt -fast
splitcells
opt_clean

[files]
landing.f
../../../rtl/msm_pkg.sv
../../../rtl/common/msm_fifo.sv
../../../rtl/common/msm_ram_sp.sv
../../../rtl/common/msm_ram_1r1w.sv
../../../rtl/msm_landing_span.sv
../../../rtl/msm_landing_issue.sv
../../../rtl/msm_landing_slots.sv
../../../rtl/msm_landing_write.sv
../../../rtl/msm_landing_read.sv
../../../rtl/msm_landing.sv
msm_landing_check.sv
msm_landing_formal.sv
