# the planted default sets the id, last and response fields of the high row slot's read tag to ones
# instead of zeros. Only the maintenance slot's tag drives those fields out of the read pipeline
# (the load port's read response), so the high slot's copies of them are read by nothing. The tag
# itself differs, so it is not matched and is compared only through what reads it. Every signal
# keeps its bits in one partition, because the wide code and data words split bit by bit give tens
# of thousands of partitions. The units below the tier (row path, load port, scrub, read-modify-
# write merge, maintenance turns and access, optimizer writes, encoders, decoders, banks, FIFOs) are
# the same source on both sides, so they are read as black boxes: their inputs are compared, and
# their outputs, equal for equal inputs, are matched. That leaves about 170 partitions of the tier's
# own logic. The three 16-way bank read multiplexers run past the SAT solver's time limit, so they
# go on to a SymbiYosys run with Bitwuzla.

[gold]
read_slang gold/rtl/msm_pkg.sv gold/rtl/common/msm_fifo.sv gold/rtl/common/msm_skid.sv gold/rtl/common/msm_ram_sp.sv gold/rtl/common/msm_ram_1r1w.sv gold/rtl/macros/fakeram7_2048x39.sv gold/rtl/macros/fakeram7_64x256.sv gold/rtl/macros/fakeram7_256x256.sv gold/rtl/macros/fakeregfile_128x64.sv gold/rtl/macros/fakeregfile_32x46.sv gold/rtl/macros/fakeregfile_64x64.sv gold/rtl/msm_secded_enc.sv gold/rtl/msm_secded_dec.sv gold/rtl/msm_onchip_enc.sv gold/rtl/msm_onchip_dec.sv gold/rtl/msm_onchip_rows.sv gold/rtl/msm_onchip_merge.sv gold/rtl/msm_onchip_load.sv gold/rtl/msm_onchip_scrub.sv gold/rtl/msm_onchip_turns.sv gold/rtl/msm_onchip_maint.sv gold/rtl/msm_onchip_update.sv gold/rtl/msm_onchip.sv --top msm_onchip --blackboxed-module msm_onchip_rows --blackboxed-module msm_onchip_load --blackboxed-module msm_onchip_scrub --blackboxed-module msm_onchip_merge --blackboxed-module msm_onchip_turns --blackboxed-module msm_onchip_maint --blackboxed-module msm_onchip_update --blackboxed-module msm_onchip_enc --blackboxed-module msm_onchip_dec --blackboxed-module msm_ram_sp --blackboxed-module msm_ram_1r1w --blackboxed-module msm_fifo --blackboxed-module msm_skid
prep -top msm_onchip

[gate]
read_slang gate/rtl/msm_pkg.sv gate/rtl/common/msm_fifo.sv gate/rtl/common/msm_skid.sv gate/rtl/common/msm_ram_sp.sv gate/rtl/common/msm_ram_1r1w.sv gate/rtl/macros/fakeram7_2048x39.sv gate/rtl/macros/fakeram7_64x256.sv gate/rtl/macros/fakeram7_256x256.sv gate/rtl/macros/fakeregfile_128x64.sv gate/rtl/macros/fakeregfile_32x46.sv gate/rtl/macros/fakeregfile_64x64.sv gate/rtl/msm_secded_enc.sv gate/rtl/msm_secded_dec.sv gate/rtl/msm_onchip_enc.sv gate/rtl/msm_onchip_dec.sv gate/rtl/msm_onchip_rows.sv gate/rtl/msm_onchip_merge.sv gate/rtl/msm_onchip_load.sv gate/rtl/msm_onchip_scrub.sv gate/rtl/msm_onchip_turns.sv gate/rtl/msm_onchip_maint.sv gate/rtl/msm_onchip_update.sv gate/rtl/msm_onchip.sv --top msm_onchip --blackboxed-module msm_onchip_rows --blackboxed-module msm_onchip_load --blackboxed-module msm_onchip_scrub --blackboxed-module msm_onchip_merge --blackboxed-module msm_onchip_turns --blackboxed-module msm_onchip_maint --blackboxed-module msm_onchip_update --blackboxed-module msm_onchip_enc --blackboxed-module msm_onchip_dec --blackboxed-module msm_ram_sp --blackboxed-module msm_ram_1r1w --blackboxed-module msm_fifo --blackboxed-module msm_skid
prep -top msm_onchip

[match msm_onchip]
gold-nomatch tag_in
gate-nomatch tag_in

[collect msm_onchip]
join *

[strategy sat]
use sat
depth 1
timeout 10

[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla
