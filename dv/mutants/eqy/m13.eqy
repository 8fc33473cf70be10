# every field of the walk record is assigned after the initial fill, so the fill is dead
# The FIFOs and RAMs below the unit are the same source on both sides, so they are read as
# black boxes: their inputs are compared, and their outputs, equal for equal inputs, are
# matched. Every signal keeps its bits in one partition, which cuts 5,400 bit partitions to
# under a hundred.

[gold]
read_slang gold/rtl/msm_pkg.sv gold/rtl/common/msm_fifo.sv gold/rtl/common/msm_skid.sv gold/rtl/common/msm_ram_sp.sv gold/rtl/common/msm_ram_1r1w.sv gold/rtl/macros/fakeram7_2048x39.sv gold/rtl/macros/fakeram7_64x256.sv gold/rtl/macros/fakeram7_256x256.sv gold/rtl/macros/fakeregfile_128x64.sv gold/rtl/macros/fakeregfile_32x46.sv gold/rtl/macros/fakeregfile_64x64.sv gold/rtl/msm_fe_bag.sv --top msm_fe_bag --blackboxed-module msm_fifo --blackboxed-module msm_skid --blackboxed-module msm_ram_sp --blackboxed-module msm_ram_1r1w
prep -top msm_fe_bag

[gate]
read_slang gate/rtl/msm_pkg.sv gate/rtl/common/msm_fifo.sv gate/rtl/common/msm_skid.sv gate/rtl/common/msm_ram_sp.sv gate/rtl/common/msm_ram_1r1w.sv gate/rtl/macros/fakeram7_2048x39.sv gate/rtl/macros/fakeram7_64x256.sv gate/rtl/macros/fakeram7_256x256.sv gate/rtl/macros/fakeregfile_128x64.sv gate/rtl/macros/fakeregfile_32x46.sv gate/rtl/macros/fakeregfile_64x64.sv gate/rtl/msm_fe_bag.sv --top msm_fe_bag --blackboxed-module msm_fifo --blackboxed-module msm_skid --blackboxed-module msm_ram_sp --blackboxed-module msm_ram_1r1w
prep -top msm_fe_bag

[collect msm_fe_bag]
join *

[strategy sat]
use sat
depth 1
