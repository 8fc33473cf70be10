# Tasks are ranked in the order below. A task assumes properties of other tasks in the
# cycles before (the held assumptions of the wrapper), never those of step and drain, which
# make prove leaves out. It may also assume, in the same cycle, helpers proved by tasks of
# a lower rank. Rank 1 assumes none in the same cycle.
#   1  slot order credit chain single ring queue request written clear reader
#   2  pairs arrival0-3 beats0-3 taken
#   3  apart
#   4  write land bound
#   5  step
#   6  drain
# The tasks tagged small hold the scheduler to 8 lines, 2 slots and 2 readers of credit.
# Their reachable states are among those of the full pool, so they rest on every task
# above but bound, step and drain. pool proves that the credits held stay within the
# pool. The drain bound of 24 cycles at that size is then checked in four phases, each a
# bounded run from any state that the held assumptions, pool and the earlier phases
# allow in its first quiet cycle: quiet1 from quiet cycle 0 to 3, quiet2 to 11, quiet3
# to 12 and quiet4 to 24. reach shows that the start of quiet4, which carries every
# phase, can still hold credits in quiet cycle 23 and runs on through cycle 24, where
# the bound is checked. longest reaches credits held in quiet cycle 19 from reset. The
# two covers keep their traces as witness files only, since a VCD of this model takes
# minutes to write.
# The tasks cut inputs that their properties do not rest on (cutpoints) and drop the
# assumptions they do not need, which only widens what is proved. The arrival and beats
# invariants are proved a quarter of the lines at a time (h_arrival_0 to 3, h_beats_0 to 3),
# which together make up h_land_arrival and h_land_beats. Their parts and taken rest on
# h_ring_single, which spells out line by line what h_ring_apart says of pairs of slots.

[tasks]
slot proof bitwuzla slots
order proof bitwuzla readers
credit proof bitwuzla credits
chain proof bitwuzla positions
single proof bitwuzla
ring proof bitwuzla positions
pairs proof bitwuzla
apart proof bitwuzla
queue proof bitwuzla lines
request proof bitwuzla lines
arrival0 proof bitwuzla lines arrival
arrival1 proof bitwuzla lines arrival
arrival2 proof bitwuzla lines arrival
arrival3 proof bitwuzla lines arrival
beats0 proof bitwuzla lines beats
beats1 proof bitwuzla lines beats
beats2 proof bitwuzla lines beats
beats3 proof bitwuzla lines beats
written proof bitwuzla lines
clear proof bitwuzla lines
taken proof bitwuzla readout
reader proof bitwuzla readout
write proof bitwuzla after
land proof bitwuzla after
bound proof bitwuzla after
step proof bitwuzla after
drain proof bitwuzla after
pool proof bitwuzla small
quiet1 bitwuzla small start phase
quiet2 bitwuzla small start phase
quiet3 bitwuzla small start phase
quiet4 bitwuzla small start phase
reach bitwuzla small start
longest bitwuzla small
bmc abc
cover bitwuzla

[options]
proof: mode prove
proof: depth 1
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 16
phase: mode bmc
quiet1: depth 4
quiet2: depth 9
quiet3: depth 2
quiet4: depth 13
reach: mode cover
reach: depth 14
reach: vcd off
longest: mode cover
longest: depth 24
longest: vcd off

[engines]
bitwuzla: smtbmc bitwuzla
abc: abc bmc3

[script]
~small: read_slang -f landing.f --top msm_landing_formal
pool: read_slang -f landing.f --top msm_landing_formal -G POOL_LINES=8 -G POOL_DRAIN=24
quiet1: read_slang -f landing.f --top msm_landing_formal -G POOL_LINES=8 -G POOL_DRAIN=24 -G FROM_QUIET=1 -G START_QUIET=0
quiet2: read_slang -f landing.f --top msm_landing_formal -G POOL_LINES=8 -G POOL_DRAIN=24 -G FROM_QUIET=1 -G START_QUIET=3
quiet3: read_slang -f landing.f --top msm_landing_formal -G POOL_LINES=8 -G POOL_DRAIN=24 -G FROM_QUIET=1 -G START_QUIET=11
quiet4: read_slang -f landing.f --top msm_landing_formal -G POOL_LINES=8 -G POOL_DRAIN=24 -G FROM_QUIET=1 -G START_QUIET=12
reach: read_slang -f landing.f --top msm_landing_formal -G POOL_LINES=8 -G POOL_DRAIN=24 -G FROM_QUIET=1 -G START_QUIET=12
longest: read_slang -f landing.f --top msm_landing_formal -G POOL_LINES=8 -G POOL_DRAIN=20
# helpers of a lower rank, assumed in the same cycle
pairs: chformal -assert2assume c:h_ring_chain c:h_ring_order c:h_slot_ring c:h_slot_shape %u %u %u
beats: chformal -assert2assume c:h_ring_single
arrival: chformal -assert2assume c:h_ring_single
taken: chformal -assert2assume c:h_ring_single
apart: chformal -assert2assume c:h_ring_chain c:h_ring_order c:h_ring_pairs c:h_ring_credit c:h_slot_ring c:h_slot_shape %u %u %u %u %u
after: chformal -assert2assume c:h_land_* c:h_slot_* c:h_order_* c:h_ring_* %u %u %u c:h_land_lines %d
step: chformal -assert2assume c:h_drain_bound c:h_drain_done %u
drain: chformal -assert2assume c:h_drain_*
start: chformal -assert2assume c:h_credit_pool
# what each task proves
slot: chformal -assert -remove c:* c:h_slot_* c:p_alloc_slot %u c:p_free %u c:p_push %u c:p_waiters %u c:p_done %u %d
order: chformal -assert -remove c:* c:h_order_* c:p_order %u %d
credit: chformal -assert -remove c:* c:h_ring_credit c:p_credits %u %d
chain: chformal -assert -remove c:* c:h_ring_chain %d
ring: chformal -assert -remove c:* c:h_ring_order %d
single: chformal -assert -remove c:* c:h_ring_single %d
pairs: chformal -assert -remove c:* c:h_ring_pairs %d
apart: chformal -assert -remove c:* c:h_ring_apart c:p_alloc_lines %u %d
queue: chformal -assert -remove c:* c:h_land_queue %d
request: chformal -assert -remove c:* c:h_land_request %d
arrival0: chformal -assert -remove c:* c:h_arrival_0 %d
arrival1: chformal -assert -remove c:* c:h_arrival_1 %d
arrival2: chformal -assert -remove c:* c:h_arrival_2 %d
arrival3: chformal -assert -remove c:* c:h_arrival_3 %d
beats0: chformal -assert -remove c:* c:h_beats_0 %d
beats1: chformal -assert -remove c:* c:h_beats_1 %d
beats2: chformal -assert -remove c:* c:h_beats_2 %d
beats3: chformal -assert -remove c:* c:h_beats_3 %d
written: chformal -assert -remove c:* c:h_land_written %d
clear: chformal -assert -remove c:* c:h_land_clear %d
taken: chformal -assert -remove c:* c:h_land_taken %d
reader: chformal -assert -remove c:* c:h_land_reader %d
write: chformal -assert -remove c:* c:h_land_lines c:p_write %u %d
land: chformal -assert -remove c:* c:p_take c:p_read %u %d
bound: chformal -assert -remove c:* c:h_drain_bound c:h_drain_done %u %d
step: chformal -assert -remove c:* c:h_drain_step %d
drain: chformal -assert -remove c:* c:p_drain %d
pool: chformal -assert -remove c:* c:h_credit_pool %d
phase: chformal -assert -remove c:* c:p_drain c:h_quiet_* %u %d
reach: chformal -assert -remove
longest: chformal -assert -remove
bmc: chformal -assert -remove c:h_*
cover: chformal -assert -remove
cover: chformal -cover -remove c:c_drain_*
reach: chformal -cover -remove c:* c:c_drain_* %d
longest: chformal -cover -remove c:* c:c_drain_late %d
proof: chformal -cover -remove
bmc: chformal -cover -remove
phase: chformal -cover -remove
# what each task rests on in the cycles before
slots: chformal -assume -remove c:held_ring_chain c:held_ring_order c:held_ring_pairs c:held_ring_apart c:held_alloc_lines c:held_land_* c:held_take c:held_read c:held_write c:held_drain* %u %u %u %u %u %u %u %u %u
readers: chformal -assume -remove c:held_ring_* c:held_alloc_lines c:held_credits c:held_land_* c:held_take c:held_read c:held_write c:held_drain* %u %u %u %u %u %u %u
credits: chformal -assume -remove c:held_order_walk c:held_order_refs c:held_land_* c:held_take c:held_read c:held_write c:held_drain* %u %u %u %u %u %u
positions: chformal -assume -remove c:*e_beat_* c:*e_quiet* c:e_iss_tag c:e_iss_stable %u %u %u
positions: chformal -assume -remove c:held_* c:held_slot_ring c:held_slot_shape c:held_ring_credit c:held_credits c:held_ring_chain c:held_ring_order c:held_ring_pairs %u %u %u %u %u %u %d
single: chformal -assume -remove c:held_* c:held_alloc_lines %d
single: chformal -assume -remove c:e_iss_* c:*e_beat_* c:*e_quiet* %u %u
pairs: chformal -assume -remove c:held_* c:*e_beat_* c:*e_quiet* %u %u
apart: chformal -assume -remove c:held_* c:held_credits %d
lines: chformal -assume -remove c:*e_quiet* c:e_iss_tag c:e_iss_stable c:e_iss_credit %u %u %u
queue: chformal -assume -remove c:held_* c:held_land_queue c:held_land_lines c:held_land_request c:held_ring_apart c:held_slot_ring c:held_slot_shape %u %u %u %u %u %d
request: chformal -assume -remove c:held_* c:held_land_request c:held_land_lines c:held_land_taken c:held_land_queue c:held_ring_apart c:held_slot_ring c:held_slot_shape c:held_slot_state c:held_free c:held_alloc_slot c:held_alloc_lines %u %u %u %u %u %u %u %u %u %u %d
arrival: chformal -assume -remove c:held_* c:held_land_lines c:held_land_request c:held_land_taken c:held_land_queue c:held_ring_apart c:held_slot_ring c:held_slot_shape c:held_slot_state c:held_free c:held_alloc_slot c:held_alloc_lines %u %u %u %u %u %u %u %u %u %u %d
beats: chformal -assume -remove c:held_* c:held_land_lines c:held_land_request c:held_ring_apart c:held_slot_ring c:held_slot_shape c:held_alloc_slot c:held_alloc_lines %u %u %u %u %u %u %d
written: chformal -assume -remove c:held_* c:held_land_lines c:held_land_queue c:held_ring_apart c:held_slot_ring c:held_slot_shape c:held_alloc_slot c:held_alloc_lines %u %u %u %u %u %u %d
clear: chformal -assume -remove c:held_* c:held_land_lines c:held_land_request c:held_slot_ring c:held_slot_shape c:held_alloc_slot %u %u %u %u %d
readout: chformal -assume -remove c:*e_quiet* c:e_iss_tag c:e_iss_stable %u %u
readout: chformal -assume -remove c:held_* c:held_land_taken c:held_land_reader c:held_land_lines c:held_land_request c:held_land_queue c:held_ring_apart c:held_slot_ring c:held_slot_shape c:held_slot_state c:held_order_refs c:held_order_rows c:held_free c:held_done c:held_push c:held_alloc_slot c:held_alloc_lines c:held_write %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %u %d
after: chformal -assume -remove c:held_drain_step c:held_drain %u
pool: chformal -assume -remove c:held_* c:held_credits %d
start: chformal -assume -remove c:held_drain*
cover: chformal -assume -remove c:held_*
bmc: chformal -assume -remove c:held_*
longest: chformal -assume -remove c:held_*
prep -top msm_landing_formal
# bank data and the merge directory are cut: the properties are about control
cutpoint w:u_dut.rd_data w:u_dut.u_issue.dir_rdata w:u_dut.u_issue.insert_word_r
# the reader's frees and credits, and the merge choice, where a task does not rest on them
positions: cutpoint w:u_dut.done_valid w:u_dut.done_slot w:u_dut.u_read.o_reader_credit w:u_dut.u_issue.merge w:u_dut.merge_slot
single: cutpoint w:u_dut.alloc_valid w:u_dut.alloc_slot w:u_dut.alloc_base w:u_dut.alloc_lines w:u_dut.free_valid
apart: cutpoint w:u_dut.done_valid w:u_dut.done_slot w:u_dut.u_read.o_reader_credit
lines: cutpoint w:u_dut.rd_en w:u_dut.done_valid w:u_dut.done_slot w:u_dut.u_read.o_reader_credit w:u_dut.u_issue.merge w:u_dut.merge_slot
readout: cutpoint w:u_dut.rd_en w:u_dut.u_issue.merge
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
