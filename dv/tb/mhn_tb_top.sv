`timescale 1ns / 1ps

`include "mhn_defs.vh"
`include "mhn_sf_row.vh"

module mhn_tb_top;
  import mhn_tb_pkg::*;

  // CLOCK AND RESET
  bit clk;
  bit rst_n;
  bit [31:0] cycle;
  bit [`MHN_NID_W-1:0] home_nid;
  bit [2:0] slice_id;

  always #1.25 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // SLICE PORTS
  bit s_req_flitv;
  bit [`MHN_REQ_W-1:0] s_req_flit;
  wire s_req_lcrdv;
  bit s_rsp_ack_flitv;
  bit [`MHN_RSP_W-1:0] s_rsp_ack_flit;
  wire s_rsp_ack_lcrdv;
  bit s_rsp_snp_flitv;
  bit [`MHN_RSP_W-1:0] s_rsp_snp_flit;
  wire s_rsp_snp_lcrdv;
  bit s_dat_flitv;
  bit [`MHN_DAT_W-1:0] s_dat_flit;
  wire s_dat_lcrdv;
  wire m_rsp_flitv;
  wire [`MHN_RSP_W-1:0] m_rsp_flit;
  bit m_rsp_lcrdv;
  wire m_snp_flitv;
  wire [`MHN_SNP_W-1:0] m_snp_flit;
  bit m_snp_lcrdv;
  wire m_dat_flitv;
  wire [`MHN_DAT_W-1:0] m_dat_flit;
  bit m_dat_lcrdv;
  wire m_axi_awvalid;
  bit m_axi_awready;
  wire [`MHN_AXI_ID_W-1:0] m_axi_awid;
  wire [`MHN_PA_W-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awlock;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire [3:0] m_axi_awqos;
  wire m_axi_wvalid;
  bit m_axi_wready;
  wire [`MHN_DATA_W-1:0] m_axi_wdata;
  wire [`MHN_BE_W-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire [`MHN_POISON_W-1:0] m_axi_wuser;
  bit m_axi_bvalid;
  wire m_axi_bready;
  bit [`MHN_AXI_ID_W-1:0] m_axi_bid;
  bit [1:0] m_axi_bresp;
  wire m_axi_arvalid;
  bit m_axi_arready;
  wire [`MHN_AXI_ID_W-1:0] m_axi_arid;
  wire [`MHN_PA_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arlock;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire [3:0] m_axi_arqos;
  bit m_axi_rvalid;
  wire m_axi_rready;
  bit [`MHN_AXI_ID_W-1:0] m_axi_rid;
  bit [`MHN_DATA_W-1:0] m_axi_rdata;
  bit [1:0] m_axi_rresp;
  bit m_axi_rlast;
  bit [`MHN_POISON_W-1:0] m_axi_ruser;
  bit s_apb_psel;
  bit s_apb_penable;
  bit s_apb_pwrite;
  bit [`MHN_APB_ADDR_W-1:0] s_apb_paddr;
  bit [31:0] s_apb_pwdata;
  bit [3:0] s_apb_pstrb;
  bit [2:0] s_apb_pprot;
  wire s_apb_pready;
  wire [31:0] s_apb_prdata;
  wire s_apb_pslverr;
  wire irq;

  mhn_slice u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .home_nid(home_nid),
      .slice_id(slice_id),
      .s_req_flitv(s_req_flitv),
      .s_req_flit(s_req_flit),
      .s_req_lcrdv(s_req_lcrdv),
      .s_rsp_ack_flitv(s_rsp_ack_flitv),
      .s_rsp_ack_flit(s_rsp_ack_flit),
      .s_rsp_ack_lcrdv(s_rsp_ack_lcrdv),
      .s_rsp_snp_flitv(s_rsp_snp_flitv),
      .s_rsp_snp_flit(s_rsp_snp_flit),
      .s_rsp_snp_lcrdv(s_rsp_snp_lcrdv),
      .s_dat_flitv(s_dat_flitv),
      .s_dat_flit(s_dat_flit),
      .s_dat_lcrdv(s_dat_lcrdv),
      .m_rsp_flitv(m_rsp_flitv),
      .m_rsp_flit(m_rsp_flit),
      .m_rsp_lcrdv(m_rsp_lcrdv),
      .m_snp_flitv(m_snp_flitv),
      .m_snp_flit(m_snp_flit),
      .m_snp_lcrdv(m_snp_lcrdv),
      .m_dat_flitv(m_dat_flitv),
      .m_dat_flit(m_dat_flit),
      .m_dat_lcrdv(m_dat_lcrdv),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wuser(m_axi_wuser),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_ruser(m_axi_ruser),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq)
  );

`ifdef MHN_REF_CHECKER
  mhn_ref_checker u_ref (
      .clk(clk),
      .rst_n(rst_n),
      .home_nid(home_nid),
      .slice_id(slice_id),
      .s_req_flitv(s_req_flitv),
      .s_req_flit(s_req_flit),
      .s_req_lcrdv(s_req_lcrdv),
      .s_rsp_ack_flitv(s_rsp_ack_flitv),
      .s_rsp_ack_flit(s_rsp_ack_flit),
      .s_rsp_ack_lcrdv(s_rsp_ack_lcrdv),
      .s_rsp_snp_flitv(s_rsp_snp_flitv),
      .s_rsp_snp_flit(s_rsp_snp_flit),
      .s_rsp_snp_lcrdv(s_rsp_snp_lcrdv),
      .s_dat_flitv(s_dat_flitv),
      .s_dat_flit(s_dat_flit),
      .s_dat_lcrdv(s_dat_lcrdv),
      .m_rsp_flitv(m_rsp_flitv),
      .m_rsp_flit(m_rsp_flit),
      .m_rsp_lcrdv(m_rsp_lcrdv),
      .m_snp_flitv(m_snp_flitv),
      .m_snp_flit(m_snp_flit),
      .m_snp_lcrdv(m_snp_lcrdv),
      .m_dat_flitv(m_dat_flitv),
      .m_dat_flit(m_dat_flit),
      .m_dat_lcrdv(m_dat_lcrdv),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wuser(m_axi_wuser),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_ruser(m_axi_ruser),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .cycle(cycle)
  );
`endif

  // MODELS
  mhn_cfg cfg;
  mhn_env env;
  bit env_ready;

  // Every model runs once per rising edge on the values of the cycle that
  // ends there, and its outputs reach the slice through the nonblocking
  // assignments below, like flops.
  always @(posedge clk) begin
    if (env_ready) begin
      mhn_ports p;
      p = env.p;
      mhn_log::cycle = int'(cycle);
      p.s_req_lcrdv = s_req_lcrdv;
      p.s_rsp_ack_lcrdv = s_rsp_ack_lcrdv;
      p.s_rsp_snp_lcrdv = s_rsp_snp_lcrdv;
      p.s_dat_lcrdv = s_dat_lcrdv;
      p.m_rsp_flitv = m_rsp_flitv;
      p.m_rsp_flit = m_rsp_flit;
      p.m_snp_flitv = m_snp_flitv;
      p.m_snp_flit = m_snp_flit;
      p.m_dat_flitv = m_dat_flitv;
      p.m_dat_flit = m_dat_flit;
      p.awvalid = m_axi_awvalid;
      p.awid = m_axi_awid;
      p.awaddr = m_axi_awaddr;
      p.awlen = m_axi_awlen;
      p.awsize = m_axi_awsize;
      p.awburst = m_axi_awburst;
      p.awlock = m_axi_awlock;
      p.awcache = m_axi_awcache;
      p.awprot = m_axi_awprot;
      p.awqos = m_axi_awqos;
      p.wvalid = m_axi_wvalid;
      p.wdata = m_axi_wdata;
      p.wstrb = m_axi_wstrb;
      p.wlast = m_axi_wlast;
      p.wuser = m_axi_wuser;
      p.bready = m_axi_bready;
      p.arvalid = m_axi_arvalid;
      p.arid = m_axi_arid;
      p.araddr = m_axi_araddr;
      p.arlen = m_axi_arlen;
      p.arsize = m_axi_arsize;
      p.arburst = m_axi_arburst;
      p.arlock = m_axi_arlock;
      p.arcache = m_axi_arcache;
      p.arprot = m_axi_arprot;
      p.arqos = m_axi_arqos;
      p.rready = m_axi_rready;
      p.irq = irq;
      if (!rst_n && (env.was_in_reset || env.quiet_from_first_reset_cycle) &&
          (s_apb_pready || m_axi_rready || m_axi_bready || irq))
        mhn_log::error($sformatf("high during reset: PREADY %0d RREADY %0d BREADY %0d IRQ %0d",
                                 s_apb_pready, m_axi_rready, m_axi_bready, irq));

      env.tick(rst_n);

      s_req_flitv <= p.s_req_flitv;
      s_req_flit <= p.s_req_flit;
      s_rsp_ack_flitv <= p.s_rsp_ack_flitv;
      s_rsp_ack_flit <= p.s_rsp_ack_flit;
      s_rsp_snp_flitv <= p.s_rsp_snp_flitv;
      s_rsp_snp_flit <= p.s_rsp_snp_flit;
      s_dat_flitv <= p.s_dat_flitv;
      s_dat_flit <= p.s_dat_flit;
      m_rsp_lcrdv <= p.m_rsp_lcrdv;
      m_snp_lcrdv <= p.m_snp_lcrdv;
      m_dat_lcrdv <= p.m_dat_lcrdv;
      m_axi_awready <= p.awready;
      m_axi_wready <= p.wready;
      m_axi_bvalid <= p.bvalid;
      m_axi_bid <= p.bid;
      m_axi_bresp <= p.bresp;
      m_axi_arready <= p.arready;
      m_axi_rvalid <= p.rvalid;
      m_axi_rid <= p.rid;
      m_axi_rdata <= p.rdata;
      m_axi_rresp <= p.rresp;
      m_axi_rlast <= p.rlast;
      m_axi_ruser <= p.ruser;
    end
  end

  // THROUGHPUT COUNTERS
  // Internal events the throughput report prints beside the port counts
  always @(posedge clk) begin
    if (env_ready && rst_n) begin
      if (u_dut.trk_req_accept) lib.perf_accepts++;
      if (u_dut.trk_lk_valid && u_dut.sf_lk_ready) begin
        lib.perf_lookups++;
        if (u_dut.u_tracker.replay_any) lib.perf_replays++;
      end
      if (u_dut.u_tracker.l4_redo) lib.perf_redos++;
      lib.perf_tracker_busy += $countones(u_dut.u_tracker.valid_reg);
      if (m_axi_arvalid && m_axi_arready) lib.perf_ar++;
      if (m_axi_rvalid && m_axi_rready) lib.perf_r_beats++;
      lib.perf_read_queue += u_dut.u_mem_if.u_read.read_queue_count;
      lib.perf_sweep_bank = int'(u_dut.u_snoop_filter.u_release.sweep_set[2:0] ^ u_dut.u_snoop_filter.u_release.sweep_set[5:3] ^
                                 u_dut.u_snoop_filter.u_release.sweep_set[8:6] ^ u_dut.u_snoop_filter.u_release.sweep_set[11:9]);
      lib.perf_sweep_set = int'(u_dut.u_snoop_filter.u_release.sweep_set);
      lib.perf_sweep_held = u_dut.u_snoop_filter.u_release.sweep_hold;
    end
  end

  // CHECKER CASES
  // Cases of the bound checkers that the tests of mhn_tests_checkers.svh must reach
  logic release_waited;
  always @(posedge clk) begin
    if (env_ready) begin
      if (u_dut.u_data_buffer.u_banks.rmw_issue != '0) begin
        if (rst_n) lib.chk_merge_reads++;
        else lib.chk_reset_merge_reads++;
      end
      if (rst_n && release_waited && u_dut.u_data_buffer.u_hold.release_valid &&
          u_dut.u_data_buffer.u_hold.release_cleared && !u_dut.u_data_buffer.u_hold.release_go) begin
        lib.chk_release_drops++;
        lib.chk_release_drop_line = int'(u_dut.u_data_buffer.u_hold.release_line);
      end
      if (rst_n && u_dut.u_data_buffer.u_hold.release_valid && !u_dut.u_data_buffer.u_hold.release_go)
        lib.chk_release_waits++;
      if (rst_n && u_dut.u_data_buffer.u_hold.release_valid && u_dut.u_data_buffer.u_hold.release_cleared)
        lib.chk_release_clears++;
    end
    release_waited <= rst_n && u_dut.u_data_buffer.u_hold.release_valid &&
        !u_dut.u_data_buffer.u_hold.release_cleared && !u_dut.u_data_buffer.u_hold.release_go;
  end

  // Units busy in the first cycle of each reset after power-on, the hand-off
  // buffer of the release sweep, and APB transfers whose setup phase is the
  // first cycle after a reset
  bit rst_n_last = 1'b0;
  always @(posedge clk) begin
    if (env_ready) begin
      lib.chk_handoff_lines = $countones(u_dut.u_snoop_filter.u_handoff.mask_reg);
      if (!rst_n && rst_n_last)
        lib.note_reset_cycle(int'(cycle) - 1, u_dut.u_err_regs.rel_active_reg || |u_dut.u_err_regs.rel_pend_reg ||
                             u_dut.sf_rel_busy, u_dut.u_snoop_filter.u_handoff.take && lib.chk_handoff_lines >= 2,
                             u_dut.u_tracker.valid_reg != 0, u_dut.u_snoop_engine.u_jobs.active_reg != 0,
                             u_dut.u_mem_if.u_read.id_busy_reg != 0, u_dut.u_mem_if.u_write.id_busy_reg != 0,
                             u_dut.u_atomic_alu.state_reg != 0,
                             u_dut.u_err_regs.u_merge.valid_reg != 0 || u_dut.u_err_regs.u_log.count_reg != 0,
                             u_dut.u_data_buffer.u_din_queue.dinq_count != 0);
      if (rst_n && !rst_n_last && s_apb_psel && !s_apb_penable) lib.chk_cycle0_access++;
    end
    rst_n_last <= rst_n;
  end

  // FILTER COVERS THE HOLDERS
  // Every line that a node model holds has its presence bit in the entry a
  // lookup reads, unless the node is quarantined in the lookup's L3 or L4
  // cycle. A node that left the coherence checks, or that sent a malformed
  // message, is skipped as well: the slice may drop its answers or refuse
  // its claims, and its model then no longer follows the slice.
  logic [`MHN_CSLOT_N-1:0] quarantined_l4;
  always @(posedge clk) quarantined_l4 <= u_dut.u_snoop_filter.er_quarantined;

  always @(posedge clk) begin
    if (env_ready && rst_n && u_dut.sf_res_valid) begin
      logic [`MHN_SF_E_W-1:0] entry;
      logic [`MHN_CSLOT_N-1:0] present;
      laddr_t line;
      entry = u_dut.u_snoop_filter.l4_row_reg[u_dut.sf_res_way*`MHN_SF_E_W+:`MHN_SF_E_W];
      present = u_dut.sf_res_hit ? entry[`MHN_SF_E_PRES] : '0;
      line = laddr_t'(u_dut.sf_res_addr);
      env.filter_cover_checks++;
      for (int s = 0; s < `MHN_CSLOT_N; s++) begin
        if (!present[s] && !quarantined_l4[s] && !u_dut.u_snoop_filter.er_quarantined[s] &&
            !env.agents[s].dead && env.agents[s].faults_total == 0 && env.agents[s].state(line) != ST_I)
          mhn_log::error($sformatf("filter cover: slot %0d holds line %011h in %s, lookup of entry %0d finds no presence bit",
                                   s, line, st_name(env.agents[s].state(line)), u_dut.sf_res_trk));
      end
    end
  end

  // TEST STEPS, APB AND RESET
  always @(negedge clk) if (env_ready) ->tb_negedge;

  mhn_apb_req apb_cur;
  bit [1:0] apb_phase;

  always @(posedge clk) begin
    if (reset_request > 0) begin
      rst_n <= 0;
      s_apb_psel <= 0;
      s_apb_penable <= 0;
      apb_phase <= 0;
      reset_request = reset_request - 1;
    end else begin
      rst_n <= 1;
      case (apb_phase)
        2'd0:
        if (apb_queue.size() != 0) begin
          apb_cur = apb_queue.pop_front();
          s_apb_psel <= 1;
          s_apb_penable <= 0;
          s_apb_pwrite <= apb_cur.write;
          s_apb_paddr <= apb_cur.addr;
          s_apb_pwdata <= apb_cur.wdata;
          s_apb_pstrb <= apb_cur.write ? 4'hF : 4'h0;
          apb_phase <= 2'd1;
        end
        2'd1: begin
          s_apb_penable <= 1;
          apb_phase <= 2'd2;
        end
        default:
        if (s_apb_pready) begin
          apb_cur.rdata = s_apb_prdata;
          apb_cur.slverr = s_apb_pslverr;
          apb_cur.done = 1;
          s_apb_psel <= 0;
          s_apb_penable <= 0;
          s_apb_pwrite <= 0;
          apb_phase <= 2'd0;
        end
      endcase
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (env_ready && int'(cycle) >= cfg.watchdog) begin
      mhn_log::error($sformatf("watchdog: %0d cycles", cfg.watchdog));
      finish_test();
    end
    if (env_ready && mhn_log::stop_request) begin
      mhn_log::info("too many errors, stopping");
      finish_test();
    end
  end

`ifdef MHN_TRACE
  // VCD DUMP
  // +VCD=file dumps the slice for the whole run. Only a build with
  // SIM_TRACE=1 has the hook. Verilator ignores $dumpoff, so the run is
  // cut short with +MAXERR or a short test instead of a window.
  initial begin
    string vcd_file;
    if ($value$plusargs("VCD=%s", vcd_file)) begin
      $dumpfile(vcd_file);
      $dumpvars(0, u_dut);
    end
  end
`endif

  // TEST RUNNER
  mhn_test_library lib;
  string test_name;
  bit finished;

  task automatic finish_test();
    int ref_errors = 0;
    if (finished) return;
    finished = 1;
`ifdef MHN_REF_CHECKER
    ref_errors = u_ref.report();
`endif
    if (mhn_log::errors == 0 && ref_errors == 0 && lib.n_checks > 0)
      $display("PASS %s seed=%0d cycles=%0d checks=%0d data_checks=%0d", test_name, cfg.seed,
               cycle, lib.n_checks, env.golden.checks);
    else
      $display("FAIL %s seed=%0d cycles=%0d errors=%0d reference_errors=%0d checks=%0d",
               test_name, cfg.seed, cycle, mhn_log::errors, ref_errors, lib.n_checks);
    $finish;
  endtask

  initial begin
    cfg = new;
    cfg.plusargs();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    lib = new(cfg);
    lib.test_name = test_name;
    lib.configure_test(test_name);
    home_nid = cfg.home_nid;
    slice_id = cfg.slice_id;
    s_apb_pprot = 3'b000;
    env = new(cfg);
    lib.env = env;
    env_ready = 1;
    mhn_log::info($sformatf("test %s seed %0d", test_name, cfg.seed));
    lib.run_test(test_name);
    finish_test();
  end
endmodule
