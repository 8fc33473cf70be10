# the planted default sets the id, last and response fields of the high row slot's read tag to
# ones instead of zeros. Only the maintenance slot's tag drives those fields out of the read
# pipeline (the load port's read response), so the high slot's copies of them are read by nothing.
# The tag itself differs, so it is not matched and is compared only through what reads it.
# Every signal keeps its bits in one partition, because the wide code and data words split bit by
# bit give tens of thousands of partitions.

[gold]
read_slang gold/rtl/msm_pkg.sv gold/rtl/common/msm_fifo.sv gold/rtl/common/msm_skid.sv gold/rtl/common/msm_ram_sp.sv gold/rtl/common/msm_ram_1r1w.sv gold/rtl/macros/fakeram7_2048x39.sv gold/rtl/macros/fakeram7_64x256.sv gold/rtl/macros/fakeram7_256x256.sv gold/rtl/macros/fakeregfile_128x64.sv gold/rtl/macros/fakeregfile_32x46.sv gold/rtl/macros/fakeregfile_64x64.sv gold/rtl/msm_secded_enc.sv gold/rtl/msm_secded_dec.sv gold/rtl/msm_onchip_enc.sv gold/rtl/msm_onchip_dec.sv gold/rtl/msm_onchip_rows.sv gold/rtl/msm_onchip_merge.sv gold/rtl/msm_onchip_load.sv gold/rtl/msm_onchip_scrub.sv gold/rtl/msm_onchip_turns.sv gold/rtl/msm_onchip_update.sv gold/rtl/msm_onchip.sv --top msm_onchip
prep -top msm_onchip

[gate]
read_slang gate/rtl/msm_pkg.sv gate/rtl/common/msm_fifo.sv gate/rtl/common/msm_skid.sv gate/rtl/common/msm_ram_sp.sv gate/rtl/common/msm_ram_1r1w.sv gate/rtl/macros/fakeram7_2048x39.sv gate/rtl/macros/fakeram7_64x256.sv gate/rtl/macros/fakeram7_256x256.sv gate/rtl/macros/fakeregfile_128x64.sv gate/rtl/macros/fakeregfile_32x46.sv gate/rtl/macros/fakeregfile_64x64.sv gate/rtl/msm_secded_enc.sv gate/rtl/msm_secded_dec.sv gate/rtl/msm_onchip_enc.sv gate/rtl/msm_onchip_dec.sv gate/rtl/msm_onchip_rows.sv gate/rtl/msm_onchip_merge.sv gate/rtl/msm_onchip_load.sv gate/rtl/msm_onchip_scrub.sv gate/rtl/msm_onchip_turns.sv gate/rtl/msm_onchip_update.sv gate/rtl/msm_onchip.sv --top msm_onchip
prep -top msm_onchip

[match msm_onchip]
gold-nomatch tag_in
gate-nomatch tag_in

[collect msm_onchip]
join *

[strategy sat]
use sat
depth 1
