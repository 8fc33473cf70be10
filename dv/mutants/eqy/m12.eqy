# the reset value of the read data flop is seen only while rvalid is low, where the interface
# gives rdata no meaning, so both sides are compared through a wrapper that masks rdata with rvalid.
# rvalid and the read state share the partition of the masked data, so that they are not free inputs there
# every signal keeps its bits in one partition, because the wide ring and map words split bit by bit
# give thousands of partitions, and the proof then runs for over an hour

[gold]
read_slang gold/rtl/msm_pkg.sv gold/rtl/common/msm_fifo.sv gold/rtl/common/msm_skid.sv gold/rtl/common/msm_ram_sp.sv gold/rtl/common/msm_ram_1r1w.sv gold/rtl/macros/fakeram7_2048x39.sv gold/rtl/macros/fakeram7_64x256.sv gold/rtl/macros/fakeram7_256x256.sv gold/rtl/macros/fakeregfile_128x64.sv gold/rtl/macros/fakeregfile_32x46.sv gold/rtl/macros/fakeregfile_64x64.sv gold/rtl/msm_regs_access.sv gold/rtl/msm_regs_ring.sv gold/rtl/msm_regs_map.sv gold/rtl/msm_regs.sv <<EOT
module msm_regs_observed
  import msm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // register port
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    // configuration and jobs
    output cfg_t      o_cfg,
    output logic      o_job_valid,
    input  logic      i_job_ready,
    output job_desc_t o_job,
    input  logic      i_done_valid,
    input  err_t      i_done_err,
    // placement map commands
    output logic      o_map_cmd_valid,
    input  logic      i_map_cmd_ready,
    output map_cmd_t  o_map_cmd,
    input  logic      i_map_rsp_valid,
    input  map_meta_t i_map_rsp_meta,
    input  map_word_t i_map_rsp_word,
    // status window
    output sreg_req_t o_sreg_req,
    input  sreg_rsp_t i_sreg_rsp,
    input  logic [9:0] i_units_idle
);
  logic [AXIL_DATA_W-1:0] rdata;
  msm_regs u_regs (
      .s_axil_rdata(rdata),
      .*
  );
  assign s_axil_rdata = s_axil_rvalid ? rdata : '0;
endmodule
EOT
prep -top msm_regs_observed

[gate]
read_slang gate/rtl/msm_pkg.sv gate/rtl/common/msm_fifo.sv gate/rtl/common/msm_skid.sv gate/rtl/common/msm_ram_sp.sv gate/rtl/common/msm_ram_1r1w.sv gate/rtl/macros/fakeram7_2048x39.sv gate/rtl/macros/fakeram7_64x256.sv gate/rtl/macros/fakeram7_256x256.sv gate/rtl/macros/fakeregfile_128x64.sv gate/rtl/macros/fakeregfile_32x46.sv gate/rtl/macros/fakeregfile_64x64.sv gate/rtl/msm_regs_access.sv gate/rtl/msm_regs_ring.sv gate/rtl/msm_regs_map.sv gate/rtl/msm_regs.sv <<EOT
module msm_regs_observed
  import msm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // register port
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    // configuration and jobs
    output cfg_t      o_cfg,
    output logic      o_job_valid,
    input  logic      i_job_ready,
    output job_desc_t o_job,
    input  logic      i_done_valid,
    input  err_t      i_done_err,
    // placement map commands
    output logic      o_map_cmd_valid,
    input  logic      i_map_cmd_ready,
    output map_cmd_t  o_map_cmd,
    input  logic      i_map_rsp_valid,
    input  map_meta_t i_map_rsp_meta,
    input  map_word_t i_map_rsp_word,
    // status window
    output sreg_req_t o_sreg_req,
    input  sreg_rsp_t i_sreg_rsp,
    input  logic [9:0] i_units_idle
);
  logic [AXIL_DATA_W-1:0] rdata;
  msm_regs u_regs (
      .s_axil_rdata(rdata),
      .*
  );
  assign s_axil_rdata = s_axil_rvalid ? rdata : '0;
endmodule
EOT
prep -top msm_regs_observed

[match msm_regs_observed]
gold-nomatch u_regs.u_access.rdata_r
gate-nomatch u_regs.u_access.rdata_r
gold-nomatch rdata
gate-nomatch rdata
gold-nomatch u_regs.s_axil_rdata
gate-nomatch u_regs.s_axil_rdata
gold-nomatch u_regs.u_access.s_axil_rdata
gate-nomatch u_regs.u_access.s_axil_rdata

[collect msm_regs_observed]
join *
group s_axil_rdata /.*(rvalid|rd_state).*/

[strategy sat]
use sat
depth 2
