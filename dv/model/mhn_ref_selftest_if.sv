`include "mhn_defs.vh"

interface mhn_ref_selftest_if (
    input bit clk
);
  bit                  rst_n;
  bit                  s_req_flitv;
  bit [`MHN_REQ_W-1:0] s_req_flit;
  bit                  s_req_lcrdv;
  bit                  s_rsp_flitv;
  bit [`MHN_RSP_W-1:0] s_rsp_flit;
  bit                  s_rsp_lcrdv;
  bit                  s_rsp_ack_flitv;
  bit [`MHN_RSP_W-1:0] s_rsp_ack_flit;
  bit                  s_rsp_ack_lcrdv;
  bit                  s_rsp_snp_flitv;
  bit [`MHN_RSP_W-1:0] s_rsp_snp_flit;
  bit                  s_rsp_snp_lcrdv;
  bit                  s_dat_flitv;
  bit [`MHN_DAT_W-1:0] s_dat_flit;
  bit                  s_dat_lcrdv;
  bit                  m_rsp_flitv;
  bit [`MHN_RSP_W-1:0] m_rsp_flit;
  bit                  m_rsp_lcrdv;
  bit                  m_snp_flitv;
  bit [`MHN_SNP_W-1:0] m_snp_flit;
  bit                  m_snp_lcrdv;
  bit                  m_dat_flitv;
  bit [`MHN_DAT_W-1:0] m_dat_flit;
  bit                  m_dat_lcrdv;
  bit                  awvalid;
  bit [           5:0] awid;
  bit [          47:0] awaddr;
  bit                  wvalid;
  bit [         255:0] wdata;
  bit [          31:0] wstrb;
  bit                  wlast;
  bit [           3:0] wuser;
  bit                  bvalid;
  bit [           5:0] bid;
  bit [           1:0] bresp;
  bit                  arvalid;
  bit [           5:0] arid;
  bit [          47:0] araddr;
  bit                  rvalid;
  bit [           5:0] rid;
  bit [         255:0] rdata;
  bit [           1:0] rresp;
  bit                  rlast;
  bit [           3:0] ruser;
  bit                  psel;
  bit                  penable;
  bit                  pwrite;
  bit [          11:0] paddr;
  bit [          31:0] pwdata;
  bit [          31:0] prdata;
  bit                  pslverr;
endinterface
