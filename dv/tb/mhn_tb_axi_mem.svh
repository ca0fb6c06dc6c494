typedef class mhn_axi_rd_rec;

class mhn_axi_burst;
  static int next_seq;
  int seq;
  bit [5:0] id;
  bit [47:0] addr;
  int len;
  int size;
  int burst;
  int beat;
  int ready;
  bit [1:0] resp;
  bit [1:0] resp_beats = 2'b11;  // beats in burst order that carry resp
  bit [3:0] resp_pair;  // RRESP of beat 0 in bits 1:0, of beat 1 in bits 3:2
  bit pair_v;
  mhn_axi_rd_rec rec;
  int accept_cycle;
  int first_valid_cycle;
  int done_cycle;
  // write data collected in order
  line_t wdata;
  bemask_t wstrb;
  poison_t wuser;

  function new();
    seq = next_seq++;
  endfunction
endclass

// Record of one write that reached the memory
class mhn_axi_wr_rec;
  int cycle;  // all data in
  int b_cycle = -1;  // B handshake
  bit [5:0] id;
  bit [47:0] addr;
  line_t data;
  bemask_t strb;
  poison_t user;
  bit [1:0] resp;
endclass

class mhn_axi_rd_rec;
  int valid_cycle;  // ARVALID first seen
  int accept_cycle;
  bit [5:0] id;
  bit [47:0] addr;
  bit [1:0] resp;
  int beat_cycle[2] = '{-1, -1};  // R handshake of each beat, in burst order
endclass

typedef struct {
  bit [255:0] data;
  bit [31:0] strb;
  bit last;
  bit [3:0] user;
} axi_wbeat_t;

// AXI4 SLAVE MEMORY
// Backing store of 64-bit words with one poison bit each; unwritten words
// read as the address pattern of mhn_golden::init_value.
class mhn_axi_mem;
  mhn_env env;
  mhn_rng rng;

  bit [63:0] word[bit [44:0]];
  bit pois[bit [44:0]];

  mhn_axi_burst rq[$];  // accepted reads
  mhn_axi_burst r_cur;  // burst whose beat is on the R channel
  mhn_axi_burst awq[$];  // accepted AW without all data
  axi_wbeat_t wq[$];
  mhn_axi_burst bq[$];  // complete writes waiting for B
  mhn_axi_burst b_cur;
  mhn_axi_wr_rec wr_log[$];
  mhn_axi_rd_rec rd_log[$];
  mhn_axi_rd_rec aw_log[$];  // AW handshakes, in the same record as reads
  mhn_axi_wr_rec wr_by_seq[int];

  // error injection: next access to a line gets this response, on a read
  // only in the beats of rd_err_beats_once when the line is listed there
  bit [1:0] rd_err_once[laddr_t];
  bit [1:0] rd_err_beats_once[laddr_t];
  bit [3:0] rd_pair_once[laddr_t];  // RRESP of each beat of the next read
  bit [1:0] wr_err_once[laddr_t];
  bit wr_err_keeps_data = 0;
  // writes to these lines do not issue B while set
  bit hold_b[laddr_t];
  bit hold_all_b;
  bit hold_aw;

  // protocol checks: payload seen with valid and no ready
  bit ar_wait;
  bit [74:0] ar_hold;
  bit aw_wait;
  bit [74:0] aw_hold;
  bit w_wait;
  bit [292:0] w_hold;
  int ar_valid_since = -1;
  int max_reads = 64;
  int max_writes = 64;

  // outputs for the next cycle
  bit arready_q;
  bit awready_q;
  bit wready_q;

  int n_reads;
  int n_writes;
  int rd_err_cycles[$];  // cycle of the last beat of each read burst answered with an error
  int wr_err_cycles[$];  // cycle of each B handshake with an error
  int n_rbeats;

  function new(mhn_env e, bit [63:0] seed);
    env = e;
    rng = new(seed ^ 64'hA71);
    reset();
  endfunction

  // The AXI state clears with the shared reset; the store keeps its contents
  function void reset();
    rq.delete();
    awq.delete();
    wq.delete();
    bq.delete();
    r_cur = null;
    b_cur = null;
    ar_wait = 0;
    aw_wait = 0;
    w_wait = 0;
    ar_valid_since = -1;
    arready_q = 0;
    awready_q = 0;
    wready_q = 0;
    hold_b.delete();
    hold_all_b = 0;
    hold_aw = 0;
  endfunction

  function bit idle();
    return rq.size() == 0 && awq.size() == 0 && wq.size() == 0 && bq.size() == 0 &&
        r_cur == null && b_cur == null;
  endfunction

  // BACKING STORE
  function bit [63:0] read_word(bit [47:0] a);
    bit [44:0] w = a[47:3];
    line_t init;
    if (word.exists(w)) return word[w];
    init = mhn_golden::init_value(a[47:6]);
    return init[a[5:3]*64+:64];
  endfunction

  function line_t read_line(laddr_t l);
    line_t v;
    for (int i = 0; i < 8; i++) v[i*64+:64] = read_word({l, i[2:0], 3'd0});
    return v;
  endfunction

  function poison_t read_poison(laddr_t l);
    poison_t p;
    for (int i = 0; i < 8; i++) begin
      bit [44:0] w = {l, i[2:0]};
      p[i] = pois.exists(w) ? pois[w] : 1'b0;
    end
    return p;
  endfunction

  function void write_line(laddr_t l, line_t v, bemask_t be, poison_t p);
    for (int i = 0; i < 8; i++) begin
      bit [44:0] w = {l, i[2:0]};
      bit [63:0] cur = read_word({l, i[2:0], 3'd0});
      bit [7:0] strb = be[i*8+:8];
      if (strb == 0) continue;
      for (int b = 0; b < 8; b++) if (strb[b]) cur[b*8+:8] = v[i*64+b*8+:8];
      word[w] = cur;
      if (p[i]) pois[w] = 1;
      else if (strb == 8'hFF) pois[w] = 0;
    end
  endfunction

  function int writes_to(laddr_t l);
    int n = 0;
    foreach (wr_log[i]) if (wr_log[i].addr[47:6] == l) n++;
    return n;
  endfunction

  function int reads_to(laddr_t l);
    int n = 0;
    foreach (rd_log[i]) if (rd_log[i].addr[47:6] == l) n++;
    return n;
  endfunction

  function int lat();
    return env.cfg.rd_lat + rng.range(0, env.cfg.lat_jitter);
  endfunction

  function void check_burst(string ch, bit [47:0] addr, bit [7:0] len, bit [2:0] size,
                            bit [1:0] burst, bit lock);
    if (env.cfg.strict_line_bursts &&
        (len != 8'd1 || size != 3'd5 || burst != 2'b01 || addr[5:0] != 0))
      mhn_log::error($sformatf("AXI %s not one 64-byte INCR line: addr %012h len %0d size %0d burst %0d",
                               ch, addr, len, size, burst));
    if (burst == 2'b01 && (addr[11:0] + (int'(len) + 1) * (1 << size)) > 4096)
      mhn_log::error($sformatf("AXI %s burst crosses 4 KB at %012h", ch, addr));
    if (lock) mhn_log::error($sformatf("AXI %s with lock", ch));
    if (slice_of(addr) != env.cfg.slice_id)
      mhn_log::error($sformatf("AXI %s to %012h, a line of another slice", ch, addr));
  endfunction

  // ONE CYCLE
  // p holds what the slice drove in this cycle and what we drove; our
  // outputs for the next cycle are written back into p.
  function void tick(mhn_ports p);
    int cyc = mhn_log::cycle;

    // AR
    if (ar_wait) begin
      if (!p.arvalid) mhn_log::error("ARVALID dropped before ARREADY");
      else if ({p.arid, p.araddr, p.arlen, p.arsize, p.arburst, p.arlock, p.arcache, p.arprot} !=
               ar_hold)
        mhn_log::error("AR payload changed while waiting for ARREADY");
    end
    if (p.arvalid && ar_valid_since < 0) ar_valid_since = cyc;
    if (p.arvalid && p.arready) begin
      mhn_axi_burst b = new;
      mhn_axi_rd_rec r = new;
      b.id = p.arid;
      b.addr = p.araddr;
      b.len = p.arlen;
      b.size = p.arsize;
      b.burst = p.arburst;
      b.accept_cycle = cyc;
      b.first_valid_cycle = ar_valid_since;
      b.ready = cyc + lat();
      b.resp = 0;
      check_burst("read", p.araddr, p.arlen, p.arsize, p.arburst, p.arlock);
      if (rd_err_once.exists(p.araddr[47:6])) begin
        b.resp = rd_err_once[p.araddr[47:6]];
        rd_err_once.delete(p.araddr[47:6]);
        if (rd_err_beats_once.exists(p.araddr[47:6])) begin
          b.resp_beats = rd_err_beats_once[p.araddr[47:6]];
          rd_err_beats_once.delete(p.araddr[47:6]);
        end
      end else if (rd_pair_once.exists(p.araddr[47:6])) begin
        b.resp_pair = rd_pair_once[p.araddr[47:6]];
        b.pair_v = 1;
        b.resp = b.resp_pair[1:0] | b.resp_pair[3:2];
        rd_pair_once.delete(p.araddr[47:6]);
      end else if (env.cfg.rd_err_pm != 0 && rng.permille(env.cfg.rd_err_pm)) begin
        b.resp = rng.pct(50) ? 2'b10 : 2'b11;
      end
      b.rec = r;
      rq.push_back(b);
      r.valid_cycle = ar_valid_since;
      r.accept_cycle = cyc;
      r.id = p.arid;
      r.addr = p.araddr;
      r.resp = b.resp;
      rd_log.push_back(r);
      if (rd_log.size() > 20000) rd_log.delete(0);
      n_reads++;
      ar_valid_since = -1;
    end
    ar_wait = p.arvalid && !p.arready;
    ar_hold = {p.arid, p.araddr, p.arlen, p.arsize, p.arburst, p.arlock, p.arcache, p.arprot};

    // AW
    if (aw_wait) begin
      if (!p.awvalid) mhn_log::error("AWVALID dropped before AWREADY");
      else if ({p.awid, p.awaddr, p.awlen, p.awsize, p.awburst, p.awlock, p.awcache, p.awprot} !=
               aw_hold)
        mhn_log::error("AW payload changed while waiting for AWREADY");
    end
    if (p.awvalid && p.awready) begin
      mhn_axi_burst b = new;
      b.id = p.awid;
      b.addr = p.awaddr;
      b.len = p.awlen;
      b.size = p.awsize;
      b.burst = p.awburst;
      b.accept_cycle = cyc;
      check_burst("write", p.awaddr, p.awlen, p.awsize, p.awburst, p.awlock);
      awq.push_back(b);
      begin
        mhn_axi_rd_rec a = new;
        a.valid_cycle = cyc;
        a.accept_cycle = cyc;
        a.id = p.awid;
        a.addr = p.awaddr;
        aw_log.push_back(a);
        if (aw_log.size() > 20000) aw_log.delete(0);
      end
    end
    aw_wait = p.awvalid && !p.awready;
    aw_hold = {p.awid, p.awaddr, p.awlen, p.awsize, p.awburst, p.awlock, p.awcache, p.awprot};

    // W
    if (w_wait) begin
      if (!p.wvalid) mhn_log::error("WVALID dropped before WREADY");
      else if ({p.wdata, p.wstrb, p.wlast, p.wuser} != w_hold)
        mhn_log::error("W payload changed while waiting for WREADY");
    end
    if (p.wvalid && p.wready) begin
      axi_wbeat_t w;
      w.data = p.wdata;
      w.strb = p.wstrb;
      w.last = p.wlast;
      w.user = p.wuser;
      wq.push_back(w);
    end
    w_wait = p.wvalid && !p.wready;
    w_hold = {p.wdata, p.wstrb, p.wlast, p.wuser};

    // R handshake
    if (p.rvalid && p.rready) begin
      n_rbeats++;
      if (r_cur.beat < 2) r_cur.rec.beat_cycle[r_cur.beat] = cyc;
      r_cur.beat++;
      if (r_cur.beat > r_cur.len && r_cur.resp != 0) rd_err_cycles.push_back(cyc);
      if (r_cur.beat > r_cur.len) begin
        foreach (rq[i])
          if (rq[i] == r_cur) begin
            rq.delete(i);
            break;
          end
        r_cur = null;
      end else if (env.cfg.mem_interleave) r_cur = null;
    end else if (p.rvalid && r_cur == null) mhn_log::error("memory model lost its R beat");

    // B handshake
    if (p.bvalid && p.bready) begin
      if (b_cur.resp != 0) wr_err_cycles.push_back(cyc);
      if (wr_by_seq.exists(b_cur.seq)) wr_by_seq[b_cur.seq].b_cycle = cyc;
      foreach (bq[i])
        if (bq[i] == b_cur) begin
          bq.delete(i);
          break;
        end
      b_cur = null;
    end

    complete_writes(cyc);
    drive(p, cyc);
  endfunction

  // Matches W beats to AW in order and writes the store
  function void complete_writes(int cyc);
    while (awq.size() != 0 && wq.size() >= awq[0].len + 1) begin
      mhn_axi_burst b = awq.pop_front();
      mhn_axi_wr_rec rec = new;
      bit [1:0] resp = 0;
      for (int i = 0; i <= b.len; i++) begin
        axi_wbeat_t w = wq.pop_front();
        int slot = (b.addr[5] + i) % 2;
        if (w.last != (i == b.len)) mhn_log::error($sformatf("WLAST %0d on beat %0d of %0d", w.last,
                                                            i, b.len + 1));
        if (i < 2) begin
          b.wdata[slot*256+:256] = w.data;
          b.wstrb[slot*32+:32] = w.strb;
          b.wuser[slot*4+:4] = w.user;
        end
      end
      if (wr_err_once.exists(b.addr[47:6])) begin
        resp = wr_err_once[b.addr[47:6]];
        wr_err_once.delete(b.addr[47:6]);
      end else if (env.cfg.wr_err_pm != 0 && rng.permille(env.cfg.wr_err_pm)) resp = 2'b10;
      if (resp == 0 || wr_err_keeps_data) write_line(b.addr[47:6], b.wdata, b.wstrb, b.wuser);
      b.resp = resp;
      b.done_cycle = cyc;
      b.ready = cyc + env.cfg.wr_lat + rng.range(0, env.cfg.lat_jitter);
      bq.push_back(b);
      rec.cycle = cyc;
      rec.id = b.id;
      rec.addr = b.addr;
      rec.data = b.wdata;
      rec.strb = b.wstrb;
      rec.user = b.wuser;
      rec.resp = resp;
      wr_log.push_back(rec);
      wr_by_seq[b.seq] = rec;
      if (wr_log.size() > 20000) wr_log.delete(0);
      n_writes++;
    end
  endfunction

  // oldest burst of its ID that is due, so each ID keeps its order; a burst
  // due in cycle n is driven from the edge that starts cycle n
  function bit eligible(mhn_axi_burst q[$], int i, int cyc);
    if (q[i].ready > cyc + 1) return 0;
    for (int j = 0; j < i; j++) if (q[j].id == q[i].id) return 0;
    return 1;
  endfunction

  function void drive(mhn_ports p, int cyc);
    // R
    if (!(p.rvalid && !p.rready)) begin
      if (r_cur == null && !rng.pct(env.cfg.rgap_pct)) begin
        int cand[$];
        foreach (rq[i]) if (eligible(rq, i, cyc)) cand.push_back(i);
        // with interleave off a started burst finishes first
        foreach (rq[i]) if (rq[i].beat != 0 && !env.cfg.mem_interleave) begin
          cand.delete();
          cand.push_back(i);
        end
        if (cand.size() != 0) r_cur = rq[cand[env.cfg.mem_ooo ? rng.range(0, cand.size() - 1) : 0]];
      end
      if (r_cur != null) begin
        bit [47:0] a = {r_cur.addr[47:6], 6'd0} + 48'(((int'(r_cur.addr[5]) + r_cur.beat) % 2) * 32);
        p.rvalid = 1;
        p.rid = r_cur.id;
        p.rresp = r_cur.pair_v ? r_cur.resp_pair[2*(r_cur.beat%2)+:2] :
            r_cur.resp_beats[r_cur.beat] ? r_cur.resp : 2'b00;
        p.rlast = r_cur.beat == r_cur.len;
        for (int k = 0; k < 4; k++) begin
          bit [44:0] w = a[47:3] + 45'(k);
          p.rdata[k*64+:64] = read_word({w, 3'd0});
          p.ruser[k] = pois.exists(w) ? pois[w] : 1'b0;
        end
        if (p.rresp != 0) p.rdata = {4{64'hDEAD_BEEF_BAD0_0BAD}};
      end else begin
        p.rvalid = 0;
        p.rlast = 0;
      end
    end

    // B
    if (!(p.bvalid && !p.bready)) begin
      if (b_cur == null && !rng.pct(env.cfg.bgap_pct) && !hold_all_b) begin
        int cand[$];
        foreach (bq[i])
          if (eligible(bq, i, cyc) && !(hold_b.exists(bq[i].addr[47:6]) && hold_b[bq[i].addr[47:6]]))
            cand.push_back(i);
        if (cand.size() != 0) b_cur = bq[cand[env.cfg.mem_ooo ? rng.range(0, cand.size() - 1) : 0]];
      end
      p.bvalid = b_cur != null;
      if (b_cur != null) begin
        p.bid = b_cur.id;
        p.bresp = b_cur.resp;
      end
    end

    // ready with random stalls and an outstanding limit
    p.arready = rng.pct(env.cfg.arready_pct) && rq.size() < max_reads;
    p.awready = rng.pct(env.cfg.awready_pct) && awq.size() + bq.size() < max_writes && !hold_aw;
    p.wready = rng.pct(env.cfg.wready_pct);
  endfunction

  function void idle_outputs(mhn_ports p);
    p.arready = 0;
    p.awready = 0;
    p.wready = 0;
    p.rvalid = 0;
    p.rlast = 0;
    p.bvalid = 0;
    p.rid = 0;
    p.bid = 0;
    p.rresp = 0;
    p.bresp = 0;
    p.rdata = 0;
    p.ruser = 0;
  endfunction
endclass
