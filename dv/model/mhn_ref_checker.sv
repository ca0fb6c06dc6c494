`include "mhn_defs.vh"

// Hooks for the testbench:
//   report()            end-of-test checks, summary, returns the error count
//   end_checks()        the end-of-test checks alone
//   errors(), errors_of(kind)                          error counts so far
//   window_begin(), window_end(), dat_out_rate()       DAT-out beats a cycle
//   latency_unloaded_min/max/count()                   REQ-to-ARVALID cycles
// Plusarg +MHN_REF_TRACE prints every message and predicted fault. Each
// failure is a $error, so runs that must see them all need
// +verilator+error+limit+N.
// RSP input binds either as one link (s_rsp_*) or as the acknowledgement
// and snoop-response lanes (s_rsp_ack_*, s_rsp_snp_*). The ports left
// unbound read 0 through their defaults.
module mhn_ref_checker (
    input wire                       clk,
    input wire                       rst_n,
    input wire [     `MHN_NID_W-1:0] home_nid,
    input wire [                2:0] slice_id,
    input wire                       s_req_flitv,
    input wire [     `MHN_REQ_W-1:0] s_req_flit,
    input wire                       s_req_lcrdv,
    input wire                       s_rsp_flitv = 1'b0,
    input wire [     `MHN_RSP_W-1:0] s_rsp_flit = '0,
    input wire                       s_rsp_lcrdv = 1'b0,
    input wire                       s_rsp_ack_flitv = 1'b0,
    input wire [     `MHN_RSP_W-1:0] s_rsp_ack_flit = '0,
    input wire                       s_rsp_ack_lcrdv = 1'b0,
    input wire                       s_rsp_snp_flitv = 1'b0,
    input wire [     `MHN_RSP_W-1:0] s_rsp_snp_flit = '0,
    input wire                       s_rsp_snp_lcrdv = 1'b0,
    input wire                       s_dat_flitv,
    input wire [     `MHN_DAT_W-1:0] s_dat_flit,
    input wire                       s_dat_lcrdv,
    input wire                       m_rsp_flitv,
    input wire [     `MHN_RSP_W-1:0] m_rsp_flit,
    input wire                       m_rsp_lcrdv,
    input wire                       m_snp_flitv,
    input wire [     `MHN_SNP_W-1:0] m_snp_flit,
    input wire                       m_snp_lcrdv,
    input wire                       m_dat_flitv,
    input wire [     `MHN_DAT_W-1:0] m_dat_flit,
    input wire                       m_dat_lcrdv,
    input wire                       m_axi_awvalid,
    input wire                       m_axi_awready,
    input wire [  `MHN_AXI_ID_W-1:0] m_axi_awid,
    input wire [      `MHN_PA_W-1:0] m_axi_awaddr,
    input wire [                7:0] m_axi_awlen,
    input wire [                2:0] m_axi_awsize,
    input wire [                1:0] m_axi_awburst,
    input wire                       m_axi_awlock,
    input wire [                3:0] m_axi_awcache,
    input wire [                2:0] m_axi_awprot,
    input wire [                3:0] m_axi_awqos,
    input wire                       m_axi_wvalid,
    input wire                       m_axi_wready,
    input wire [    `MHN_DATA_W-1:0] m_axi_wdata,
    input wire [      `MHN_BE_W-1:0] m_axi_wstrb,
    input wire                       m_axi_wlast,
    input wire [  `MHN_POISON_W-1:0] m_axi_wuser,
    input wire                       m_axi_bvalid,
    input wire                       m_axi_bready,
    input wire [  `MHN_AXI_ID_W-1:0] m_axi_bid,
    input wire [                1:0] m_axi_bresp,
    input wire                       m_axi_arvalid,
    input wire                       m_axi_arready,
    input wire [  `MHN_AXI_ID_W-1:0] m_axi_arid,
    input wire [      `MHN_PA_W-1:0] m_axi_araddr,
    input wire [                7:0] m_axi_arlen,
    input wire [                2:0] m_axi_arsize,
    input wire [                1:0] m_axi_arburst,
    input wire                       m_axi_arlock,
    input wire [                3:0] m_axi_arcache,
    input wire [                2:0] m_axi_arprot,
    input wire [                3:0] m_axi_arqos,
    input wire                       m_axi_rvalid,
    input wire                       m_axi_rready,
    input wire [  `MHN_AXI_ID_W-1:0] m_axi_rid,
    input wire [    `MHN_DATA_W-1:0] m_axi_rdata,
    input wire [                1:0] m_axi_rresp,
    input wire                       m_axi_rlast,
    input wire [  `MHN_POISON_W-1:0] m_axi_ruser,
    input wire                       s_apb_psel,
    input wire                       s_apb_penable,
    input wire                       s_apb_pwrite,
    input wire [`MHN_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [               31:0] s_apb_pwdata,
    input wire [                3:0] s_apb_pstrb,
    input wire [                2:0] s_apb_pprot,
    input wire                       s_apb_pready,
    input wire [               31:0] s_apb_prdata,
    input wire                       s_apb_pslverr,
    input wire                       irq,
    input bit  [               31:0] cycle
);

  import mhn_ref_pkg::*;

  mhn_ref_model m = new;
  rm_ports_s    pv;

  // SAMPLING
  // Inputs are taken just before the edge, so any driving style of the
  // testbench is seen as the design sees it.
  clocking cb @(posedge clk);
    default input #1step;
    input rst_n, home_nid, slice_id, cycle;
    input s_req_flitv, s_req_flit, s_req_lcrdv, s_rsp_flitv, s_rsp_flit, s_rsp_lcrdv;
    input s_rsp_ack_flitv, s_rsp_ack_flit, s_rsp_ack_lcrdv, s_rsp_snp_flitv, s_rsp_snp_flit, s_rsp_snp_lcrdv;
    input s_dat_flitv, s_dat_flit, s_dat_lcrdv, m_rsp_flitv, m_rsp_flit, m_rsp_lcrdv;
    input m_snp_flitv, m_snp_flit, m_snp_lcrdv, m_dat_flitv, m_dat_flit, m_dat_lcrdv;
    input m_axi_awvalid, m_axi_awready, m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize;
    input m_axi_awburst, m_axi_awlock, m_axi_awcache, m_axi_awprot, m_axi_awqos;
    input m_axi_wvalid, m_axi_wready, m_axi_wdata, m_axi_wstrb, m_axi_wlast, m_axi_wuser;
    input m_axi_bvalid, m_axi_bready, m_axi_bid, m_axi_bresp;
    input m_axi_arvalid, m_axi_arready, m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize;
    input m_axi_arburst, m_axi_arlock, m_axi_arcache, m_axi_arprot, m_axi_arqos;
    input m_axi_rvalid, m_axi_rready, m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast, m_axi_ruser;
    input s_apb_psel, s_apb_penable, s_apb_pwrite, s_apb_paddr, s_apb_pwdata, s_apb_pstrb;
    input s_apb_pready, s_apb_prdata, s_apb_pslverr, irq;
  endclocking

  always @(cb) begin
    pv.rst_n = cb.rst_n;
    pv.home_nid = cb.home_nid;
    pv.slice_id = cb.slice_id;
    pv.cycle = cb.cycle;
    pv.s_req_flitv = cb.s_req_flitv;
    pv.s_req_flit = cb.s_req_flit;
    pv.s_req_lcrdv = cb.s_req_lcrdv;
    pv.s_rsp_flitv = cb.s_rsp_flitv;
    pv.s_rsp_flit = cb.s_rsp_flit;
    pv.s_rsp_lcrdv = cb.s_rsp_lcrdv;
    pv.s_rsp_ack_flitv = cb.s_rsp_ack_flitv;
    pv.s_rsp_ack_flit = cb.s_rsp_ack_flit;
    pv.s_rsp_ack_lcrdv = cb.s_rsp_ack_lcrdv;
    pv.s_rsp_snp_flitv = cb.s_rsp_snp_flitv;
    pv.s_rsp_snp_flit = cb.s_rsp_snp_flit;
    pv.s_rsp_snp_lcrdv = cb.s_rsp_snp_lcrdv;
    pv.s_dat_flitv = cb.s_dat_flitv;
    pv.s_dat_flit = cb.s_dat_flit;
    pv.s_dat_lcrdv = cb.s_dat_lcrdv;
    pv.m_rsp_flitv = cb.m_rsp_flitv;
    pv.m_rsp_flit = cb.m_rsp_flit;
    pv.m_rsp_lcrdv = cb.m_rsp_lcrdv;
    pv.m_snp_flitv = cb.m_snp_flitv;
    pv.m_snp_flit = cb.m_snp_flit;
    pv.m_snp_lcrdv = cb.m_snp_lcrdv;
    pv.m_dat_flitv = cb.m_dat_flitv;
    pv.m_dat_flit = cb.m_dat_flit;
    pv.m_dat_lcrdv = cb.m_dat_lcrdv;
    pv.m_axi_awvalid = cb.m_axi_awvalid;
    pv.m_axi_awready = cb.m_axi_awready;
    pv.m_axi_awid = cb.m_axi_awid;
    pv.m_axi_awaddr = cb.m_axi_awaddr;
    pv.m_axi_awlen = cb.m_axi_awlen;
    pv.m_axi_awsize = cb.m_axi_awsize;
    pv.m_axi_awburst = cb.m_axi_awburst;
    pv.m_axi_awlock = cb.m_axi_awlock;
    pv.m_axi_awcache = cb.m_axi_awcache;
    pv.m_axi_awprot = cb.m_axi_awprot;
    pv.m_axi_awqos = cb.m_axi_awqos;
    pv.m_axi_wvalid = cb.m_axi_wvalid;
    pv.m_axi_wready = cb.m_axi_wready;
    pv.m_axi_wdata = cb.m_axi_wdata;
    pv.m_axi_wstrb = cb.m_axi_wstrb;
    pv.m_axi_wlast = cb.m_axi_wlast;
    pv.m_axi_wuser = cb.m_axi_wuser;
    pv.m_axi_bvalid = cb.m_axi_bvalid;
    pv.m_axi_bready = cb.m_axi_bready;
    pv.m_axi_bid = cb.m_axi_bid;
    pv.m_axi_bresp = cb.m_axi_bresp;
    pv.m_axi_arvalid = cb.m_axi_arvalid;
    pv.m_axi_arready = cb.m_axi_arready;
    pv.m_axi_arid = cb.m_axi_arid;
    pv.m_axi_araddr = cb.m_axi_araddr;
    pv.m_axi_arlen = cb.m_axi_arlen;
    pv.m_axi_arsize = cb.m_axi_arsize;
    pv.m_axi_arburst = cb.m_axi_arburst;
    pv.m_axi_arlock = cb.m_axi_arlock;
    pv.m_axi_arcache = cb.m_axi_arcache;
    pv.m_axi_arprot = cb.m_axi_arprot;
    pv.m_axi_arqos = cb.m_axi_arqos;
    pv.m_axi_rvalid = cb.m_axi_rvalid;
    pv.m_axi_rready = cb.m_axi_rready;
    pv.m_axi_rid = cb.m_axi_rid;
    pv.m_axi_rdata = cb.m_axi_rdata;
    pv.m_axi_rresp = cb.m_axi_rresp;
    pv.m_axi_rlast = cb.m_axi_rlast;
    pv.m_axi_ruser = cb.m_axi_ruser;
    pv.s_apb_psel = cb.s_apb_psel;
    pv.s_apb_penable = cb.s_apb_penable;
    pv.s_apb_pwrite = cb.s_apb_pwrite;
    pv.s_apb_paddr = cb.s_apb_paddr;
    pv.s_apb_pwdata = cb.s_apb_pwdata;
    pv.s_apb_pstrb = cb.s_apb_pstrb;
    pv.s_apb_pready = cb.s_apb_pready;
    pv.s_apb_prdata = cb.s_apb_prdata;
    pv.s_apb_pslverr = cb.s_apb_pslverr;
    pv.irq = cb.irq;
    m.step(pv);
  end

  // HOOKS
  function automatic int report();
    return m.report();
  endfunction

  function automatic int errors();
    return m.n_err;
  endfunction

  function automatic int errors_of(string kind);
    return m.errors_of(kind);
  endfunction

  function automatic void end_checks();
    m.end_checks();
  endfunction

  function automatic void window_begin();
    m.window_begin();
  endfunction

  function automatic void window_end();
    m.window_end();
  endfunction

  function automatic real dat_out_rate();
    return m.dat_out_rate();
  endfunction

  function automatic int latency_unloaded_count();
    return m.latency_unloaded_count();
  endfunction

  function automatic int latency_unloaded_min();
    return m.latency_unloaded_min();
  endfunction

  function automatic int latency_unloaded_max();
    return m.latency_unloaded_max();
  endfunction

endmodule
