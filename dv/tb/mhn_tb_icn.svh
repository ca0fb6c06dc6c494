// SLICE-SIDE SIGNALS OF ONE CYCLE
class mhn_ports;
  // driven into the slice
  bit s_req_flitv;
  req_flit_t s_req_flit;
  bit s_rsp_ack_flitv;
  rsp_flit_t s_rsp_ack_flit;
  bit s_rsp_snp_flitv;
  rsp_flit_t s_rsp_snp_flit;
  bit s_dat_flitv;
  dat_flit_t s_dat_flit;
  bit m_rsp_lcrdv;
  bit m_snp_lcrdv;
  bit m_dat_lcrdv;
  // sampled from the slice
  bit s_req_lcrdv;
  bit s_rsp_ack_lcrdv;
  bit s_rsp_snp_lcrdv;
  bit s_dat_lcrdv;
  bit m_rsp_flitv;
  rsp_flit_t m_rsp_flit;
  bit m_snp_flitv;
  snp_flit_t m_snp_flit;
  bit m_dat_flitv;
  dat_flit_t m_dat_flit;

  // AXI, driven by the memory model
  bit awready;
  bit wready;
  bit bvalid;
  bit [5:0] bid;
  bit [1:0] bresp;
  bit arready;
  bit rvalid;
  bit [5:0] rid;
  bit [255:0] rdata;
  bit [1:0] rresp;
  bit rlast;
  bit [3:0] ruser;
  // AXI, sampled from the slice
  bit awvalid;
  bit [5:0] awid;
  bit [47:0] awaddr;
  bit [7:0] awlen;
  bit [2:0] awsize;
  bit [1:0] awburst;
  bit awlock;
  bit [3:0] awcache;
  bit [2:0] awprot;
  bit [3:0] awqos;
  bit wvalid;
  bit [255:0] wdata;
  bit [31:0] wstrb;
  bit wlast;
  bit [3:0] wuser;
  bit bready;
  bit arvalid;
  bit [5:0] arid;
  bit [47:0] araddr;
  bit [7:0] arlen;
  bit [2:0] arsize;
  bit [1:0] arburst;
  bit arlock;
  bit [3:0] arcache;
  bit [2:0] arprot;
  bit [3:0] arqos;
  bit rready;
  bit irq;
endclass

// INTERCONNECT
// Routes flits by TgtID with a random delay per flit, keeps link credits in
// both directions, and throttles the slice outputs by withholding credits.
// The input links are indexed like the channels, except that RSP in has two
// lanes: index CH_RSP is the acknowledgement lane and index LANE_SNPRSP (the
// slot of SNP, which has no input link) is the snoop-response lane.
class mhn_icn;
  mhn_env env;
  mhn_rng rng;

  localparam int LANE_ACK = CH_RSP;
  localparam int LANE_SNPRSP = CH_SNP;

  mhn_flit home_q[4][$];  // toward the slice, per input link
  mhn_flit node_q[$];  // toward the nodes
  int last_ready[longint];
  int crd_in[4];  // credits the slice has granted us, per input link
  int crd_out[4];  // credits we granted the slice, per output channel
  int occupancy[4];
  int stall[4];
  bit hold_node[nid_t];  // flits to this node wait while set
  int hold_node_ch[nid_t];  // channel mask held
  bit hold_home[4];  // flits toward the slice on this input link wait
  int lane_dly_min[4] = '{0, 0, 0, 0};  // added delay per input link
  int lane_dly_max[4] = '{0, 0, 0, 0};
  int cur_born;  // port cycle of the flit being delivered
  nid_t rr_last;  // last source served on REQ in round robin

  // statistics
  longint n_in[4];  // per input link
  longint n_out[4];
  int first_credit_cycle[4];
  int reset_release_cycle;
  bit in_reset;
  int reset_cycles;

  function new(mhn_env e, bit [63:0] seed);
    env = e;
    rng = new(seed ^ 64'h1C0);
    reset();
  endfunction

  function void reset();
    foreach (home_q[c]) home_q[c].delete();
    node_q.delete();
    last_ready.delete();
    foreach (crd_in[c]) begin
      crd_in[c] = 0;
      crd_out[c] = 0;
      occupancy[c] = 0;
      stall[c] = 0;
      first_credit_cycle[c] = -1;
      hold_home[c] = 0;
    end
    hold_node.delete();
    hold_node_ch.delete();
  endfunction

  function bit idle();
    foreach (home_q[c]) if (home_q[c].size() != 0) return 0;
    return node_q.size() == 0;
  endfunction

  function int delay(bit to_home, chan_e ch, bit peer);
    if (peer) return rng.range(env.cfg.peer_dly_min, env.cfg.peer_dly_max);
    if (to_home) return rng.range(env.cfg.home_dly_min[ch], env.cfg.home_dly_max[ch]);
    return rng.range(env.cfg.node_dly_min[ch], env.cfg.node_dly_max[ch]);
  endfunction

  // Flits keep their order per source, target and link. The two RSP lanes
  // are separate links, so a CompAck may overtake a snoop answer.
  function void stamp(mhn_flit f, bit peer, int link);
    longint key = (longint'(link) << 24) | (longint'(f.src) << 12) | longint'(f.tgt);
    f.born = mhn_log::cycle;
    f.ready = mhn_log::cycle + delay(f.to_home, f.ch, peer);
    if (f.to_home && lane_dly_max[link] > 0)
      f.ready += rng.range(lane_dly_min[link], lane_dly_max[link]);
    if (!env.cfg.reorder && last_ready.exists(key) && f.ready < last_ready[key])
      f.ready = last_ready[key];
    last_ready[key] = f.ready;
  endfunction

  // The RSP lane that carries an opcode. Opcodes that neither lane carries
  // go on the snoop-response lane, where the slice logs them.
  function int rsp_lane(dat_flit_t bits);
    rsp_t r = unpack_rsp(rsp_flit_t'(bits));
    return (r.opcode == `MHN_RSP_COMP_ACK) ? LANE_ACK : LANE_SNPRSP;
  endfunction

  // From a node, toward the slice or toward another node
  function void send(chan_e ch, dat_flit_t bits, nid_t src, nid_t tgt, bit to_home, int fault_id,
                     mhn_txn t);
    send_on(ch, bits, src, tgt, to_home, fault_id, t, -1);
  endfunction

  // A faulty model puts an RSP flit on the lane that does not carry it
  function void send_rsp_wrong_lane(dat_flit_t bits, nid_t src, nid_t tgt, int fault_id);
    send_on(CH_RSP, bits, src, tgt, 1, fault_id, null,
            (rsp_lane(bits) == LANE_ACK) ? LANE_SNPRSP : LANE_ACK);
  endfunction

  // link -1 steers RSP toward the slice by opcode
  function void send_on(chan_e ch, dat_flit_t bits, nid_t src, nid_t tgt, bit to_home,
                        int fault_id, mhn_txn t, int link);
    mhn_flit f = new;
    f.ch = ch;
    f.bits = bits;
    f.src = src;
    f.tgt = tgt;
    f.to_home = to_home;
    f.fault_id = fault_id;
    f.txn = t;
    if (to_home && tgt != env.cfg.home_nid) begin
      mhn_log::error($sformatf("node %03h sends to %03h, not the home", src, tgt));
      return;
    end
    if (link < 0) link = (to_home && ch == CH_RSP) ? rsp_lane(bits) : int'(ch);
    stamp(f, !to_home, link);
    if (to_home) home_q[link].push_back(f);
    else node_q.push_back(f);
  endfunction

  // SLICE OUTPUTS AND CREDITS
  function void receive(mhn_ports p);
    bit v[4];
    dat_flit_t b[4];
    bit lc[4];
    v[CH_RSP] = p.m_rsp_flitv;
    b[CH_RSP] = dat_flit_t'(p.m_rsp_flit);
    v[CH_SNP] = p.m_snp_flitv;
    b[CH_SNP] = dat_flit_t'(p.m_snp_flit);
    v[CH_DAT] = p.m_dat_flitv;
    b[CH_DAT] = p.m_dat_flit;
    lc[CH_REQ] = p.s_req_lcrdv;
    lc[LANE_ACK] = p.s_rsp_ack_lcrdv;
    lc[LANE_SNPRSP] = p.s_rsp_snp_lcrdv;
    lc[CH_DAT] = p.s_dat_lcrdv;

    foreach (lc[c]) begin
      int lim;
      if (!lc[c]) continue;
      case (c)
        CH_REQ: lim = `MHN_REQ_IN_CRD;
        LANE_ACK: lim = `MHN_ACK_IN_CRD;
        LANE_SNPRSP: lim = `MHN_SNPRSP_IN_CRD;
        default: lim = `MHN_DAT_IN_CRD;
      endcase
      if (first_credit_cycle[c] < 0) first_credit_cycle[c] = mhn_log::cycle;
      if (mhn_log::cycle - reset_release_cycle < env.cfg.init_cycles)
        mhn_log::error($sformatf("input credit on link %0d %0d cycles after reset, before the init sweep ends",
                                 c, mhn_log::cycle - reset_release_cycle));
      crd_in[c]++;
      if (crd_in[c] > lim)
        mhn_log::error($sformatf("slice granted %0d credits on input link %0d, it has %0d slots",
                                 crd_in[c], c, lim));
    end

    for (int c = CH_RSP; c <= CH_DAT; c++) begin
      mhn_flit f;
      nid_t tgt;
      if (!v[c]) continue;
      n_out[c]++;
      if (crd_out[c] == 0) begin
        mhn_log::error($sformatf("slice sent on output channel %0d without a credit", c));
        continue;
      end
      crd_out[c]--;
      tgt = b[c][10:0];
      if (b[c][21:11] != env.cfg.home_nid)
        mhn_log::error($sformatf("slice output on channel %0d with SrcID %03h", c, b[c][21:11]));
      if (env.agent_by_nid(tgt) == null) begin
        mhn_log::error($sformatf("slice output on channel %0d to unknown TgtID %03h", c, tgt));
        continue;
      end
      f = new;
      f.ch = chan_e'(c);
      f.bits = b[c];
      f.src = env.cfg.home_nid;
      f.tgt = tgt;
      f.to_home = 0;
      stamp(f, 0, c);
      node_q.push_back(f);
      occupancy[c]++;
      env.on_slice_flit(f);
    end
  endfunction

  function void deliver();
    mhn_flit ready[$];
    for (int i = 0; i < node_q.size(); i++) begin
      mhn_flit f = node_q[i];
      if (f.ready > mhn_log::cycle) continue;
      if (hold_node.exists(f.tgt) && hold_node[f.tgt] && hold_node_ch[f.tgt][f.ch]) continue;
      ready.push_back(f);
      node_q.delete(i);
      i--;
    end
    // oldest first keeps the order within a stream
    ready.sort(x) with (x.seq);
    foreach (ready[i]) begin
      mhn_agent a = env.agent_by_nid(ready[i].tgt);
      if (!ready[i].to_home && ready[i].src == env.cfg.home_nid) occupancy[ready[i].ch]--;
      cur_born = ready[i].born;
      if (a == null) mhn_log::error($sformatf("flit to unknown node %03h", ready[i].tgt));
      else a.recv(ready[i]);
    end
  endfunction

  // INPUTS FOR THE NEXT CYCLE
  function void drive(mhn_ports p);
    mhn_flit pick[4];
    for (int c = CH_REQ; c <= CH_DAT; c++) begin
      int best = -1;
      pick[c] = null;
      if (crd_in[c] == 0 || hold_home[c]) continue;
      foreach (home_q[c][i]) begin
        if (home_q[c][i].ready > mhn_log::cycle) continue;
        if (best < 0 || home_q[c][i].seq < home_q[c][best].seq) best = i;
      end
      // round robin over sources, oldest flit of the chosen source
      if (best >= 0 && c == CH_REQ && env.cfg.icn_round_robin) begin
        int bestd = 1 << 20;
        foreach (home_q[c][i]) begin
          int d;
          if (home_q[c][i].ready > mhn_log::cycle) continue;
          d = (int'(home_q[c][i].src) - int'(rr_last) - 1) & 12'hFFF;
          if (d < bestd || d == bestd && home_q[c][i].seq < home_q[c][best].seq) begin
            bestd = d;
            best = i;
          end
        end
        rr_last = home_q[c][best].src;
      end
      if (best < 0) continue;
      pick[c] = home_q[c][best];
      home_q[c].delete(best);
      crd_in[c]--;
      n_in[c]++;
      env.on_home_flit(pick[c]);
    end
    p.s_req_flitv = pick[CH_REQ] != null;
    p.s_req_flit = (pick[CH_REQ] != null) ? req_flit_t'(pick[CH_REQ].bits) : '0;
    p.s_rsp_ack_flitv = pick[LANE_ACK] != null;
    p.s_rsp_ack_flit = (pick[LANE_ACK] != null) ? rsp_flit_t'(pick[LANE_ACK].bits) : '0;
    p.s_rsp_snp_flitv = pick[LANE_SNPRSP] != null;
    p.s_rsp_snp_flit = (pick[LANE_SNPRSP] != null) ? rsp_flit_t'(pick[LANE_SNPRSP].bits) : '0;
    p.s_dat_flitv = pick[CH_DAT] != null;
    p.s_dat_flit = (pick[CH_DAT] != null) ? pick[CH_DAT].bits : '0;

    // one credit a cycle per output channel while a slot is free
    p.m_rsp_lcrdv = grant(CH_RSP);
    p.m_snp_lcrdv = grant(CH_SNP);
    p.m_dat_lcrdv = grant(CH_DAT);
  endfunction

  function bit grant(chan_e c);
    int cap = env.cfg.out_slots[c];
    if (cap > `MHN_OUT_CRD_MAX) cap = `MHN_OUT_CRD_MAX;
    if (stall[c] > 0) begin
      stall[c]--;
      return 0;
    end
    if (env.cfg.bp_stall_pct != 0 && rng.pct(env.cfg.bp_stall_pct)) begin
      stall[c] = rng.range(1, env.cfg.bp_stall_max);
      return 0;
    end
    if (crd_out[c] + occupancy[c] >= cap) return 0;
    if (rng.pct(env.cfg.bp_pct[c])) return 0;
    crd_out[c]++;
    return 1;
  endfunction

  function void idle_outputs(mhn_ports p);
    p.s_req_flitv = 0;
    p.s_rsp_ack_flitv = 0;
    p.s_rsp_snp_flitv = 0;
    p.s_dat_flitv = 0;
    p.s_req_flit = 0;
    p.s_rsp_ack_flit = 0;
    p.s_rsp_snp_flit = 0;
    p.s_dat_flit = 0;
    p.m_rsp_lcrdv = 0;
    p.m_snp_lcrdv = 0;
    p.m_dat_lcrdv = 0;
  endfunction
endclass
