# every field of the event record is assigned after the planted fill, so the fill is dead and
# both copies elaborate to the same logic

[gold]
read_slang gold/rtl/msm_pkg.sv gold/rtl/msm_status.sv --top msm_status
prep -top msm_status

[gate]
read_slang gate/rtl/msm_pkg.sv gate/rtl/msm_status.sv --top msm_status
prep -top msm_status

[collect msm_status]
join *

[strategy sat]
use sat
depth 1
