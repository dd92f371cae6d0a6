// ============================================================================
// tsp_l1_agent.svh : MESI L1 core agent with TLB and rename
// ============================================================================

typedef enum int { CORE_LOAD, CORE_STORE, CORE_EVICT } tsp_core_op_e;

typedef struct {
  tsp_core_op_e kind;
  tsp_pa_line_t pa;
  int unsigned  word;
  bit           from_test;  // queued by the test, not drawn by the random traffic
} tsp_core_op_t;

class tsp_l1_line;
  tsp_grant_e     state;     // GRANT_S, GRANT_E or GRANT_M
  tsp_line_t      name;
  tsp_line_data_t data;
  tsp_poison_t    poison;
endclass

class tsp_miss;
  tsp_req_op_e  op;
  tsp_pa_line_t pa;
  u64_t         page;
  int unsigned  slice;
  int unsigned  sent_slice;
  bit           store;
  int unsigned  word;
  longint       issued;
  tsp_req_msg_t msg;
  bit           for_test;  // sent while a test's operation was tried
endclass

typedef struct {
  tsp_line_t      name;
  tsp_line_data_t data;
  tsp_poison_t    poison;
} tsp_wbuf_entry_t;

typedef struct {
  tsp_req_op_e  op;
  tsp_pa_line_t pa;
  longint       cycle;
} tsp_core_error_t;

// a SnpRename whose rename answer or fence has not left yet
typedef struct {
  int unsigned  slice;
  tsp_snp_tag_t snp_tag;
  tsp_line_t    line;
  longint       at;
  bit           answered;
} tsp_rename_due_t;

class tsp_l1_agent;
  int unsigned      id;
  tsp_data_checker  chk;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  int unsigned  part;
  int unsigned  capacity        = 64;
  int unsigned  max_outstanding = 16;
  bit           drop_after_load;
  int unsigned  evict_permille;
  int unsigned  retry_delay     = 8;
  int unsigned  rename_delay;
  // a held rename answer keeps COMMIT open, a held RenameAck keeps S's entry retiring
  bit           hold_rename_answer;
  bit           hold_rename_ack;
  // random traffic
  bit           random_on;
  int unsigned  rate_pct        = 50;
  int unsigned  store_pct       = 40;
  tsp_pa_line_t pool[$];

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  tsp_core_op_t    ops[$];
  tsp_l1_line      lines[u64_t];
  tsp_miss         miss[int];
  int              busy_line[u64_t];
  int unsigned     fills;
  tsp_color_t      tlb[u64_t];
  int              tlb_pending[u64_t];
  tsp_color_t      tlb_rename[u64_t];
  tsp_wbuf_entry_t wbuf[u64_t];
  int unsigned     next_txn;
  tsp_miss         retry_q[$];
  longint          retry_at[$];
  tsp_rename_due_t rename_q[$];
  // set while the operation at the head of ops comes from the test
  bit              trying_test_op;

  // to the mesh
  tsp_req_item_t   req_out[$];
  tsp_srsp_item_t  srsp_out[$];

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  longint unsigned loads;
  longint unsigned stores;
  longint unsigned l1_hits;
  longint unsigned requests;
  longint unsigned retries;
  longint unsigned tt_resps;
  longint unsigned snoops;
  longint unsigned renames;
  longint unsigned fences;
  tsp_core_error_t errors[$];

  function new(int unsigned id, tsp_data_checker chk);
    this.id = id;
    this.chk = chk;
    this.part = id % NUM_PARTS;
  endfunction

  function void reset();
    ops.delete();
    lines.delete();
    miss.delete();
    busy_line.delete();
    fills = 0;
    tlb.delete();
    tlb_pending.delete();
    tlb_rename.delete();
    wbuf.delete();
    retry_q.delete();
    retry_at.delete();
    rename_q.delete();
    req_out.delete();
    srsp_out.delete();
  endfunction

  function bit idle();
    return ops.size() == 0 && miss.num() == 0 && retry_q.size() == 0 && req_out.size() == 0 && rename_q.size() == 0;
  endfunction

  // Every operation that the test queued is done, with each request sent
  // for it (TtLookup, eviction for room, the miss itself) answered. Random
  // traffic may still be open.
  function bit test_ops_done();
    foreach (ops[i]) if (ops[i].from_test) return 1'b0;
    foreach (miss[t]) if (miss[t].for_test) return 1'b0;
    return 1'b1;
  endfunction

  function int unsigned outstanding();
    return miss.num();
  endfunction

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------
  local function int alloc_txn();
    for (int i = 0; i < 256; i++) begin
      int t;
      t = (next_txn + i) % 256;
      if (!miss.exists(t)) begin
        next_txn = (t + 1) % 256;
        return t;
      end
    end
    return -1;
  endfunction

  local function tsp_line_t name_of(tsp_pa_line_t pa);
    return pa_to_line(pa, tlb[pa_page(pa)]);
  endfunction

  local function void send(tsp_miss m);
    tsp_req_item_t item;
    m.sent_slice = m.slice;
    item.slice = m.slice;
    item.msg = m.msg;
    req_out.push_back(item);
    requests++;
  endfunction

  local function int request(tsp_req_op_e op, tsp_pa_line_t pa, bit store, int unsigned word);
    tsp_miss m;
    int t;
    t = alloc_txn();
    if (t < 0) return -1;
    m = new();
    m.op = op;
    m.pa = pa;
    m.page = pa_page(pa);
    m.store = store;
    m.word = word;
    m.issued = tsp_log::cycle;
    m.for_test = trying_test_op;
    m.msg = '0;
    m.msg.op = op;
    m.msg.src = tsp_core_id_t'(id);
    m.msg.txn_id = tsp_txn_id_t'(t);
    m.msg.part = tsp_part_t'(part);
    if (op == REQ_TT_LOOKUP) begin
      m.msg.line = tsp_line_t'(pa);
      m.slice = id;
    end else begin
      m.msg.line = name_of(pa);
      m.slice = line_slice(m.msg.line);
      busy_line[pa_key(pa)] = t;
    end
    if (op == REQ_WRITEBACK) begin
      m.msg.data = wbuf[pa_key(pa)].data;
      m.msg.poison = wbuf[pa_key(pa)].poison;
    end
    if (op inside {REQ_RD_SHARED, REQ_RD_UNIQUE}) fills++;
    miss[t] = m;
    send(m);
    return t;
  endfunction

  // Evicts one line: M by WriteBack, E by Evict, S silently.
  function bit evict_line(tsp_pa_line_t pa);
    tsp_l1_line l;
    u64_t k;
    k = pa_key(pa);
    if (!lines.exists(k) || busy_line.exists(k)) return 1'b0;
    l = lines[k];
    case (l.state)
      GRANT_M: begin
        wbuf[k].name = l.name;
        wbuf[k].data = l.data;
        wbuf[k].poison = l.poison;
        lines.delete(k);
        if (request(REQ_WRITEBACK, pa, 1'b0, 0) < 0) return 1'b0;
      end
      GRANT_E: begin
        lines.delete(k);
        if (request(REQ_EVICT, pa, 1'b0, 0) < 0) return 1'b0;
      end
      default: lines.delete(k);
    endcase
    return 1'b1;
  endfunction

  local function bit make_room();
    u64_t keys[$];
    int start;
    if (lines.num() + fills < capacity) return 1'b1;
    foreach (lines[k]) if (!busy_line.exists(k)) keys.push_back(k);
    if (keys.size() == 0) return 1'b0;
    start = $urandom_range(keys.size() - 1);
    return evict_line(key_pa(keys[start]));
  endfunction

  local function void do_store(tsp_pa_line_t pa, int unsigned word);
    tsp_l1_line l;
    logic [WORD_BITS-1:0] value;
    l = lines[pa_key(pa)];
    value = chk.next_value(id);
    l.data[word*WORD_BITS +: WORD_BITS] = value;
    l.poison[word] = 1'b0;
    l.state = GRANT_M;
    chk.store(pa, word, value);
    stores++;
  endfunction

  local function void do_load(tsp_pa_line_t pa);
    string why;
    tsp_l1_line l;
    l = lines[pa_key(pa)];
    if (!chk.check_load(pa, l.data, l.poison, why))
      tsp_log::fail($sformatf("core %0d load of %h from its %s copy: %s", id, pa, l.state.name(), why));
    else tsp_log::passed++;
    loads++;
  endfunction

  // Tries the operation; returns 1 once it has been done or sent.
  local function bit try_op(tsp_core_op_t op);
    u64_t k;
    u64_t page;
    tsp_l1_line l;
    k = pa_key(op.pa);
    page = pa_page(op.pa);
    if (busy_line.exists(k)) return 1'b0;
    if (!tlb.exists(page)) begin
      if (!tlb_pending.exists(page) && miss.num() < max_outstanding) begin
        int t;
        t = request(REQ_TT_LOOKUP, op.pa, 1'b0, 0);
        if (t >= 0) tlb_pending[page] = t;
      end
      return 1'b0;
    end
    l = lines.exists(k) ? lines[k] : null;
    if (l != null && l.name != name_of(op.pa))
      tsp_log::fail($sformatf("core %0d: TLB names %h as %h, its L1 line as %h", id, op.pa, name_of(op.pa), l.name));
    case (op.kind)
      CORE_LOAD: begin
        if (l != null) begin
          l1_hits++;
          do_load(op.pa);
          if (drop_after_load) void'(evict_line(op.pa));
          return 1'b1;
        end
        if (miss.num() >= max_outstanding || !make_room()) return 1'b0;
        return request(REQ_RD_SHARED, op.pa, 1'b0, op.word) >= 0;
      end
      CORE_STORE: begin
        if (l != null && l.state != GRANT_S) begin
          l1_hits++;
          do_store(op.pa, op.word);
          return 1'b1;
        end
        if (miss.num() >= max_outstanding) return 1'b0;
        if (l != null) return request(REQ_UPGRADE, op.pa, 1'b1, op.word) >= 0;
        if (!make_room()) return 1'b0;
        return request(REQ_RD_UNIQUE, op.pa, 1'b1, op.word) >= 0;
      end
      default: begin
        if (l != null) void'(evict_line(op.pa));
        return 1'b1;
      end
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // One cycle
  // --------------------------------------------------------------------------
  function void tick();
    send_renames();

    // retried requests go out again under the name now held
    while (retry_q.size() > 0 && retry_at[0] <= tsp_log::cycle) begin
      tsp_miss m;
      m = retry_q.pop_front();
      void'(retry_at.pop_front());
      if (m.op != REQ_TT_LOOKUP && tlb.exists(m.page)) begin
        m.msg.line = name_of(m.pa);
        m.slice = line_slice(m.msg.line);
      end
      send(m);
    end

    // Background evictions stop with the random traffic, so that no WriteBack
    // or Evict can leave after a quiet point that a test checks at.
    if (random_on && evict_permille != 0 && $urandom_range(999) < evict_permille && lines.num() > 0) begin
      u64_t keys[$];
      foreach (lines[k]) keys.push_back(k);
      void'(evict_line(key_pa(keys[$urandom_range(keys.size() - 1)])));
    end

    if (ops.size() == 0 && random_on && pool.size() > 0 && $urandom_range(99) < rate_pct) begin
      tsp_core_op_t op;
      op.pa = pool[$urandom_range(pool.size() - 1)];
      op.kind = ($urandom_range(99) < store_pct) ? CORE_STORE : CORE_LOAD;
      op.word = $urandom_range(WORDS_PER_LINE - 1);
      op.from_test = 1'b0;
      ops.push_back(op);
    end

    if (ops.size() > 0) begin
      trying_test_op = ops[0].from_test;
      if (try_op(ops[0])) void'(ops.pop_front());
      trying_test_op = 1'b0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // DN messages
  // --------------------------------------------------------------------------
  function void receive(int unsigned slice, tsp_dn_msg_t msg);
    if (dn_is_snoop(msg.op)) snoop(slice, msg);
    else response(slice, msg);
  endfunction

  local function void finish(int t, tsp_miss m);
    if (m.op inside {REQ_RD_SHARED, REQ_RD_UNIQUE} && fills > 0) fills--;
    if (m.op != REQ_TT_LOOKUP) busy_line.delete(pa_key(m.pa));
    miss.delete(t);
  endfunction

  local function void install(tsp_miss m, tsp_dn_msg_t msg);
    tsp_l1_line l;
    string why;
    if (!chk.check_grant(m.pa, msg.data, msg.poison, why))
      tsp_log::fail($sformatf("core %0d %s of %h got stale data: %s", id, m.op.name(), m.pa, why));
    else tsp_log::passed++;
    l = new();
    l.state = msg.grant;
    l.name = m.msg.line;
    l.data = msg.data;
    l.poison = msg.poison;
    lines[pa_key(m.pa)] = l;
  endfunction

  local function void response(int unsigned slice, tsp_dn_msg_t msg);
    int t;
    tsp_miss m;
    t = int'(msg.txn_id);
    if (!miss.exists(t)) begin
      tsp_log::fail($sformatf("core %0d: %s for txn %0d, which has no request", id, msg.op.name(), t));
      return;
    end
    m = miss[t];
    // a held request is answered by the slice of the name it was renamed to
    if (msg.op == DN_RETRY ? slice != m.sent_slice : slice != m.slice)
      tsp_log::fail($sformatf("core %0d: txn %0d %s from slice %0d, sent to %0d, expected from %0d", id, t, msg.op.name(),
                              slice, m.sent_slice, m.slice));

    if (msg.op == DN_RETRY) begin
      retries++;
      retry_q.push_back(m);
      retry_at.push_back(tsp_log::cycle + retry_delay);
      return;
    end

    if (m.op == REQ_TT_LOOKUP) begin
      if (msg.op != DN_TT_RESP) tsp_log::fail($sformatf("core %0d: TtLookup answered by %s", id, msg.op.name()));
      else tt_resps++;
      tlb[m.page] = tlb_rename.exists(m.page) ? tlb_rename[m.page] : msg.color;
      tlb_rename.delete(m.page);
      tlb_pending.delete(m.page);
      finish(t, m);
      return;
    end

    if (msg.op == DN_ERROR) begin
      tsp_core_error_t e;
      e.op = m.op;
      e.pa = m.pa;
      e.cycle = tsp_log::cycle;
      errors.push_back(e);
      if (m.op == REQ_WRITEBACK) wbuf.delete(pa_key(m.pa));
      finish(t, m);
      return;
    end

    case (m.op)
      REQ_RD_SHARED: begin
        if (msg.op != DN_DATA || !(msg.grant inside {GRANT_S, GRANT_E})) begin
          tsp_log::fail($sformatf("core %0d: RdShared of %h answered by %s %s", id, m.pa, msg.op.name(), msg.grant.name()));
          finish(t, m);
          return;
        end
        install(m, msg);
        finish(t, m);
        loads++;
        if (drop_after_load) void'(evict_line(m.pa));
      end
      REQ_RD_UNIQUE, REQ_UPGRADE: begin
        if (msg.op == DN_DATA && msg.grant == GRANT_E) begin
          install(m, msg);
        end else if (!(m.op == REQ_UPGRADE && msg.op == DN_ACK)) begin
          tsp_log::fail($sformatf("core %0d: %s of %h answered by %s %s", id, m.op.name(), m.pa, msg.op.name(), msg.grant.name()));
          finish(t, m);
          return;
        end else if (!lines.exists(pa_key(m.pa)) || lines[pa_key(m.pa)].state != GRANT_S) begin
          tsp_log::fail($sformatf("core %0d: Upgrade of %h acknowledged after its copy was invalidated", id, m.pa));
          finish(t, m);
          return;
        end
        do_store(m.pa, m.word);
        finish(t, m);
      end
      REQ_WRITEBACK, REQ_EVICT: begin
        if (msg.op != DN_ACK)
          tsp_log::fail($sformatf("core %0d: %s of %h answered by %s", id, m.op.name(), m.pa, msg.op.name()));
        wbuf.delete(pa_key(m.pa));
        finish(t, m);
      end
      default: finish(t, m);
    endcase
  endfunction

  local function void snoop(int unsigned slice, tsp_dn_msg_t msg);
    tsp_srsp_item_t r;
    tsp_pa_line_t pa;
    u64_t k;
    snoops++;
    pa = line_to_pa(msg.line);
    k = pa_key(pa);

    if (msg.op == DN_SNP_RENAME) begin
      tsp_rename_due_t due;
      rename(msg.line, msg.color);
      renames++;
      due.slice = slice;
      due.snp_tag = msg.snp_tag;
      due.line = msg.line;
      due.at = tsp_log::cycle + rename_delay;
      due.answered = 1'b0;
      rename_q.push_back(due);
      send_renames();
      return;
    end

    r.slice = slice;
    r.msg = '0;
    r.msg.src = tsp_core_id_t'(id);
    r.msg.snp_tag = msg.snp_tag;
    if (wbuf.exists(k) && wbuf[k].name == msg.line) begin
      r.msg.has_data = 1'b1;
      r.msg.data = wbuf[k].data;
      r.msg.poison = wbuf[k].poison;
    end else if (lines.exists(k) && lines[k].name == msg.line) begin
      tsp_l1_line l;
      l = lines[k];
      if (l.state == GRANT_M) begin
        r.msg.has_data = 1'b1;
        r.msg.data = l.data;
        r.msg.poison = l.poison;
      end
      if (msg.op == DN_SNP_INV) lines.delete(k);
      else l.state = GRANT_S;
    end
    srsp_out.push_back(r);
  endfunction

  // Rename answers leave on SRSP in snoop order and never wait for REQ. Each
  // RenameAck follows its answer on REQ, behind every request already sent to
  // the slice, and marks the end of the old name's requests there.
  local function void send_renames();
    foreach (rename_q[i]) begin
      tsp_srsp_item_t r;
      if (rename_q[i].answered) continue;
      if (hold_rename_answer || rename_q[i].at > tsp_log::cycle) break;
      r.slice = rename_q[i].slice;
      r.msg = '0;
      r.msg.kind = SRSP_RENAME;
      r.msg.src = tsp_core_id_t'(id);
      r.msg.snp_tag = rename_q[i].snp_tag;
      srsp_out.push_back(r);
      rename_q[i].answered = 1'b1;
    end
    while (rename_q.size() > 0 && rename_q[0].answered && !hold_rename_ack) begin
      tsp_req_item_t fence;
      fence.slice = rename_q[0].slice;
      fence.msg = '0;
      fence.msg.op = REQ_RENAME_ACK;
      fence.msg.src = tsp_core_id_t'(id);
      fence.msg.txn_id = '0;
      fence.msg.line = rename_q[0].line;
      fence.msg.snp_tag = rename_q[0].snp_tag;
      req_out.push_back(fence);
      requests++;
      fences++;
      void'(rename_q.pop_front());
    end
  endfunction

  // Every structure holding a name of the page takes the new color.
  local function void rename(tsp_line_t old_line, tsp_color_t color);
    tsp_page_t page;
    u64_t pa_page_key;
    page = line_page(old_line);
    pa_page_key = pa_page(line_to_pa(old_line));
    foreach (lines[k])
      if (line_page(lines[k].name) == page) lines[k].name = pa_to_line(key_pa(k), color);
    foreach (wbuf[k])
      if (line_page(wbuf[k].name) == page) wbuf[k].name = pa_to_line(key_pa(k), color);
    foreach (retry_q[i])
      if (retry_q[i].page == pa_page_key && retry_q[i].op != REQ_TT_LOOKUP) begin
        retry_q[i].msg.line = pa_to_line(retry_q[i].pa, color);
        retry_q[i].slice = line_slice(retry_q[i].msg.line);
      end
    // Requests already sent are answered by the new home, or retried by the old
    // one and then sent again under the new name. Operations not yet issued
    // (ops) carry a PA and take their name from the TLB at issue.
    foreach (miss[t])
      if (miss[t].op != REQ_TT_LOOKUP && line_page(miss[t].msg.line) == page) begin
        miss[t].msg.line = pa_to_line(miss[t].pa, color);
        miss[t].slice = line_slice(miss[t].msg.line);
      end
    if (tlb.exists(pa_page_key)) tlb[pa_page_key] = color;
    if (tlb_pending.exists(pa_page_key)) tlb_rename[pa_page_key] = color;
  endfunction

  // A TtLookup sent whatever the TLB holds or awaits, so that a test can offer
  // one in every cycle. Returns its txn, or -1 when every txn is open.
  function int tt_probe(tsp_pa_line_t pa);
    return request(REQ_TT_LOOKUP, pa, 1'b0, 0);
  endfunction

  // a TLB entry dropped, as on a TLB eviction
  function void drop_tlb(tsp_pa_line_t pa);
    tlb.delete(pa_page(pa));
  endfunction

  function bit holds_name(tsp_pa_line_t pa, output tsp_line_t name);
    if (!lines.exists(pa_key(pa))) return 1'b0;
    name = lines[pa_key(pa)].name;
    return 1'b1;
  endfunction

  // Fills the TLB without a TtLookup, for tests that measure warm traffic.
  function void prefill_tlb(tsp_pa_line_t pa, tsp_color_t color);
    tlb[pa_page(pa)] = color;
  endfunction
endclass
