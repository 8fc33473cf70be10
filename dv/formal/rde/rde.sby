[tasks]
pool read
cover read
bmc read
wpool write
wcover write
wbmc write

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

[engines]
pool: smtbmc bitwuzla
cover: smtbmc yices
bmc: abc bmc3
wpool: smtbmc bitwuzla
wcover: smtbmc yices
wbmc: abc bmc3

[script]
read: read_slang msm_pkg.sv msm_fifo.sv msm_ram_1r1w.sv msm_skid.sv msm_rde_port.sv msm_rde_port_formal.sv --top msm_rde_port_formal
read: prep -top msm_rde_port_formal
write: read_slang msm_pkg.sv msm_fifo.sv msm_ram_1r1w.sv msm_skid.sv msm_rde_wr.sv msm_rde_wr_formal.sv --top msm_rde_wr_formal
write: prep -top msm_rde_wr_formal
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
../../../rtl/msm_rde_port.sv
../../../rtl/msm_rde_wr.sv
msm_rde_port_formal.sv
msm_rde_wr_formal.sv
