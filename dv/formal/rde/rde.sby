# read: one table port's read IDs (msm_rde_port_formal).
# write: one write side alone, its input assumed (msm_rde_wr_formal).
# pair: the read engine with its read side idle and both write sides at IDS = 4, the input
# framing assumed at the engine and proved at each write side (msm_rde_pair_formal).
# live: the pair build under bounds on the memory and the optimizer, with bursts of up to four
# beats. It assumes the properties and helpers that wpair proves on the wider environment, and
# proves the bounded return (f_age, f_drain), the own-cycle bound (f_own) and h_limit.
# The bmc tasks are bounded runs from reset that give the traces of the planted faults.

[tasks]
pool read
cover read
bmc read
wpool write
wcover write
wbmc write
wpair pair
wpcover pair
wpbmc pair
wlive live
wlbmc live
wlcover live

[options]
pool: mode prove
pool: depth 1
cover: mode cover
cover: depth 24
bmc: mode bmc
bmc: depth 24
wpool: mode prove
wpool: depth 1
wcover: mode cover
wcover: depth 24
wbmc: mode bmc
wbmc: depth 24
wpair: mode prove
wpair: depth 1
wpcover: mode cover
wpcover: depth 24
wpbmc: mode bmc
wpbmc: depth 24
wlive: mode prove
wlive: depth 22
wlbmc: mode bmc
wlbmc: depth 32
wlcover: mode cover
wlcover: depth 28

[engines]
pool: smtbmc bitwuzla
cover: smtbmc yices
bmc: abc bmc3
wpool: smtbmc bitwuzla
wcover: smtbmc yices
wbmc: abc bmc3
wpair: smtbmc bitwuzla
wpcover: smtbmc yices
wpbmc: abc bmc3
wlive: smtbmc bitwuzla
wlbmc: abc bmc3
wlcover: smtbmc yices

[script]
read: read_slang msm_pkg.sv msm_fifo.sv msm_ram_1r1w.sv msm_skid.sv msm_rde_ids.sv msm_rde_port.sv msm_rde_port_formal.sv --top msm_rde_port_formal
read: prep -top msm_rde_port_formal
write: read_slang msm_pkg.sv msm_fifo.sv msm_ram_1r1w.sv msm_skid.sv msm_rde_ids.sv msm_rde_wr.sv msm_rde_wr_check.sv msm_rde_wr_formal.sv --top msm_rde_wr_formal
write: prep -top msm_rde_wr_formal
write: chformal -assert -remove c:*f_own
pair: read_slang msm_pkg.sv msm_fifo.sv msm_ram_1r1w.sv msm_skid.sv msm_rde_ids.sv msm_rde_port.sv msm_rde_wr.sv msm_rde.sv msm_rde_wr_check.sv msm_rde_pair_formal.sv --top msm_rde_pair_formal
live: read_slang -G LIVE=1 -G BURST_LIMIT=4 -G AGE_BOUND=13 -G QUIET_BOUND=9 msm_pkg.sv msm_fifo.sv msm_ram_1r1w.sv msm_skid.sv msm_rde_ids.sv msm_rde_port.sv msm_rde_wr.sv msm_rde.sv msm_rde_wr_check.sv msm_rde_pair_formal.sv --top msm_rde_pair_formal
pair: prep -top msm_rde_pair_formal
pair: chformal -assert -remove c:*f_own
live: prep -top msm_rde_pair_formal
live: chformal -assert2assume c:*h_lists c:*h_ids c:*h_beats c:*h_stream c:*h_ports c:*h_held c:*f_alloc_free c:*f_aw_once c:*f_w_last c:*f_return c:*f_free_count c:*f_bready c:*f_idle c:*f_steer c:*f_wr_framing c:*f_wr_stable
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
../../../rtl/common/msm_ram_1r1w.sv
../../../rtl/common/msm_skid.sv
../../../rtl/msm_rde_ids.sv
../../../rtl/msm_rde_port.sv
../../../rtl/msm_rde_wr.sv
../../../rtl/msm_rde.sv
msm_rde_port_formal.sv
msm_rde_wr_check.sv
msm_rde_wr_formal.sv
msm_rde_pair_formal.sv
