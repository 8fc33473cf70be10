# the planted fill sets the package's Hsiao column table to ones before the generator loop,
# which then writes all 64 columns, so the fill is dead and SECDED_COLUMNS keeps its value.
# Only the SECDED encoder and decoder read the table, so the proof compares one of each,
# side by side under a wrapper, and the rest of the design cannot tell the two packages apart.

[gold]
read_slang gold/rtl/msm_pkg.sv gold/rtl/msm_secded_enc.sv gold/rtl/msm_secded_dec.sv <<EOT
module msm_secded_m62
  import msm_pkg::*;
(
    input  logic                                    i_clk,
    input  logic [               SECDED_DATA_W-1:0] i_data,
    output logic [              SECDED_CHECK_W-1:0] o_check,
    input  logic [SECDED_DATA_W+SECDED_CHECK_W-1:0] i_code,
    output logic [SECDED_DATA_W+SECDED_CHECK_W-1:0] o_code,
    output logic                                    o_corr,
    output logic                                    o_uncorr
);
  msm_secded_enc u_enc (
      .i_data (i_data),
      .o_check(o_check)
  );
  msm_secded_dec u_dec (
      .i_clk   (i_clk),
      .i_code  (i_code),
      .o_code  (o_code),
      .o_corr  (o_corr),
      .o_uncorr(o_uncorr)
  );
endmodule
EOT
prep -top msm_secded_m62

[gate]
read_slang gate/rtl/msm_pkg.sv gate/rtl/msm_secded_enc.sv gate/rtl/msm_secded_dec.sv <<EOT
module msm_secded_m62
  import msm_pkg::*;
(
    input  logic                                    i_clk,
    input  logic [               SECDED_DATA_W-1:0] i_data,
    output logic [              SECDED_CHECK_W-1:0] o_check,
    input  logic [SECDED_DATA_W+SECDED_CHECK_W-1:0] i_code,
    output logic [SECDED_DATA_W+SECDED_CHECK_W-1:0] o_code,
    output logic                                    o_corr,
    output logic                                    o_uncorr
);
  msm_secded_enc u_enc (
      .i_data (i_data),
      .o_check(o_check)
  );
  msm_secded_dec u_dec (
      .i_clk   (i_clk),
      .i_code  (i_code),
      .o_code  (o_code),
      .o_corr  (o_corr),
      .o_uncorr(o_uncorr)
  );
endmodule
EOT
prep -top msm_secded_m62

[collect msm_secded_m62]
join *

[strategy sat]
use sat
depth 1
