[tasks]
slot proof bitwuzla
ring proof yices
apart proof yices
order proof bitwuzla
write proof yices
land proof bitwuzla
drain proof bitwuzla
cover bitwuzla

[options]
proof: mode prove
proof: depth 1
cover: mode cover
cover: depth 24

[engines]
bitwuzla: smtbmc bitwuzla
yices: smtbmc yices

[script]
read_slang -f landing.f --top msm_landing_formal
slot: chformal -assert -remove c:* c:h_slot_* c:u_check.a_alloc_slot c:u_check.a_free %u c:u_check.a_push %u c:u_check.a_waiters %u c:u_check.a_done %u %d
ring: chformal -assert -remove c:* c:h_ring_* c:u_check.a_credits %u %d
apart: chformal -assert -remove c:* c:u_check.a_alloc_lines %d
order: chformal -assert -remove c:* c:h_order_* c:u_check.a_order %u %d
write: chformal -assert -remove c:* c:h_land_queue c:h_land_request %u c:h_land_lines %u c:u_check.a_write %u %d
land: chformal -assert -remove c:* c:h_land_reader c:u_check.a_take %u c:u_check.a_read %u %d
drain: chformal -assert -remove c:* c:h_drain_* c:u_check.a_drain %u %d
cover: chformal -assert -remove
proof: chformal -cover -remove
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
