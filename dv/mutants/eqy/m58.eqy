# the planted cast narrows the latency probe count to LAT_W bits before it joins the sum. The count
# has no bit above them, so both copies elaborate to the same logic. Every signal keeps
# its bits in one partition, which cuts the read engine's 31,000 bit partitions to about 1,000.

[gold]
read_slang gold/rtl/msm_pkg.sv gold/rtl/common/msm_fifo.sv gold/rtl/common/msm_skid.sv gold/rtl/common/msm_ram_sp.sv gold/rtl/common/msm_ram_1r1w.sv gold/rtl/macros/fakeregfile_128x64.sv gold/rtl/macros/fakeregfile_32x46.sv gold/rtl/macros/fakeregfile_64x64.sv gold/rtl/macros/fakeram7_64x256.sv gold/rtl/macros/fakeram7_256x256.sv gold/rtl/macros/fakeram7_2048x39.sv gold/rtl/msm_rde_ids.sv gold/rtl/msm_rde_port.sv gold/rtl/msm_rde_wr.sv gold/rtl/msm_rde.sv --top msm_rde
prep -top msm_rde

[gate]
read_slang gate/rtl/msm_pkg.sv gate/rtl/common/msm_fifo.sv gate/rtl/common/msm_skid.sv gate/rtl/common/msm_ram_sp.sv gate/rtl/common/msm_ram_1r1w.sv gate/rtl/macros/fakeregfile_128x64.sv gate/rtl/macros/fakeregfile_32x46.sv gate/rtl/macros/fakeregfile_64x64.sv gate/rtl/macros/fakeram7_64x256.sv gate/rtl/macros/fakeram7_256x256.sv gate/rtl/macros/fakeram7_2048x39.sv gate/rtl/msm_rde_ids.sv gate/rtl/msm_rde_port.sv gate/rtl/msm_rde_wr.sv gate/rtl/msm_rde.sv --top msm_rde
prep -top msm_rde

[collect msm_rde]
join *

[strategy sat]
use sat
depth 1
