// RANDOM TRAFFIC
function void mhn_agent::random_traffic();
  laddr_t l;
  bit [6:0] op;
  mhn_req_opts o;
  mhn_line x;
  if (env.cfg.issue_pct == 0 || dead || !env.traffic_on) return;
  if (!rng.pct(env.cfg.issue_pct)) return;

  // a store to a line held unique takes the slot of a request
  if (caching && rng.pct(env.cfg.store_pct)) begin
    laddr_t cand[$];
    foreach (lines[k])
      if (st_unique(lines[k].st) && lines[k].busy == null && !lines[k].pull_pending)
        cand.push_back(k);
    if (cand.size() != 0) begin
      bemask_t be = 0;
      l = cand[rng.range(0, cand.size() - 1)];
      if (rng.pct(50)) be = '1;
      else be = byte_range_mask(rng.range(0, 63), rng.range(1, 16));
      store(l, rng.line(), be);
      return;
    end
  end

  if (out.num() >= env.cfg.max_out) return;
  l = env.pick_line(this);
  if (caching) begin
    x = line(l);
    if (x.busy != null || x.pull_pending) return;
  end
  o = new;
  if (!pick_request(l, op, o)) return;
  void'(issue(op, pa_of(l) + 48'(o.addr_offset), o));
endfunction

// Picks a request the line state allows, weighted toward common classes
function bit mhn_agent::pick_request(laddr_t l, ref bit [6:0] op, mhn_req_opts o);
  int w[bit [6:0]];
  int total = 0;
  int r;
  cstate_e st = state(l);
  bit nosnp = env.is_nosnp_line(l);

  if (nosnp) begin
    w[`MHN_OP_READ_NO_SNP] = 6;
    w[`MHN_OP_WRITE_NO_SNP_FULL] = 3;
    w[`MHN_OP_WRITE_NO_SNP_PTL] = 3;
  end else if (!caching || st == ST_I) begin
    w[`MHN_OP_READ_ONCE] = 6;
    w[`MHN_OP_READ_ONCE_CLEAN_INV] = 3;
    w[`MHN_OP_CLEAN_SHARED] = 3;
    w[`MHN_OP_CLEAN_SHARED_PERSIST] = 2;
    w[`MHN_OP_CLEAN_SHARED_PERSIST_SEP] = 2;
    w[`MHN_OP_CLEAN_INVALID] = 3;
    w[`MHN_OP_WRITE_UNIQUE_FULL] = 3;
    w[`MHN_OP_WRITE_UNIQUE_PTL] = 3;
    if (env.cfg.use_make_invalid) begin
      w[`MHN_OP_READ_ONCE_MAKE_INV] = 1;
      w[`MHN_OP_MAKE_INVALID] = 1;
    end
    if (env.cfg.use_stash) begin
      w[`MHN_OP_STASH_ONCE_SHARED] = 2;
      w[`MHN_OP_STASH_ONCE_UNIQUE] = 1;
      w[`MHN_OP_STASH_ONCE_SEP_SHARED] = 1;
      w[`MHN_OP_STASH_ONCE_SEP_UNIQUE] = 1;
      w[`MHN_OP_WRITE_UNIQUE_FULL_STASH] = 1;
      w[`MHN_OP_WRITE_UNIQUE_PTL_STASH] = 1;
    end
    if (env.cfg.use_atomics) begin
      w[`MHN_OP_ATOMIC_STORE + 7'(rng.range(0, 7))] = 1;
      w[`MHN_OP_ATOMIC_LOAD + 7'(rng.range(0, 7))] = 1;
      w[`MHN_OP_ATOMIC_SWAP] = 1;
      w[`MHN_OP_ATOMIC_COMPARE] = 1;
    end
    if (caching) begin
      w[`MHN_OP_READ_SHARED] = 14;
      w[`MHN_OP_READ_UNIQUE] = 10;
      w[`MHN_OP_READ_CLEAN] = 5;
      w[`MHN_OP_READ_NOT_SHARED_DIRTY] = 5;
      w[`MHN_OP_READ_PREFER_UNIQUE] = 6;
      w[`MHN_OP_MAKE_UNIQUE] = 3;
    end
  end else begin
    case (st)
      ST_SC: begin
        w[`MHN_OP_MAKE_READ_UNIQUE] = 6;
        w[`MHN_OP_CLEAN_UNIQUE] = 6;
        w[`MHN_OP_MAKE_UNIQUE] = 2;
        w[`MHN_OP_READ_UNIQUE] = 2;
        w[`MHN_OP_EVICT] = 4;
        w[`MHN_OP_WRITE_EVICT_OR_EVICT] = 2;
        w[`MHN_OP_CLEAN_SHARED] = 2;
      end
      ST_SD: begin
        w[`MHN_OP_MAKE_READ_UNIQUE] = 4;
        w[`MHN_OP_CLEAN_UNIQUE] = 4;
        w[`MHN_OP_MAKE_UNIQUE] = 1;
        w[`MHN_OP_WRITE_BACK_FULL] = 6;
        w[`MHN_OP_WRITE_CLEAN_FULL] = 3;
      end
      ST_UC: begin
        w[`MHN_OP_EVICT] = 4;
        w[`MHN_OP_WRITE_EVICT_FULL] = 3;
        w[`MHN_OP_WRITE_EVICT_OR_EVICT] = 2;
        w[`MHN_OP_CLEAN_SHARED] = 1;
      end
      ST_UCE: w[`MHN_OP_EVICT] = 3;
      ST_UD: begin
        w[`MHN_OP_WRITE_BACK_FULL] = 6;
        w[`MHN_OP_WRITE_CLEAN_FULL] = 3;
      end
      ST_UDP: w[`MHN_OP_WRITE_BACK_PTL] = 6;
      default: ;
    endcase
    // holders keep most lines; eviction is the less common move
    if (!rng.pct(env.cfg.evict_pct * 3)) return 0;
    if ((st == ST_SC || st == ST_UC) && rng.pct(env.cfg.silent_drop_pct)) begin
      set_state(l, ST_I);
      return 0;
    end
  end

  foreach (w[k]) total += w[k];
  if (total == 0) return 0;
  r = rng.range(0, total - 1);
  foreach (w[k]) begin
    if (r < w[k]) begin
      op = k;
      break;
    end
    r -= w[k];
  end

  // options
  if (op_is_stash_once(op) || op_is_write_stash(op)) begin
    int tgt = rng.range(0, env.cfg.n_cache - 1);
    if (rng.pct(85)) o.stash_slot = tgt;
    o.lpid = 5'(rng.range(0, 31));
    o.lpid_valid = rng.pct(50) && o.stash_slot >= 0;
    o.grp = 8'(rng.range(0, 255));
  end
  if (op == `MHN_OP_CLEAN_SHARED_PERSIST_SEP) o.grp = 8'(rng.range(0, 255));
  if (op_is_partial_write(op)) begin
    o.be = rng.pct(20) ? '1 : byte_range_mask(rng.range(0, 63), rng.range(1, 40));
    if (rng.pct(20)) o.be = {rng.u32(), rng.u32()};
    if (op != `MHN_OP_WRITE_BACK_PTL && rng.pct(5)) o.cancel = 1;
  end
  if (op_is_atomic(op)) begin
    int b;
    if (op == `MHN_OP_ATOMIC_COMPARE) begin
      b = 2 << rng.range(0, 4);
      o.addr_offset = rng.range(0, 64 / b - 1) * b;
    end else begin
      b = 1 << rng.range(0, 3);
      o.addr_offset = rng.range(0, 64 / b - 1) * b;
    end
    o.atomic_bytes = b;
    o.operand = {rng.next(), rng.next()};
    o.swap = {rng.next(), rng.next()};
    // a compare that matches now and then
    if (op == `MHN_OP_ATOMIC_COMPARE && rng.pct(50)) o.operand_from_line = 1;
  end
  return 1;
endfunction

// FAULT INJECTION
function int mhn_agent::record_fault(int fclass, txn_t txn, bit [47:0] addr);
  mhn_fault_rec f = new;
  f.id = env.faults.size();
  f.fclass = fclass;
  f.src = nid;
  f.txn = txn;
  f.addr = addr;
  f.made_cycle = mhn_log::cycle;
  env.faults.push_back(f);
  faults_injected[fclass%32]++;
  faults_total++;
  mhn_log::debug($sformatf("slot %0d fault class %0d txn %03h", slot, fclass, txn));
  return f.id;
endfunction

// Malformed requests and stray responses, one draw per cycle
function void mhn_agent::inject_fault();
  int kind;
  laddr_t l;
  mhn_req_opts o;
  mhn_txn t;
  if (!env.cfg.faulty[slot] || env.cfg.fault_pm == 0 || dead || !env.traffic_on) return;
  if (!rng.permille(env.cfg.fault_pm)) return;
  kind = rng.range(0, 11);
  if (!env.cfg.fault_kinds[kind]) return;
  l = env.pick_line(this);
  o = new;
  o.expect_reject = 1;
  case (kind)
    F_BAD_OPCODE: begin
      bit [6:0] op;
      do op = 7'(rng.range(0, 127)); while (op_known(op));
      o.fault_class = `MHN_FC_BAD_OPCODE;
      t = issue(op, pa_of(l), o);
    end
    F_BAD_ATTR: begin
      o.fault_class = `MHN_FC_BAD_ATTR;
      case (rng.range(0, 3))
        0: begin
          o.expcompack = 0;
          t = issue(`MHN_OP_READ_SHARED, pa_of(l), o);
        end
        1: begin
          o.size = 3'd4;
          t = issue(`MHN_OP_READ_ONCE, pa_of(l), o);
        end
        2: begin
          o.expcompack = 1;
          t = issue(`MHN_OP_CLEAN_SHARED, pa_of(l), o);
        end
        default: begin
          o.snpattr = 0;
          t = issue(`MHN_OP_READ_ONCE, pa_of(l), o);
        end
      endcase
    end
    F_BAD_ADDR: begin
      bit [47:0] a = fix_slice(pa_of(l), env.cfg.slice_id + 3'd1);
      o.fault_class = `MHN_FC_BAD_ADDR;
      if (rng.pct(50)) begin
        a = pa_of(l);
        o.memattr = 4'b0010;
      end
      t = issue(`MHN_OP_READ_ONCE, a, o);
    end
    F_BAD_STASH: begin
      o.fault_class = `MHN_FC_BAD_STASH;
      o.lpid_valid = 1;
      o.lpid = 5'(rng.range(0, 31));
      // LPID valid without a NID is reserved; stash fields on a plain read too
      t = issue(rng.pct(50) ? `MHN_OP_STASH_ONCE_SHARED : `MHN_OP_READ_ONCE, pa_of(l), o);
    end
    F_NO_CREDIT: begin
      // only while no grant can be on its way, or the request would spend it
      if (credit_wait.size() != 0 || drop_next_grant) return;
      foreach (pcrd[i]) if (pcrd[i] != 0) return;
      foreach (out[k]) if (out[k].req.allowretry && !out[k].any_response) return;
      o.fault_class = `MHN_FC_NO_CREDIT;
      o.allowretry = 0;
      t = issue(`MHN_OP_READ_ONCE, pa_of(l), o);
    end
    F_UNEXP_RSP: begin
      // a TxnID above the tracker range matches no entry of any node
      rsp_t r = '{default: 0};
      int id;
      r.opcode = rng.pct(50) ? `MHN_RSP_COMP_ACK : `MHN_RSP_SNP_RESP;
      r.txn = txn_t'(rng.range(`MHN_TRK_N, 4095));
      id = record_fault(`MHN_FC_UNEXP_RSP, r.txn, 0);
      send_rsp_home(r, id);
    end
    F_UNEXP_DAT: begin
      dat_t d = '{default: 0};
      line_t junk = rng.line();
      int id;
      d.opcode = `MHN_DAT_NON_COPY_BACK_WR_DATA;
      d.txn = txn_t'(rng.range(`MHN_TRK_N, 4095));
      d.be = '1;
      d.data = junk[255:0];
      id = record_fault(`MHN_FC_UNEXP_DAT, d.txn, 0);
      send_dat(d, 1, id);
    end
    F_SILENT: begin
      if (!caching || env.silent_count() >= 1) return;
      env.go_silent(this);
    end
    F_CREDIT_UNUSED: drop_next_grant = 1;
    default: ;  // DUP_COMPACK, DIRTY_CLAIM, BAD_DATAPULL, CREDIT_UNUSED ride on other messages
  endcase
endfunction

// Writes back or drops a held line at the end of a test
function void mhn_agent::flush_line(laddr_t l);
  mhn_line x = line(l);
  case (x.st)
    ST_UD, ST_SD: void'(issue(`MHN_OP_WRITE_BACK_FULL, pa_of(l)));
    ST_UDP: void'(issue(`MHN_OP_WRITE_BACK_PTL, pa_of(l)));
    ST_UC, ST_UCE, ST_SC: void'(issue(`MHN_OP_EVICT, pa_of(l)));
    default: ;
  endcase
endfunction

// THROUGHPUT WORKLOAD
// Fixed mix of reads and CMOs over the workload lines, clean caches of
// limited size with silent drops, up to tput_max_out requests open.
function void mhn_agent::tput_traffic();
  bit [6:0] op;
  laddr_t l;
  int r;
  mhn_line x;
  mhn_req_opts o;
  int kind;
  if (awaiting_release || !env.traffic_on) return;
  if (out.num() >= env.cfg.tput_max_out) return;
  r = rng.range(0, 99);
  if (r < 30) op = `MHN_OP_READ_SHARED;
  else if (r < 40) op = `MHN_OP_READ_CLEAN;
  else if (r < 50) op = `MHN_OP_READ_UNIQUE;
  else if (r < 60) op = `MHN_OP_READ_ONCE;
  else if (r < 85) op = `MHN_OP_CLEAN_SHARED;
  else if (r < 95) op = `MHN_OP_CLEAN_INVALID;
  else op = `MHN_OP_CLEAN_SHARED_PERSIST;
  l = op_is_read(op) ? env.tput_line(rng) : env.tput_cmo_line(this, rng);
  x = line(l);
  if (x.busy != null || x.pull_pending) return;

  // reads and CleanInvalid go out from I: a clean copy is dropped silently
  if (x.st != ST_I && !(op == `MHN_OP_READ_UNIQUE && x.st == ST_SC) &&
      op != `MHN_OP_CLEAN_SHARED && op != `MHN_OP_CLEAN_SHARED_PERSIST)
    set_state(l, ST_I);
  if (op_is_alloc_read(op)) make_room();

  o = new;
  if (msg_fault((1 << F_BAD_ATTR) | (1 << F_BAD_STASH), kind)) begin
    o.expect_reject = 1;
    if (kind == F_BAD_ATTR) begin
      o.fault_class = `MHN_FC_BAD_ATTR;
      if (op_compack_rule(op) == 2) o.expcompack = 0;
      else o.size = 3'd5;
    end else begin
      o.fault_class = `MHN_FC_BAD_STASH;
      o.lpid_valid = 1;
    end
  end
  void'(issue(op, pa_of(l), o));
endfunction

// Drops a random clean line when the cache is full
function void mhn_agent::make_room();
  int tries = 0;
  while (held_list.size() >= env.cfg.tput_capacity && tries < 16) begin
    laddr_t v = held_list[rng.range(0, held_list.size() - 1)];
    tries++;
    if (lines[v].busy != null || st_dirty(lines[v].st)) continue;
    set_state(v, ST_I);
  end
endfunction

// A faulty model breaks a message with probability msg_fault_pct. The kind
// is drawn evenly from those that fit the message: a request can carry a
// bad attribute or bad stash bits, a snoop answer a dirty claim or a
// DataPull, a CompAck a duplicate or a stray response.
function bit mhn_agent::msg_fault(int kind_mask, ref int kind);
  int kinds[$];
  if (!env.cfg.faulty[slot] || env.cfg.msg_fault_pct == 0 || awaiting_release) return 0;
  if (!rng.pct(env.cfg.msg_fault_pct)) return 0;
  for (int k = 0; k < 16; k++) if (kind_mask[k]) kinds.push_back(k);
  if (kinds.size() == 0) return 0;
  kind = kinds[rng.range(0, kinds.size() - 1)];
  if (kind == F_UNEXP_RSP) begin
    // a response for no outstanding transaction, beside the real message
    rsp_t r = '{default: 0};
    int id;
    r.opcode = rng.pct(50) ? `MHN_RSP_COMP_ACK : `MHN_RSP_SNP_RESP;
    r.txn = txn_t'(rng.range(`MHN_TRK_N, 4095));
    id = record_fault(`MHN_FC_UNEXP_RSP, r.txn, 0);
    send_rsp_home(r, id);
    return 0;
  end
  return 1;
endfunction

// FLOOD
// TxnIDs above the tracker range in turn, so that a record names its flit
function txn_t mhn_agent::flood_txn();
  flood_next_txn++;
  if (flood_next_txn > 4095 || flood_next_txn < `MHN_TRK_N) flood_next_txn = `MHN_TRK_N;
  return txn_t'(flood_next_txn);
endfunction

// Two malformed flits of each kind wait toward the slice at all times: a
// reserved REQ opcode, a CompAck and a SnpResp for no transaction, and write
// data for no transaction. A new one goes when one reached the port, so two
// flooding nodes fill every input each cycle, while the interconnect still
// serves older flits of other nodes first.
function void mhn_agent::flood_tick();
  bit ready[4];
  if (!env.traffic_on) return;
  foreach (flood_fault[k]) begin
    while (flood_wait[k].size() != 0 && env.faults[flood_wait[k][0]].port_cycle >= 0)
      void'(flood_wait[k].pop_front());
    ready[k] = flood_wait[k].size() < 2;
  end

  if (ready[0]) begin
    mhn_req_opts o = new;
    mhn_txn t;
    bit [6:0] op;
    do op = 7'(rng.range(0, 127)); while (op_known(op));
    o.expect_reject = 1;
    o.fault_class = `MHN_FC_BAD_OPCODE;
    t = issue(op, pa_of(env.pick_line(this)), o);
    flood_fault[0] = t.fault_id;
    flood_wait[0].push_back(t.fault_id);
  end

  for (int k = 1; k <= 2; k++) begin
    rsp_t r = '{default: 0};
    if (!ready[k]) continue;
    r.opcode = (k == 1) ? `MHN_RSP_COMP_ACK : `MHN_RSP_SNP_RESP;
    r.txn = flood_txn();
    flood_fault[k] = record_fault(`MHN_FC_UNEXP_RSP, r.txn, 0);
    flood_wait[k].push_back(flood_fault[k]);
    send_rsp_home(r, flood_fault[k]);
  end

  if (ready[3]) begin
    dat_t d = '{default: 0};
    line_t junk = rng.line();
    d.opcode = `MHN_DAT_NON_COPY_BACK_WR_DATA;
    d.txn = flood_txn();
    d.be = '1;
    d.data = junk[255:0];
    flood_fault[3] = record_fault(`MHN_FC_UNEXP_DAT, d.txn, 0);
    flood_wait[3].push_back(flood_fault[3]);
    send_dat(d, 1, flood_fault[3]);
  end
endfunction
