// ============================================================================
// tb_slice_env.svh : core, memory, TT and I/O models of the slice harness
// ============================================================================

  // ==========================================================================
  // Results
  // ==========================================================================

  int     n_pass;
  int     n_fail;
  bit     trace;
  int     watchdog_limit;
  bit     quiet;

  function automatic void fail(string msg);
    n_fail++;
    if (n_fail <= 40) $display("FAIL [cycle %0d] %s", cyc, msg);
  endfunction

  function automatic void check(bit cond, string msg);
    if (cond) n_pass++;
    else fail(msg);
  endfunction

  function automatic void note(string msg);
    if (!quiet) $display("[cycle %0d] %s", cyc, msg);
  endfunction

  // ==========================================================================
  // Reference model (one slice of the shared model)
  // ==========================================================================

  tb_slice_pkg::tsp_ref_model model;
  bit                         use_model;
  int                         model_checks;

  typedef struct {
    tsp_line_t line;
    bit        victim;
    int        pending;
    longint    alloc_id;
  } snoop_info_t;

  snoop_info_t snoop_info[tsp_snp_tag_t];

  function automatic void model_sync();
    foreach (part_mask[p]) model.part_mask[p] = part_mask[p];
    tb_slice_pkg::tsp_log::cycle = cyc;
  endfunction

  function automatic void model_response(tsp_req_op_e op, int core, tsp_dn_msg_t msg,
                                         tb_slice_pkg::tsp_expect_t e);
    string what;
    bit    ok;
    what = $sformatf("core %0d %s: response %s %s", core, op.name(), msg.op.name(),
                     msg.op == DN_DATA ? msg.grant.name() : "");
    case (e.kind)
      tb_slice_pkg::EXP_DATA_E: ok = msg.op == DN_DATA && msg.grant == GRANT_E;
      tb_slice_pkg::EXP_DATA_S: ok = msg.op == DN_DATA && msg.grant == GRANT_S;
      tb_slice_pkg::EXP_ACK:    ok = msg.op == DN_ACK;
      tb_slice_pkg::EXP_ERROR:  ok = msg.op == DN_ERROR;
      default:                  ok = 1'b1;
    endcase
    model_checks++;
    check(ok, $sformatf("%s, model expects %s", what, e.kind.name()));
  endfunction


  int  dn_bp_pct;          // chance that DN ready is low
  int  req_gap_pct;        // chance that REQ valid idles with work queued
  int  mem_rd_bp_pct;
  int  mem_wr_bp_pct;
  int  mem_lat_min;
  int  mem_lat_max;
  int  tt_bp_pct;
  int  fault_bp_pct;
  int  io_rsp_bp_pct;
  int  srsp_delay_max;
  bit  chk_mem_wr_data;    // memory writes carry the newest data of the line
  bit  mig_retry_ok;       // a page move may retry WriteBack and Evict
  int  mig_rsp_bp_pct;

  // ==========================================================================
  // Names
  // ==========================================================================

  localparam int unsigned CoreLineW = CORE_W + LINE_NAME_W;
  localparam int unsigned TxnKeyW   = CORE_W + TXN_ID_W;

  typedef logic [CoreLineW-1:0] core_line_t;
  typedef logic [TxnKeyW-1:0]   txn_key_t;

  // Unmoved page: shadow equals the color. The set takes the low set bits of
  // the local color and the line within the page; tag_index fills PA[47:20].
  function automatic tsp_line_t make_line(tsp_set_t set, int unsigned tag_index);
    logic [LOCAL_COLOR_W-1:0]  local_color;
    logic [PAGE_TAG_W-1:0]     page_tag;
    tsp_color_t                color;
    local_color = '0;
    local_color[SET_COLOR_W-1:0] = set[SET_W-1:LINE_IN_PAGE_W];
    // layout slice: the color bits above the set go into the tag
    if (SET_COLOR_W < LOCAL_COLOR_W) begin
      local_color = local_color | LOCAL_COLOR_W'((tag_index & 3) << SET_COLOR_W);
    end
    page_tag = PAGE_TAG_W'(tag_index + 1);
    color    = {slice_id, local_color};
    return {color, page_tag, color, set[LINE_IN_PAGE_W-1:0]};
  endfunction

  function automatic tsp_pa_line_t pa_of(tsp_line_t line);
    return line_to_pa(line);
  endfunction

  function automatic core_line_t cl_key(int core, tsp_line_t line);
    return {tsp_core_id_t'(core), line};
  endfunction

  function automatic txn_key_t txn_key(int core, tsp_txn_id_t txn);
    return {tsp_core_id_t'(core), txn};
  endfunction

  // ==========================================================================
  // Memory model
  // ==========================================================================

  tsp_line_data_t mem_data   [tsp_pa_line_t];
  tsp_poison_t    mem_poison [tsp_pa_line_t];
  bit             rd_err_once[tsp_pa_line_t];
  bit             wr_err_once[tsp_pa_line_t];
  int             wr_pending [tsp_pa_line_t];
  bit             rd_id_busy [NUM_MSHR];
  bit             wr_id_busy [NUM_WBB];

  typedef struct {
    longint       due;
    tsp_mshr_id_t id;
    tsp_line_t    line;
    bit           err;
  } mem_rd_pend_t;

  typedef struct {
    longint      due;
    tsp_wbb_id_t id;
    tsp_line_t   line;
    bit          err;
  } mem_wr_pend_t;

  typedef struct {
    longint         cyc;
    tsp_line_t      line;
    tsp_line_data_t data;
    tsp_poison_t    poison;
  } mem_wr_log_t;

  mem_rd_pend_t mem_rd_q[$];
  mem_wr_pend_t mem_wr_q[$];
  tsp_line_t    mem_rd_log[$];
  mem_wr_log_t  mem_wr_log[$];
  int           rd_outstanding;
  int           wr_outstanding;
  int           rd_outstanding_max;
  int           wr_outstanding_max;
  longint       rd_outstanding_sum;
  longint       wr_outstanding_sum;

  function automatic tsp_line_data_t mem_default(tsp_pa_line_t pa);
    tsp_line_data_t data;
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      data[w*WORD_BITS+:WORD_BITS] = {pa, 3'(w), 19'h5a5a5};
    end
    return data;
  endfunction

  function automatic tsp_line_data_t mem_read(tsp_pa_line_t pa);
    if (mem_data.exists(pa)) return mem_data[pa];
    return mem_default(pa);
  endfunction

  function automatic tsp_poison_t mem_read_poison(tsp_pa_line_t pa);
    if (mem_poison.exists(pa)) return mem_poison[pa];
    return '0;
  endfunction

  function automatic int mem_latency();
    return $urandom_range(mem_lat_max, mem_lat_min);
  endfunction

  // ==========================================================================
  // Data checker: newest value of every line in coherence order
  // ==========================================================================

  tsp_line_data_t latest_data  [tsp_line_t];
  tsp_poison_t    latest_poison[tsp_line_t];
  longint         store_count;

  function automatic void latest_touch(tsp_line_t line);
    if (!latest_data.exists(line)) begin
      latest_data[line]   = mem_read(pa_of(line));
      latest_poison[line] = mem_read_poison(pa_of(line));
    end
  endfunction

  // words with poison carry no defined data
  function automatic bit data_match(tsp_line_data_t a, tsp_line_data_t b, tsp_poison_t poison);
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      if (!poison[w] && a[w*WORD_BITS+:WORD_BITS] !== b[w*WORD_BITS+:WORD_BITS]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void check_line_data(string what, tsp_line_t line, tsp_line_data_t data,
                                          tsp_poison_t poison);
    latest_touch(line);
    check(poison === latest_poison[line],
          $sformatf("%s line %h: poison %b, expected %b", what, line, poison, latest_poison[line]));
    check(data_match(data, latest_data[line], poison | latest_poison[line]),
          $sformatf("%s line %h: data %h, expected %h", what, line, data[127:0],
                    latest_data[line][127:0]));
  endfunction

  // ==========================================================================
  // Core agents: L1 state, writeback buffer, transactions
  // ==========================================================================

  typedef enum logic [1:0] {
    L1_I = 2'd0,
    L1_S = 2'd1,
    L1_E = 2'd2,
    L1_M = 2'd3
  } l1_state_e;

  typedef struct {
    tsp_req_op_e    op;
    tsp_line_t      line;
    tsp_part_t      part;
    bit             store_on_grant;
    bit             auto_free;
    bit             done;
    int             retries;
    tsp_dn_msg_t    rsp;
    longint         sent_cyc;
    longint         accept_cyc;
    longint         dn_cyc;
    tsp_req_msg_t   msg;
  } txn_t;

  typedef struct {
    longint      cyc;
    tsp_dn_op_e  op;
    tsp_core_vec_t target;
    tsp_line_t   line;
  } snoop_log_t;

  l1_state_e      l1_state   [core_line_t];
  tsp_line_data_t l1_data    [core_line_t];
  tsp_poison_t    l1_poison  [core_line_t];
  tsp_line_data_t wb_data    [core_line_t];
  tsp_poison_t    wb_poison  [core_line_t];
  bit             evict_fly  [core_line_t];
  int             pend_cnt   [core_line_t];
  txn_t           txns       [txn_key_t];
  tb_slice_pkg::tsp_expect_t model_exp [txn_key_t];
  tsp_txn_id_t    next_txn   [NUM_CORES];
  tsp_part_t      core_part  [NUM_CORES];
  bit             snp_hold   [NUM_CORES];
  tsp_req_msg_t   req_fifo   [$];
  snoop_log_t     snoop_log  [$];
  int             outstanding;
  int             core_out   [NUM_CORES];
  int             retry_count;
  int             error_count;
  longint         last_progress;
  longint         dn_first_cyc;

  typedef struct {
    longint        due;
    tsp_srsp_msg_t msg;
  } srsp_entry_t;

  srsp_entry_t srsp_q[NUM_CORES][$];

  function automatic l1_state_e l1_get(int core, tsp_line_t line);
    core_line_t key = cl_key(core, line);
    if (l1_state.exists(key)) return l1_state[key];
    return L1_I;
  endfunction

  function automatic void l1_set(int core, tsp_line_t line, l1_state_e state);
    core_line_t key = cl_key(core, line);
    if (state == L1_I) begin
      if (l1_state.exists(key)) l1_state.delete(key);
    end else begin
      l1_state[key] = state;
    end
  endfunction

  function automatic bit core_pending(int core, tsp_line_t line);
    core_line_t key = cl_key(core, line);
    return pend_cnt.exists(key) && pend_cnt[key] > 0;
  endfunction

  // single writer: an E or M copy excludes every other copy
  function automatic void check_swmr(tsp_line_t line, string what);
    int writers;
    int holders;
    writers = 0;
    holders = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      l1_state_e state = l1_get(c, line);
      if (state != L1_I) holders++;
      if (state == L1_E || state == L1_M) writers++;
    end
    check(writers == 0 || holders == 1,
          $sformatf("%s: line %h has %0d writers among %0d holders", what, line, writers, holders));
  endfunction

  function automatic tsp_line_data_t store_value(int core, int word);
    store_count++;
    return tsp_line_data_t'({16'h57ae, 4'(core), 4'(word), 40'(store_count)}) << (word * WORD_BITS);
  endfunction

  // store to one whole word of an E or M line
  function automatic void core_store(int core, tsp_line_t line, int word = -1);
    core_line_t     key = cl_key(core, line);
    tsp_line_data_t value;
    tsp_line_data_t mask;
    l1_state_e      state = l1_get(core, line);
    if (state != L1_E && state != L1_M) begin
      fail($sformatf("testbench: store by core %0d to line %h in state %s", core, line, state.name()));
      return;
    end
    if (word < 0) word = $urandom_range(WORDS_PER_LINE - 1);
    value = store_value(core, word);
    mask  = {WORD_BITS{1'b1}};
    mask  = mask << (word * WORD_BITS);
    l1_data[key]   = (l1_data[key] & ~mask) | value;
    l1_poison[key][word] = 1'b0;
    l1_state[key]  = L1_M;
    latest_touch(line);
    latest_data[line]   = l1_data[key];
    latest_poison[line] = l1_poison[key];
  endfunction

  // local load of a held line
  function automatic void core_load(int core, tsp_line_t line);
    core_line_t key = cl_key(core, line);
    if (l1_get(core, line) == L1_I) return;
    check_line_data($sformatf("core %0d load", core), line, l1_data[key], l1_poison[key]);
  endfunction

  function automatic void core_drop_shared(int core, tsp_line_t line);
    if (l1_get(core, line) == L1_S) l1_set(core, line, L1_I);
  endfunction

  // Build, record and queue one request. WriteBack and Evict take the line
  // out of the L1 at once, as a core moves it into its writeback buffer.
  function automatic tsp_txn_id_t send_req(int core, tsp_req_op_e op, tsp_line_t line,
                                           bit store_on_grant = 1'b0, int part = -1);
    core_line_t   key = cl_key(core, line);
    tsp_req_msg_t msg;
    txn_t         txn;
    tsp_txn_id_t  id;

    if (op != REQ_TT_LOOKUP && core_pending(core, line)) begin
      fail($sformatf("testbench: core %0d sends a second request for line %h", core, line));
    end
    id = next_txn[core];
    for (int n = 0; txns.exists(txn_key(core, id)); n++) begin
      if (n > 256) begin
        fail($sformatf("testbench: core %0d has no free transaction ID", core));
        break;
      end
      id++;
    end
    next_txn[core] = id + 1;

    msg         = '0;
    msg.op      = op;
    msg.src     = tsp_core_id_t'(core);
    msg.txn_id  = id;
    msg.part    = (part < 0) ? core_part[core] : tsp_part_t'(part);
    msg.line    = line;
    if (op == REQ_WRITEBACK) begin
      msg.data      = l1_data[key];
      msg.poison    = l1_poison[key];
      wb_data[key]  = l1_data[key];
      wb_poison[key] = l1_poison[key];
      l1_set(core, line, L1_I);
    end
    if (op == REQ_EVICT) begin
      evict_fly[key] = 1'b1;
      l1_set(core, line, L1_I);
    end

    txn.done           = 1'b0;
    txn.auto_free      = 1'b0;
    txn.retries        = 0;
    txn.rsp            = '0;
    txn.op             = op;
    txn.line           = line;
    txn.part           = msg.part;
    txn.store_on_grant = store_on_grant;
    txn.sent_cyc       = cyc;
    txn.accept_cyc     = -1;
    txn.dn_cyc         = -1;
    txn.msg            = msg;
    txns[txn_key(core, id)] = txn;
    if (op != REQ_TT_LOOKUP) begin
      if (pend_cnt.exists(key)) pend_cnt[key]++;
      else pend_cnt[key] = 1;
    end
    outstanding++;
    core_out[core]++;
    req_fifo.push_back(msg);
    return id;
  endfunction

  // request whose response nobody waits for
  function automatic void send_free(int core, tsp_req_op_e op, tsp_line_t line,
                                    bit store_on_grant = 1'b0);
    tsp_txn_id_t id = send_req(core, op, line, store_on_grant);
    txns[txn_key(core, id)].auto_free = 1'b1;
  endfunction

  task automatic wait_rsp(int core, tsp_txn_id_t id, output tsp_dn_msg_t rsp);
    txn_key_t key = txn_key(core, id);
    while (txns.exists(key) && !txns[key].done) @(posedge clk);
    if (!txns.exists(key)) begin
      rsp = '0;
      return;
    end
    rsp = txns[key].rsp;
    txns.delete(key);
  endtask

  task automatic do_req(int core, tsp_req_op_e op, tsp_line_t line, output tsp_dn_msg_t rsp,
                        input bit store_on_grant = 1'b0, input int part = -1);
    tsp_txn_id_t id;
    id = send_req(core, op, line, store_on_grant, part);
    wait_rsp(core, id, rsp);
  endtask

  task automatic wait_idle(int limit = 200000);
    longint start = cyc;
    while (outstanding != 0 || req_fifo.size() != 0) begin
      @(posedge clk);
      if (cyc - start > limit) begin
        fail($sformatf("%0d requests still outstanding after %0d cycles", outstanding, limit));
        return;
      end
    end
  endtask

  // ==========================================================================
  // REQ channel
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req_msg   <= '0;
    end else begin
      if (req_valid && req_ready) begin
        automatic txn_key_t key = txn_key(req_msg.src, req_msg.txn_id);
        if (txns.exists(key) && txns[key].accept_cyc < 0) txns[key].accept_cyc = cyc;
        if (use_model && txns.exists(key)) begin
          model_sync();
          model_exp[key] = model.lookup(slice_id, req_msg, cyc);
        end
        if (trace) $display("[%0d] REQ core %0d txn %0d %s line %h set %h%s", cyc, req_msg.src,
                            req_msg.txn_id, req_msg.op.name(), req_msg.line, line_set(req_msg.line),
                            use_model && txns.exists(key) ?
                            $sformatf(" model %s hit %0b", model_exp[key].kind.name(), model_exp[key].hit) : "");
        last_progress = cyc;
        if (req_fifo.size() != 0) void'(req_fifo.pop_front());
      end
      if (!req_valid || req_ready) begin
        if (req_fifo.size() != 0 && $urandom_range(99) >= req_gap_pct) begin
          req_valid <= 1'b1;
          req_msg   <= req_fifo[0];
        end else begin
          req_valid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // DN channel: responses and snoops
  // ==========================================================================

  function automatic void on_snoop(tsp_dn_msg_t msg);
    int     owners;
    longint sent_by = -1;
    if (msg.op == DN_SNP_RENAME) begin
      mig_on_rename(msg);
      return;
    end
    check(msg.target != '0, $sformatf("snoop %s with no target", msg.op.name()));
    check(line_slice(msg.line) == slice_id,
          $sformatf("snoop for line %h of another slice", msg.line));
    snoop_log.push_back('{cyc, msg.op, msg.target, msg.line});
    if (use_model) begin
      bit     victim;
      string  why;
      longint alloc_id;
      bit     found;
      model_sync();
      model_checks++;
      check(model.match_snoop(slice_id, msg, victim, why, alloc_id, found),
            $sformatf("%s line %h targets %h: %s", msg.op.name(), msg.line, msg.target, why));
      snoop_info[msg.snp_tag] = '{msg.line, victim, $countones(msg.target), alloc_id};
      if (found) sent_by = model.matched_cycle;
    end
    order_on_snoop(msg, sent_by);
    if (msg.op == DN_SNP_SHR) begin
      check($onehot(msg.target), $sformatf("SnpShr with targets %h", msg.target));
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      core_line_t    key;
      l1_state_e     state;
      tsp_srsp_msg_t rsp;
      if (!msg.target[c]) continue;
      key   = cl_key(c, msg.line);
      state = l1_get(c, msg.line);
      rsp          = '0;
      rsp.src      = tsp_core_id_t'(c);
      rsp.snp_tag  = msg.snp_tag;
      if (msg.op == DN_SNP_SHR) begin
        check(state == L1_E || state == L1_M || wb_data.exists(key) || evict_fly.exists(key),
              $sformatf("SnpShr to core %0d for line %h, which it holds in %s", c, msg.line,
                        state.name()));
      end
      if (wb_data.exists(key)) begin
        rsp.has_data = 1'b1;
        rsp.data     = wb_data[key];
        rsp.poison   = wb_poison[key];
      end else if (state == L1_M) begin
        rsp.has_data = 1'b1;
        rsp.data     = l1_data[key];
        rsp.poison   = l1_poison[key];
      end
      if (msg.op == DN_SNP_INV) l1_set(c, msg.line, L1_I);
      else if (state != L1_I) l1_set(c, msg.line, L1_S);
      srsp_q[c].push_back('{cyc + $urandom_range(srsp_delay_max, 1), rsp});
    end
  endfunction

  function automatic void resend(int core, txn_key_t key);
    tsp_req_msg_t msg = txns[key].msg;
    core_line_t   lkey = cl_key(core, msg.line);
    txns[key].retries++;
    retry_count++;
    if (msg.op == REQ_UPGRADE && l1_get(core, msg.line) != L1_S) msg.op = REQ_RD_UNIQUE;
    if (msg.op == REQ_WRITEBACK) msg.data = wb_data[lkey];
    txns[key].msg = msg;
    txns[key].op  = msg.op;
    txns[key].accept_cyc = -1;
    req_fifo.push_back(msg);
  endfunction

  function automatic void finish_txn(int core, txn_key_t key, tsp_dn_msg_t msg);
    core_line_t lkey = cl_key(core, txns[key].line);
    txns[key].done   = 1'b1;
    txns[key].rsp    = msg;
    txns[key].dn_cyc = dn_first_cyc;
    if (txns[key].op != REQ_TT_LOOKUP) begin
      pend_cnt[lkey]--;
      if (pend_cnt[lkey] == 0) pend_cnt.delete(lkey);
    end
    outstanding--;
    core_out[core]--;
    if (txns[key].auto_free) txns.delete(key);
  endfunction

  function automatic void on_response(tsp_dn_msg_t msg);
    int          core;
    txn_key_t    key;
    core_line_t  lkey;
    tsp_line_t   line;
    tsp_req_op_e op;

    order_on_response(msg);
    if (!$onehot(msg.target)) begin
      fail($sformatf("response %s with targets %h", msg.op.name(), msg.target));
      return;
    end
    core = $clog2(msg.target);
    key  = txn_key(core, msg.txn_id);
    if (!txns.exists(key) || txns[key].done) begin
      fail($sformatf("response %s to core %0d for unknown transaction %0d", msg.op.name(), core,
                     msg.txn_id));
      return;
    end
    op   = txns[key].op;
    line = txns[key].line;
    lkey = cl_key(core, line);

    if (use_model && msg.op != DN_RETRY && model_exp.exists(key)) begin
      model_response(op, core, msg, model_exp[key]);
      model_exp.delete(key);
    end

    if (msg.op == DN_RETRY) begin
      check(mig_retry_ok || (op != REQ_WRITEBACK && op != REQ_EVICT),
            $sformatf("Retry to %s of core %0d", op.name(), core));
      resend(core, key);
      return;
    end
    if (msg.op == DN_ERROR) begin
      error_count++;
      check(op inside {REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_UPGRADE},
            $sformatf("Error response to %s of core %0d", op.name(), core));
      finish_txn(core, key, msg);
      return;
    end

    case (op)
      REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_UPGRADE: begin
        if (msg.op == DN_DATA) begin
          check(op == REQ_RD_SHARED ? (msg.grant inside {GRANT_S, GRANT_E}) : msg.grant == GRANT_E,
                $sformatf("%s of core %0d granted %s", op.name(), core, msg.grant.name()));
          check_line_data($sformatf("Data to core %0d (%s)", core, op.name()), line, msg.data,
                          msg.poison);
          l1_data[lkey]   = msg.data;
          l1_poison[lkey] = msg.poison;
          l1_set(core, line, msg.grant == GRANT_S ? L1_S : L1_E);
          check_swmr(line, $sformatf("grant %s to core %0d", msg.grant.name(), core));
          if (txns[key].store_on_grant && msg.grant == GRANT_E) core_store(core, line);
        end else if (msg.op == DN_ACK && op == REQ_UPGRADE) begin
          check(l1_get(core, line) == L1_S,
                $sformatf("Upgrade Ack to core %0d whose copy of %h was invalidated", core, line));
          if (l1_get(core, line) == L1_S) l1_set(core, line, L1_E);
          check_swmr(line, $sformatf("Upgrade Ack to core %0d", core));
          if (txns[key].store_on_grant && l1_get(core, line) == L1_E) core_store(core, line);
        end else begin
          fail($sformatf("%s to %s of core %0d", msg.op.name(), op.name(), core));
        end
      end
      REQ_WRITEBACK: begin
        check(msg.op == DN_ACK, $sformatf("%s to WriteBack of core %0d", msg.op.name(), core));
        if (wb_data.exists(lkey)) begin
          wb_data.delete(lkey);
          wb_poison.delete(lkey);
        end
      end
      REQ_EVICT: begin
        check(msg.op == DN_ACK, $sformatf("%s to Evict of core %0d", msg.op.name(), core));
        if (evict_fly.exists(lkey)) evict_fly.delete(lkey);
      end
      REQ_TT_LOOKUP: begin
        check(msg.op == DN_TT_RESP, $sformatf("%s to TtLookup of core %0d", msg.op.name(), core));
        check(msg.color == line[COLOR_LSB-LINE_OFFSET_W+:COLOR_W],
              $sformatf("TtResp color %h for PA line %h", msg.color, line));
      end
      default: fail($sformatf("response to unexpected op %s", op.name()));
    endcase
    finish_txn(core, key, msg);
  endfunction

  logic        dn_was_stalled;
  tsp_dn_msg_t dn_waiting;
  longint      dn_transfers;
  int          dn_hold_errors;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dn_ready       <= 1'b0;
      dn_was_stalled <= 1'b0;
      dn_waiting     <= '0;
    end else begin
      // a waiting message is neither withdrawn nor changed
      if (dn_was_stalled && (!dn_valid || dn_msg !== dn_waiting)) begin
        dn_hold_errors++;
        fail($sformatf("DN %s target %h txn %0d tag %0d line %h waited for ready and became %s%s target %h txn %0d tag %0d line %h",
                       dn_waiting.op.name(), dn_waiting.target, dn_waiting.txn_id, dn_waiting.snp_tag,
                       dn_waiting.line, dn_valid ? "" : "withdrawn, ", dn_msg.op.name(), dn_msg.target,
                       dn_msg.txn_id, dn_msg.snp_tag, dn_msg.line));
      end
      if (dn_valid && !dn_was_stalled) dn_first_cyc = cyc;
      if (dn_valid && dn_ready) begin
        last_progress = cyc;
        dn_transfers++;
        if (trace) $display("[%0d] DN %s target %h txn %0d grant %s line %h", cyc, dn_msg.op.name(),
                            dn_msg.target, dn_msg.txn_id, dn_msg.grant.name(), dn_msg.line);
        if (dn_is_snoop(dn_msg.op)) on_snoop(dn_msg);
        else on_response(dn_msg);
      end
      dn_was_stalled <= dn_valid && !dn_ready;
      dn_waiting     <= dn_msg;
      dn_ready <= init_done && ($urandom_range(99) >= dn_bp_pct);
    end
  end

  // ==========================================================================
  // SRSP channel, one ordered queue per core
  // ==========================================================================

  int srsp_rr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srsp_valid <= 1'b0;
      srsp_msg   <= '0;
    end else begin
      int pick;
      if (srsp_valid) check(srsp_ready, "SRSP not accepted after initialization");
      if (srsp_valid && srsp_ready) begin
        last_progress = cyc;
        if (use_model && snoop_info.exists(srsp_msg.snp_tag)) begin
          if (srsp_msg.has_data) begin
            model.snoop_data(slice_id, snoop_info[srsp_msg.snp_tag].line,
                             snoop_info[srsp_msg.snp_tag].victim, snoop_info[srsp_msg.snp_tag].alloc_id);
          end
          // the last answer to a back-invalidation retires the model's victim record
          snoop_info[srsp_msg.snp_tag].pending--;
          if (snoop_info[srsp_msg.snp_tag].pending == 0) begin
            if (snoop_info[srsp_msg.snp_tag].victim) begin
              model.victim_snoop_done(snoop_info[srsp_msg.snp_tag].line);
            end
            snoop_info.delete(srsp_msg.snp_tag);
          end
        end
        if (srsp_q[srsp_msg.src].size() != 0) void'(srsp_q[srsp_msg.src].pop_front());
      end
      if (!srsp_valid || srsp_ready) begin
        pick = -1;
        for (int i = 0; i < NUM_CORES; i++) begin
          automatic int c = (srsp_rr + i) % NUM_CORES;
          if (pick < 0 && !snp_hold[c] && srsp_q[c].size() != 0 && srsp_q[c][0].due <= cyc)
            pick = c;
        end
        if (pick >= 0) begin
          srsp_valid <= 1'b1;
          srsp_msg   <= srsp_q[pick][0].msg;
          srsp_rr    <= (pick + 1) % NUM_CORES;
        end else begin
          srsp_valid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Memory responder
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_rd_ready     <= 1'b0;
      mem_wr_ready     <= 1'b0;
      mem_rd_rsp_valid <= 1'b0;
      mem_rd_rsp       <= '0;
      mem_wr_rsp_valid <= 1'b0;
      mem_wr_rsp       <= '0;
    end else begin
      int           best;
      tsp_pa_line_t pa;

      // read requests
      if (mem_rd_valid && mem_rd_ready) begin
        last_progress = cyc;
        pa = pa_of(mem_rd.line);
        check(!rd_id_busy[mem_rd.id], $sformatf("memory read reuses busy id %0d", mem_rd.id));
        check(!wr_pending.exists(pa),
              $sformatf("memory read of line %h while its write is in flight", mem_rd.line));
        check(line_slice(mem_rd.line) == slice_id,
              $sformatf("memory read of line %h of another slice", mem_rd.line));
        rd_id_busy[mem_rd.id] = 1'b1;
        mem_rd_log.push_back(mem_rd.line);
        if (trace) $display("[%0d] MEM RD line %h%s", cyc, mem_rd.line,
                            rd_err_once.exists(pa) ? " (error)" : "");
        if (use_model) begin
          model_checks++;
          check(model.mem_read(pa), $sformatf("memory read of line %h not expected by the model",
                                              mem_rd.line));
        end
        mem_rd_q.push_back('{cyc + mem_latency(), mem_rd.id, mem_rd.line,
                             rd_err_once.exists(pa)});
        if (rd_err_once.exists(pa)) rd_err_once.delete(pa);
        rd_outstanding++;
        if (rd_outstanding > rd_outstanding_max) rd_outstanding_max = rd_outstanding;
      end

      // write requests take effect at acceptance
      if (mem_wr_valid && mem_wr_ready) begin
        last_progress = cyc;
        pa = pa_of(mem_wr.line);
        check(!wr_id_busy[mem_wr.id], $sformatf("memory write reuses busy id %0d", mem_wr.id));
        if (chk_mem_wr_data) check_line_data("memory write", mem_wr.line, mem_wr.data, mem_wr.poison);
        wr_id_busy[mem_wr.id] = 1'b1;
        if (trace) $display("[%0d] MEM WR line %h", cyc, mem_wr.line);
        if (use_model) begin
          model_checks++;
          check(model.mem_write(pa), $sformatf("memory write of line %h not expected by the model",
                                               mem_wr.line));
        end
        mem_wr_log.push_back('{cyc, mem_wr.line, mem_wr.data, mem_wr.poison});
        if (wr_pending.exists(pa)) wr_pending[pa]++;
        else wr_pending[pa] = 1;
        if (!wr_err_once.exists(pa)) begin
          mem_data[pa]   = mem_wr.data;
          mem_poison[pa] = mem_wr.poison;
        end
        mem_wr_q.push_back('{cyc + mem_latency(), mem_wr.id, mem_wr.line, wr_err_once.exists(pa)});
        if (wr_err_once.exists(pa)) wr_err_once.delete(pa);
        wr_outstanding++;
        if (wr_outstanding > wr_outstanding_max) wr_outstanding_max = wr_outstanding;
      end
      rd_outstanding_sum += rd_outstanding;
      wr_outstanding_sum += wr_outstanding;

      // read responses, earliest due first
      best = -1;
      foreach (mem_rd_q[i]) begin
        if (mem_rd_q[i].due <= cyc && (best < 0 || mem_rd_q[i].due < mem_rd_q[best].due)) best = i;
      end
      if (best >= 0) begin
        pa = pa_of(mem_rd_q[best].line);
        mem_rd_rsp_valid  <= 1'b1;
        mem_rd_rsp.id     <= mem_rd_q[best].id;
        mem_rd_rsp.err    <= mem_rd_q[best].err;
        mem_rd_rsp.data   <= mem_rd_q[best].err ? '0 : mem_read(pa);
        mem_rd_rsp.poison <= mem_rd_q[best].err ? '0 : mem_read_poison(pa);
        rd_id_busy[mem_rd_q[best].id] = 1'b0;
        mem_rd_q.delete(best);
        rd_outstanding--;
      end else begin
        mem_rd_rsp_valid <= 1'b0;
        mem_rd_rsp       <= '0;
      end

      // write responses
      best = -1;
      foreach (mem_wr_q[i]) begin
        if (mem_wr_q[i].due <= cyc && (best < 0 || mem_wr_q[i].due < mem_wr_q[best].due)) best = i;
      end
      if (best >= 0) begin
        pa = pa_of(mem_wr_q[best].line);
        mem_wr_rsp_valid <= 1'b1;
        mem_wr_rsp.id    <= mem_wr_q[best].id;
        mem_wr_rsp.err   <= mem_wr_q[best].err;
        wr_id_busy[mem_wr_q[best].id] = 1'b0;
        wr_pending[pa]--;
        if (wr_pending[pa] == 0) wr_pending.delete(pa);
        mem_wr_q.delete(best);
        wr_outstanding--;
      end else begin
        mem_wr_rsp_valid <= 1'b0;
        mem_wr_rsp       <= '0;
      end

      mem_rd_ready <= init_done && ($urandom_range(99) >= mem_rd_bp_pct);
      mem_wr_ready <= init_done && ($urandom_range(99) >= mem_wr_bp_pct);
    end
  end

  // ==========================================================================
  // Translation table responder (no page has moved)
  // ==========================================================================

  typedef struct {
    longint         due;
    tsp_tt_answer_t answer;
  } tt_entry_t;

  tt_entry_t tt_q[$];
  bit        tt_hold;    // answers wait in the table while set

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tt_lookup_ready <= 1'b0;
      tt_answer_valid <= 1'b0;
      tt_answer       <= '0;
    end else begin
      tsp_tt_answer_t answer;
      if (tt_lookup_valid && tt_lookup_ready) begin
        answer        = '0;
        answer.core   = tt_lookup.core;
        answer.txn_id = tt_lookup.txn_id;
        answer.color  = tt_lookup.page[0+:COLOR_W];
        tt_q.push_back('{cyc + $urandom_range(8, 2), answer});
      end
      if (tt_answer_valid && tt_answer_ready) void'(tt_q.pop_front());
      if (!tt_answer_valid || tt_answer_ready) begin
        if (tt_q.size() != 0 && tt_q[0].due <= cyc && !tt_hold) begin
          tt_answer_valid <= 1'b1;
          tt_answer       <= tt_q[0].answer;
        end else begin
          tt_answer_valid <= 1'b0;
        end
      end
      tt_lookup_ready <= init_done && ($urandom_range(99) >= tt_bp_pct);
    end
  end

  // ==========================================================================
  // I/O requester
  // ==========================================================================

  typedef struct {
    tsp_io_req_t req;
    bit          done;
    tsp_io_rsp_t rsp;
  } io_txn_t;

  io_txn_t     io_txns[tsp_io_tag_t];
  tsp_io_req_t io_fifo[$];
  tsp_io_tag_t io_next_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_req_valid <= 1'b0;
      io_req       <= '0;
      io_rsp_ready <= 1'b0;
    end else begin
      if (io_req_valid && io_req_ready) begin
        last_progress = cyc;
        void'(io_fifo.pop_front());
      end
      if (!io_req_valid || io_req_ready) begin
        if (io_fifo.size() != 0 && init_done) begin
          io_req_valid <= 1'b1;
          io_req       <= io_fifo[0];
        end else begin
          io_req_valid <= 1'b0;
        end
      end
      if (io_rsp_valid && io_rsp_ready) begin
        last_progress = cyc;
        if (!io_txns.exists(io_rsp.tag) || io_txns[io_rsp.tag].done) begin
          fail($sformatf("I/O response for unknown tag %0d", io_rsp.tag));
        end else begin
          io_txns[io_rsp.tag].done = 1'b1;
          io_txns[io_rsp.tag].rsp  = io_rsp;
        end
      end
      io_rsp_ready <= init_done && ($urandom_range(99) >= io_rsp_bp_pct);
    end
  end

  task automatic do_io(bit write, tsp_line_t line, tsp_byte_mask_t strb, tsp_line_data_t data,
                       tsp_part_t part, output tsp_io_rsp_t rsp);
    tsp_io_req_t req;
    tsp_io_tag_t tag;
    tag = io_next_tag;
    io_next_tag++;
    req       = '0;
    req.write = write;
    req.tag   = tag;
    req.part  = part;
    req.line  = line;
    req.strb  = strb;
    req.data  = data;
    io_txns[tag] = '{req, 1'b0, '0};
    if (use_model) model.io_access(pa_of(line));
    outstanding++;
    io_fifo.push_back(req);
    while (!io_txns[tag].done) @(posedge clk);
    rsp = io_txns[tag].rsp;
    io_txns.delete(tag);
    outstanding--;
  endtask

  // ==========================================================================
  // Fault records
  // ==========================================================================

  typedef struct {
    longint     cyc;
    tsp_fault_t rec;
  } fault_entry_t;

  fault_entry_t fault_q[$];
  int           fault_lost_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_ready <= 1'b0;
    end else begin
      if (fault_valid && fault_ready) fault_q.push_back('{cyc, fault});
      if (fault_lost) fault_lost_count++;
      fault_ready <= ($urandom_range(99) >= fault_bp_pct);
    end
  end

  // Take the oldest record of one kind; core and line are checked when given.
  task automatic expect_fault(tsp_fault_e kind, int core = -1, tsp_line_t line = '0,
                              bit check_line = 1'b0, int part = -1, int wait_cycles = 200,
                              bit from_io = 1'b0);
    int found;
    found = -1;
    for (int t = 0; t < wait_cycles && found < 0; t++) begin
      foreach (fault_q[i]) if (found < 0 && fault_q[i].rec.kind == kind) found = i;
      if (found < 0) @(posedge clk);
    end
    if (found < 0) begin
      fail($sformatf("no %s fault record", kind.name()));
      return;
    end
    begin
      tsp_fault_t rec = fault_q[found].rec;
      fault_q.delete(found);
      // the record of an I/O request may name the I/O port
      if (!from_io) begin
        check(rec.unit == {1'b0, slice_id} && !rec.from_io,
              $sformatf("%s record from unit %0d (io %0b), expected slice %0d", kind.name(), rec.unit,
                        rec.from_io, slice_id));
      end
      if (core >= 0) check(rec.core == tsp_core_id_t'(core),
                           $sformatf("%s record core %0d, expected %0d", kind.name(), rec.core, core));
      if (part >= 0) check(rec.part == tsp_part_t'(part),
                           $sformatf("%s record partition %0d, expected %0d", kind.name(), rec.part, part));
      if (check_line) check(rec.line == line,
                            $sformatf("%s record line %h, expected %h", kind.name(), rec.line, line));
    end
  endtask

  function automatic void check_no_faults(string where);
    check(fault_q.size() == 0 && fault_lost_count == 0,
          $sformatf("%s: %0d unexpected fault records (first kind %s), %0d lost", where,
                    fault_q.size(), fault_q.size() != 0 ? fault_q[0].rec.kind.name() : "-",
                    fault_lost_count));
    fault_q.delete();
    fault_lost_count = 0;
  endfunction

  // ==========================================================================
  // Initialization, reset and watchdog
  // ==========================================================================

  // nothing is accepted or raised before initialization has ended
  always @(posedge clk) begin
    if (rst_n && !init_done) begin
      if (req_ready || srsp_ready || io_req_ready || dn_valid || mem_rd_valid || mem_wr_valid ||
          tt_lookup_valid || io_rsp_valid) begin
        fail($sformatf("port active during initialization: req_ready %b srsp_ready %b io_ready %b dn %b rd %b wr %b tt %b io_rsp %b",
                       req_ready, srsp_ready, io_req_ready, dn_valid, mem_rd_valid, mem_wr_valid,
                       tt_lookup_valid, io_rsp_valid));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      if ($isunknown({req_ready, srsp_ready, dn_valid, mem_rd_valid, mem_wr_valid, io_req_ready,
                      io_rsp_valid, tt_lookup_valid, tt_answer_ready, fault_valid})) begin
        fail("handshake output unknown after initialization");
      end
    end
  end

  longint init_cycles;

  task automatic wait_init();
    longint start = cyc;
    while (!(rst_n && init_done === 1'b1)) begin
      @(posedge clk);
      if (cyc - start > 20000) begin
        fail("initialization did not end within 20000 cycles");
        finish_test();
      end
    end
    init_cycles = cyc - start;
    note($sformatf("initialization ended after %0d cycles", init_cycles));
  endtask

  function automatic void env_reset_state();
    dn_bp_pct       = 0;
    req_gap_pct     = 0;
    mem_rd_bp_pct   = 0;
    mem_wr_bp_pct   = 0;
    mem_lat_min     = 50;
    mem_lat_max     = 66;
    tt_bp_pct       = 0;
    fault_bp_pct    = 0;
    io_rsp_bp_pct   = 0;
    srsp_delay_max  = 4;
    chk_mem_wr_data = 1'b1;
    mig_retry_ok    = 1'b0;
    mig_rsp_bp_pct  = 0;
    tt_hold         = 1'b0;
    use_model       = 1'b1;
    clear_traffic_state();
    part_mask = '1;
    snapshot  = 1'b0;
    for (int c = 0; c < NUM_CORES; c++) core_part[c] = tsp_part_t'(0);
  endfunction

  // drops everything in flight; memory contents stay
  function automatic void clear_traffic_state();
    l1_state.delete();
    l1_data.delete();
    l1_poison.delete();
    wb_data.delete();
    wb_poison.delete();
    evict_fly.delete();
    pend_cnt.delete();
    txns.delete();
    req_fifo.delete();
    snoop_log.delete();
    order_clear();
    for (int c = 0; c < NUM_CORES; c++) begin
      srsp_q[c].delete();
      snp_hold[c] = 1'b0;
      next_txn[c] = '0;
      core_out[c] = 0;
    end
    mem_rd_q.delete();
    mem_wr_q.delete();
    wr_pending.delete();
    for (int i = 0; i < NUM_MSHR; i++) rd_id_busy[i] = 1'b0;
    for (int i = 0; i < NUM_WBB; i++) wr_id_busy[i] = 1'b0;
    rd_outstanding = 0;
    wr_outstanding = 0;
    tt_q.delete();
    io_txns.delete();
    io_fifo.delete();
    io_next_tag = '0;
    fault_q.delete();
    fault_lost_count = 0;
    latest_data.delete();
    latest_poison.delete();
    model_exp.delete();
    snoop_info.delete();
    if (model == null) model = new();
    model.reset();
    outstanding = 0;
    last_progress = cyc;
  endfunction

  task automatic finish_test();
    check_no_faults("end of test");
    if (use_model) begin
      tb_slice_pkg::tsp_log::cycle = cyc;
      model.final_checks();
      foreach (model.exp_mem_wr[k]) begin
        if (model.exp_mem_wr[k] != 0)
          $display("reference model: %0d memory writes still expected for PA line %h",
                   model.exp_mem_wr[k], k);
      end
      n_pass += tb_slice_pkg::tsp_log::passed;
      n_fail += tb_slice_pkg::tsp_log::failed;
      $display("reference model: %0d comparisons at the ports, %0d end checks failed", model_checks,
               tb_slice_pkg::tsp_log::failed);
    end
    order_report();
    if (retry_count != 0) $display("note: %0d Retry responses", retry_count);
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "test %s failed", test_name);
    $finish;
  endtask

  always @(posedge clk) begin
    if (cyc > watchdog_limit) begin
      fail($sformatf("watchdog: %0d cycles, %0d requests outstanding", cyc, outstanding));
      finish_test();
    end
    if (rst_n && outstanding != 0 && cyc - last_progress > 20000) begin
      fail($sformatf("watchdog: no transfer for 20000 cycles, %0d requests outstanding",
                     outstanding));
      finish_test();
    end
  end
