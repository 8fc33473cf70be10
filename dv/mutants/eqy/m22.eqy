# the generator loop writes every column of the check matrix, so the initial fill is dead

[gold]
read_slang gold/rtl/msm_secded_enc.sv --top msm_secded_enc
prep -top msm_secded_enc

[gate]
read_slang gate/rtl/msm_secded_enc.sv --top msm_secded_enc
prep -top msm_secded_enc

[strategy sat]
use sat
depth 1
