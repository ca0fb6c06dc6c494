// LINE VALUE HISTORY
// Each coherent or non-snoopable line keeps the sequence of values it has
// taken. A read may return, byte by byte, any value from the versions that
// were current between its issue and its completion, or a byte written by a
// write still in flight. Bytes whose order against a racing write cannot be
// known from outside are marked unknown and accept any value until a unique
// holder or a whole-line write makes them known again.
class mhn_line_hist;
  line_t value[$];
  bemask_t known[$];
  bit poison_ok[$];  // poisoned data is a legal outcome
  int cycle_of[$];
  // writes and atomics issued and not complete: their bytes are legal reads
  line_t wr_data[int];
  bemask_t wr_be[int];
  bit wr_unknown[int];
  int wr_start_version[int];
endclass

typedef class mhn_axi_mem;

class mhn_golden;
  mhn_axi_mem mem;  // a new line starts from the memory contents
  mhn_line_hist h[laddr_t];
  int checks;
  int bytes_unchecked;
  bit enable = 1;

  // Initial memory contents are a function of the address, shared with the
  // AXI memory model.
  static function line_t init_value(laddr_t l);
    line_t v;
    bit [63:0] x = {l, 22'h2A5F1} ^ 64'hC3A5_5A3C_0F0F_F0F0;
    for (int i = 0; i < 8; i++) begin
      x ^= x << 13;
      x ^= x >> 7;
      x ^= x << 17;
      v[i*64+:64] = x;
    end
    return v;
  endfunction

  function mhn_line_hist get(laddr_t l);
    if (!h.exists(l)) begin
      mhn_line_hist n = new;
      n.value.push_back(mem != null ? mem.read_line(l) : init_value(l));
      n.known.push_back('1);
      n.poison_ok.push_back(mem != null ? mem.read_poison(l) != 0 : 1'b0);
      n.cycle_of.push_back(0);
      h[l] = n;
    end
    return h[l];
  endfunction

  function int version(laddr_t l);
    mhn_line_hist x = get(l);
    return x.value.size() - 1;
  endfunction

  function line_t last_value(laddr_t l);
    mhn_line_hist x = get(l);
    return x.value[x.value.size()-1];
  endfunction

  function bemask_t last_known(laddr_t l);
    mhn_line_hist x = get(l);
    return x.known[x.known.size()-1];
  endfunction

  function void push(laddr_t l, line_t v, bemask_t k, bit p);
    mhn_line_hist x = get(l);
    x.value.push_back(v);
    x.known.push_back(k);
    x.poison_ok.push_back(p);
    x.cycle_of.push_back(mhn_log::cycle);
    // A long run keeps only the recent past of a line
    if (x.value.size() > 4096) begin
      x.value.delete(0);
      x.known.delete(0);
      x.poison_ok.delete(0);
      x.cycle_of.delete(0);
      foreach (x.wr_start_version[i]) x.wr_start_version[i]--;
    end
  endfunction

  // A unique holder's whole copy becomes the line value; poison it holds
  // stays legal
  function void holder_value(laddr_t l, line_t v, bemask_t valid, bit poisoned = 0);
    line_t nv = merge_bytes(last_value(l), v, valid);
    bemask_t nk = last_known(l) | valid;
    if (concurrent_writers(l)) nk = last_known(l) & ~writer_bytes(l) | valid;
    push(l, nv, nk, poisoned);
  endfunction

  function bit concurrent_writers(laddr_t l);
    mhn_line_hist x = get(l);
    return x.wr_data.num() != 0;
  endfunction

  function bemask_t writer_bytes(laddr_t l);
    mhn_line_hist x = get(l);
    bemask_t m = 0;
    foreach (x.wr_be[i]) m |= x.wr_be[i];
    return m;
  endfunction

  // Poison stays possible after a write of be when the line could hold it
  // before and a chunk is not written whole
  function bit poison_kept(laddr_t l, bemask_t be);
    mhn_line_hist x = get(l);
    if (!x.poison_ok[x.poison_ok.size()-1]) return 0;
    for (int c = 0; c < 8; c++) if (be[c*8+:8] != 8'hFF) return 1;
    return 0;
  endfunction

  // Write or atomic from outside the caches, keyed by a global transaction id
  function void writer_start(laddr_t l, int key, line_t data, bemask_t be, bit unknown_value);
    mhn_line_hist x = get(l);
    x.wr_data[key] = data;
    x.wr_be[key] = be;
    x.wr_unknown[key] = unknown_value;
    x.wr_start_version[key] = x.value.size() - 1;
  endfunction

  // At completion the write lands on the newest value; racing writers or
  // stores since its start make its bytes unknown.
  function void writer_done(laddr_t l, int key, bit applied, line_t data);
    mhn_line_hist x = get(l);
    bemask_t be;
    bit race;
    line_t nv;
    bemask_t nk;
    if (!x.wr_data.exists(key)) return;
    be = x.wr_be[key];
    race = (x.value.size() - 1 != x.wr_start_version[key]) || x.wr_data.num() > 1 ||
        x.wr_unknown[key];
    x.wr_data.delete(key);
    x.wr_be.delete(key);
    x.wr_unknown.delete(key);
    x.wr_start_version.delete(key);
    if (!applied) return;
    nv = merge_bytes(last_value(l), data, be);
    nk = race ? (last_known(l) & ~be) : (last_known(l) | be);
    push(l, nv, nk, poison_kept(l, be));
  endfunction

  // The value may have gone back to an older memory value or be lost
  function void make_unknown(laddr_t l, bit poison_possible);
    push(l, last_value(l), '0, poison_possible);
  endfunction

  // Checks read data against every value legal between version lo and now.
  // Returns an empty string when legal.
  function string check_read(laddr_t l, int lo, line_t data, bemask_t be, poison_t poison,
                             bit poison_expected);
    mhn_line_hist x = get(l);
    bit pois_ok = poison_expected;
    int hi = x.value.size() - 1;
    checks++;
    if (!enable) return "";
    if (lo < 0) lo = 0;
    if (lo > hi) lo = hi;
    for (int v = lo; v <= hi; v++) if (x.poison_ok[v]) pois_ok = 1;
    if (poison != 0 && !pois_ok) return $sformatf("unexpected poison %02h", poison);
    for (int b = 0; b < 64; b++) begin
      bit ok = 0;
      if (!be[b]) continue;
      if (poison[b/8]) continue;
      for (int v = lo; v <= hi && !ok; v++) begin
        if (!x.known[v][b]) ok = 1;
        else if (x.value[v][b*8+:8] == data[b*8+:8]) ok = 1;
      end
      foreach (x.wr_data[k]) begin
        if (ok) break;
        if (x.wr_be[k][b] && (x.wr_unknown[k] || x.wr_data[k][b*8+:8] == data[b*8+:8])) ok = 1;
      end
      if (!ok) begin
        return $sformatf("byte %0d is %02h, legal values from version %0d: %s", b,
                         data[b*8+:8], lo, legal_bytes(l, lo, b));
      end
    end
    return "";
  endfunction

  function string legal_bytes(laddr_t l, int lo, int b);
    mhn_line_hist x = get(l);
    string s = "";
    for (int v = lo; v < x.value.size(); v++)
      s = {s, $sformatf("%02h@%0d ", x.value[v][b*8+:8], x.cycle_of[v])};
    foreach (x.wr_data[k]) s = {s, $sformatf("w%02h ", x.wr_data[k][b*8+:8])};
    return s;
  endfunction
endclass
