// ============================================================================
// tb_wbb_snoop.sv : writeback buffer and snoop engine unit test
// ============================================================================

module tb_wbb_snoop;

  import tsp_pkg::*;
  import tsp_slice_pkg::*;

  localparam int unsigned TRAFFIC_CYCLES = 20000;
  localparam int unsigned RESET_CYCLE = 7000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk;
  logic rst_n;
  int   passed;
  int   failed;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 30) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic tsp_line_data_t random_data();
    tsp_line_data_t data;
    for (int w = 0; w < LINE_BITS / 32; w++) data[w*32+:32] = $urandom;
    return data;
  endfunction

  function automatic tsp_poison_t random_poison();
    return ($urandom_range(0, 3) == 0) ? tsp_poison_t'($urandom) : '0;
  endfunction

  function automatic int unsigned popcount(tsp_core_vec_t vec);
    int unsigned n;
    n = 0;
    for (int i = 0; i < NUM_CORES; i++) n += vec[i];
    return n;
  endfunction

  // ==========================================================================
  // Devices
  // ==========================================================================

  logic                          alloc_valid;
  tsp_wbb_alloc_t                alloc;
  logic                          free_valid;
  tsp_wbb_id_t                   free_id;
  logic            [ WBB_ID_W:0] free_count;
  logic                          data_valid;
  tsp_wbb_id_t                   data_id;
  tsp_line_data_t                data;
  tsp_poison_t                   poison;
  tsp_line_t                     lookup_line;
  logic                          lookup_hit;
  tsp_wbb_id_t                   lookup_id;
  logic                          lookup_snooped;
  logic                          retire_valid;
  tsp_wbb_id_t                   retire_id;
  logic                          wbb_snp_valid;
  logic                          wbb_snp_ready;
  tsp_snp_req_t                  wbb_snp;
  logic                          wbb_done_valid;
  tsp_snp_done_t                 wbb_done;
  logic                          mem_wr_valid;
  logic                          mem_wr_ready;
  tsp_mem_wr_req_t               mem_wr;
  logic                          mem_wr_rsp_valid;
  tsp_mem_wr_rsp_t               mem_wr_rsp;
  logic                          fault_valid;
  tsp_fault_t                    fault;
  logic            [NUM_WBB-1:0] wbb_busy;

  logic                          init_done;
  logic                          mshr_snp_valid;
  logic                          mshr_snp_ready;
  tsp_snp_req_t                  mshr_snp;
  logic                          mshr_done_valid;
  tsp_snp_done_t                 mshr_done;
  logic                          srsp_valid;
  logic                          srsp_ready;
  tsp_srsp_msg_t                 srsp;
  logic                          snp_valid;
  logic                          snp_ready;
  tsp_dn_msg_t                   snp;
  logic                          snp_busy;

  tsp_wbb u_wbb (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .alloc_valid_i     (alloc_valid),
      .alloc_i           (alloc),
      .free_valid_o      (free_valid),
      .free_id_o         (free_id),
      .free_count_o      (free_count),
      .data_valid_i      (data_valid),
      .data_id_i         (data_id),
      .data_i            (data),
      .poison_i          (poison),
      .lookup_line_i     (lookup_line),
      .lookup_hit_o      (lookup_hit),
      .lookup_id_o       (lookup_id),
      .lookup_snooped_o  (lookup_snooped),
      .retire_valid_o    (retire_valid),
      .retire_id_o       (retire_id),
      .snp_valid_o       (wbb_snp_valid),
      .snp_ready_i       (wbb_snp_ready),
      .snp_o             (wbb_snp),
      .snp_done_valid_i  (wbb_done_valid),
      .snp_done_i        (wbb_done),
      .mem_wr_valid_o    (mem_wr_valid),
      .mem_wr_ready_i    (mem_wr_ready),
      .mem_wr_o          (mem_wr),
      .mem_wr_rsp_valid_i(mem_wr_rsp_valid),
      .mem_wr_rsp_i      (mem_wr_rsp),
      .fault_valid_o     (fault_valid),
      .fault_o           (fault),
      .busy_o            (wbb_busy)
  );

  tsp_snoop_eng u_snoop (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .init_done_i      (init_done),
      .mshr_snp_valid_i (mshr_snp_valid),
      .mshr_snp_ready_o (mshr_snp_ready),
      .mshr_snp_i       (mshr_snp),
      .mshr_done_valid_o(mshr_done_valid),
      .mshr_done_o      (mshr_done),
      .wbb_snp_valid_i  (wbb_snp_valid),
      .wbb_snp_ready_o  (wbb_snp_ready),
      .wbb_snp_i        (wbb_snp),
      .wbb_done_valid_o (wbb_done_valid),
      .wbb_done_o       (wbb_done),
      .srsp_valid_i     (srsp_valid),
      .srsp_ready_o     (srsp_ready),
      .srsp_i           (srsp),
      .snp_valid_o      (snp_valid),
      .snp_ready_i      (snp_ready),
      .snp_o            (snp),
      .busy_o           (snp_busy)
  );

  // ==========================================================================
  // Reference state
  // ==========================================================================

  typedef enum int {
    ENT_FREE,
    ENT_LIVE,       // must hit in the lookup
    ENT_COMPLETING  // write response or last acknowledgement given, retire may follow
  } ent_state_e;

  // one snoop owner: a writeback entry or an MSHR
  typedef struct {
    bit             active;
    tsp_dn_op_e     op;
    tsp_core_vec_t  targets;
    tsp_line_t      line;
    bit             sent;            // DN message seen
    int unsigned    acks_left;
    bit             has_owner_data;
    tsp_core_id_t   data_core;
    tsp_line_data_t l1_data;
    tsp_poison_t    l1_poison;
    int             last_ack_cycle;
  } snoop_t;

  typedef struct {
    ent_state_e     state;
    tsp_line_t      line;
    tsp_part_t      part;
    bit             llc_dirty;
    tsp_line_data_t llc_data;
    tsp_poison_t    llc_poison;
    bit             write_expected;
    bit             write_seen;
    bit             snooped;         // every answer of the back-invalidation is in
    bit             rsp_given;
    bit             err;
    int             last_hit_cycle;
    int             data_cycle;      // cycle at which the E data is due, -1 none
    int             data_given;
  } entry_t;

  typedef struct {
    int             due;
    tsp_core_id_t   core;
    tsp_snp_tag_t   tag;
    bit             has_data;
    tsp_poison_t    poison;
    tsp_line_data_t data;
  } pending_rsp_t;

  typedef struct {
    int          due;
    tsp_wbb_id_t id;
    bit          err;
  } pending_wr_t;

  function automatic snoop_t empty_snoop();
    snoop_t s;
    s.active = 1'b0;
    s.op = DN_SNP_INV;
    s.targets = '0;
    s.line = '0;
    s.sent = 1'b0;
    s.acks_left = 0;
    s.has_owner_data = 1'b0;
    s.data_core = '0;
    s.l1_data = '0;
    s.l1_poison = '0;
    s.last_ack_cycle = -1;
    return s;
  endfunction

  function automatic entry_t empty_entry();
    entry_t e;
    e.state = ENT_FREE;
    e.line = '0;
    e.part = '0;
    e.llc_dirty = 1'b0;
    e.llc_data = '0;
    e.llc_poison = '0;
    e.write_expected = 1'b0;
    e.write_seen = 1'b0;
    e.snooped = 1'b0;
    e.rsp_given = 1'b0;
    e.err = 1'b0;
    e.last_hit_cycle = -10;
    e.data_cycle = -1;
    e.data_given = -1;
    return e;
  endfunction

  entry_t       entries             [ NUM_WBB];
  snoop_t       wbb_snoops          [ NUM_WBB];
  snoop_t       mshr_snoops         [NUM_MSHR];
  pending_rsp_t core_rsps           [       $];
  pending_wr_t  mem_rsps            [       $];
  tsp_fault_t   faults_expected     [       $];
  int           allocs_total;
  int           retires_total;
  int           writes_total;
  int           mshr_total;
  int           mshr_done_total;
  int           full_seen;
  int           precedence_seen;
  int           immediate_seen;
  int           again_seen;
  int           snooped_seen[2];
  bit           took_done;
  tsp_wbb_id_t  took_done_id;
  int           err_seen;
  int           resets_done;
  int           allocs_before_reset;
  int unsigned  line_counter;

  // requests the testbench holds until they are taken
  bit           mshr_pending;
  tsp_snp_req_t mshr_req;
  int           mshr_req_cycle;
  bit           traffic_on;
  // the last cycle's lookup and allocation, for the pipeline's allocation rule
  tsp_line_t    looked_line;
  bit           looked_hit;
  bit           alloc_before;
  tsp_line_t    alloc_line_before;
  int unsigned  mem_stall;

  // ==========================================================================
  // Stimulus choices
  // ==========================================================================

  function automatic tsp_line_t new_line();
    line_counter++;
    return {18'($urandom), line_counter};
  endfunction

  task automatic make_alloc(output tsp_wbb_alloc_t a, output snoop_t s, output bit l1_dirty);
    int unsigned mode;
    a = '0;
    a.line = new_line();
    a.part = tsp_part_t'($urandom);
    mode = $urandom_range(0, 9);
    a.sharers = (mode == 0) ? '0 : tsp_core_vec_t'($urandom) & tsp_core_vec_t'($urandom);
    a.owner_valid = (mode != 0) && ($urandom_range(0, 1) == 1);
    a.owner = tsp_core_id_t'($urandom);
    a.dirty = (mode == 1) ? 1'b0 : ($urandom_range(0, 1) == 1);
    s = empty_snoop();
    s.active = 1'b1;
    s.op = DN_SNP_INV;
    s.targets = a.sharers | (a.owner_valid ? (tsp_core_vec_t'(1) << a.owner) : '0);
    s.line = a.line;
    s.acks_left = popcount(s.targets);
    l1_dirty = a.owner_valid && ($urandom_range(0, 1) == 1);
    s.has_owner_data = l1_dirty;
    s.data_core = a.owner;
    s.l1_data = random_data();
    s.l1_poison = random_poison();
    s.last_ack_cycle = -1;
    if (s.targets == '0) s.active = 1'b0;
  endtask

  // ==========================================================================
  // Cycle loop
  // ==========================================================================

  // Inputs change one time unit after the edge. Transfers are decided just
  // before the next edge and booked one time unit after it.
  bit              took_alloc;
  tsp_wbb_id_t     took_alloc_id;
  tsp_wbb_alloc_t  took_alloc_req;
  snoop_t          took_alloc_snoop;
  bit              took_l1_dirty;
  bit              took_mshr;
  bit              took_snp;
  tsp_dn_msg_t     took_snp_msg;
  bit              took_mem_wr;
  tsp_mem_wr_req_t took_mem_wr_req;

  task automatic book_transfers();
    if (took_done) entries[took_done_id].snooped = 1'b1;
    if (took_alloc) begin
      entry_t e;
      e = empty_entry();
      e.state = ENT_LIVE;
      e.line = took_alloc_req.line;
      e.part = took_alloc_req.part;
      e.llc_dirty = took_alloc_req.dirty;
      e.llc_data = random_data();
      e.llc_poison = random_poison();
      e.write_expected = took_alloc_req.dirty || took_l1_dirty;
      e.snooped = (took_alloc_snoop.targets == '0);
      e.last_hit_cycle = -10;
      // the victim data follows three cycles later in the pipeline; later
      // arrivals check that snoop data keeps precedence
      e.data_cycle = took_alloc_req.dirty ?
          cycle + 2 + $urandom_range(0, 1) * $urandom_range(0, 30) : -1;
      check(entries[took_alloc_id].state == ENT_FREE, $sformatf(
            "alloc took entry %0d which is in use", took_alloc_id));
      entries[took_alloc_id] = e;
      wbb_snoops[took_alloc_id] = took_alloc_snoop;
      if (!took_alloc_snoop.active && !e.write_expected) begin
        entries[took_alloc_id].state = ENT_COMPLETING;
        immediate_seen++;
      end
      allocs_total++;
    end
    if (took_mshr) begin
      snoop_t s;
      s = mshr_snoops[mshr_req.tag.entry];
      s.active = 1'b1;
      mshr_snoops[mshr_req.tag.entry] = s;
      mshr_pending = 1'b0;
      mshr_total++;
    end
    if (took_snp) book_snoop_message(took_snp_msg);
    if (took_mem_wr) book_mem_write(took_mem_wr_req);
  endtask

  task automatic book_snoop_message(tsp_dn_msg_t msg);
    snoop_t s;
    bit     ok;
    ok = 1'b1;
    if (msg.snp_tag.owner == SNP_OWNER_WBB) s = wbb_snoops[msg.snp_tag.entry];
    else if (msg.snp_tag.owner == SNP_OWNER_MSHR) s = mshr_snoops[msg.snp_tag.entry];
    else ok = 1'b0;
    check(ok, "snoop message with an unknown owner");
    if (!ok) return;
    check(
        s.active && !s.sent, $sformatf(
        "snoop message for tag %0d/%0d with no snoop waiting", msg.snp_tag.owner, msg.snp_tag.entry
        ));
    check(msg.op == s.op && msg.target == s.targets && msg.line == s.line, $sformatf(
          "snoop message fields for tag %0d/%0d", msg.snp_tag.owner, msg.snp_tag.entry));
    check(msg.txn_id == '0 && msg.data == '0 && msg.poison == '0, "snoop message carries no data");
    s.sent = 1'b1;
    if (msg.snp_tag.owner == SNP_OWNER_WBB) wbb_snoops[msg.snp_tag.entry] = s;
    else mshr_snoops[msg.snp_tag.entry] = s;
    // every target answers once, the dirty owner with its data
    for (int c = 0; c < NUM_CORES; c++) begin
      if (s.targets[c]) begin
        pending_rsp_t r;
        r.due = cycle + 1 +
            (($urandom_range(0, 3) == 0) ? $urandom_range(0, 40) : $urandom_range(0, 4));
        r.core = tsp_core_id_t'(c);
        r.tag = msg.snp_tag;
        r.has_data = s.has_owner_data && (s.data_core == tsp_core_id_t'(c));
        r.poison = r.has_data ? s.l1_poison : '0;
        r.data = r.has_data ? s.l1_data : '0;
        core_rsps.push_back(r);
      end
    end
  endtask

  task automatic book_mem_write(tsp_mem_wr_req_t req);
    entry_t         e;
    tsp_line_data_t expected_data;
    tsp_poison_t    expected_poison;
    snoop_t         s;
    pending_wr_t    w;
    e = entries[req.id];
    s = wbb_snoops[req.id];
    check(e.state == ENT_LIVE && e.write_expected && !e.write_seen, $sformatf(
          "memory write for entry %0d not expected", req.id));
    check(s.acks_left == 0 || !s.active, $sformatf(
          "memory write for entry %0d before its acks", req.id));
    expected_data   = s.has_owner_data ? s.l1_data : e.llc_data;
    expected_poison = s.has_owner_data ? s.l1_poison : e.llc_poison;
    check(req.line == e.line, $sformatf("memory write line of entry %0d", req.id));
    check(req.data == expected_data, $sformatf(
          "memory write data of entry %0d (snoop data %0b)", req.id, s.has_owner_data));
    check(req.poison == expected_poison, $sformatf("memory write poison of entry %0d", req.id));
    if (s.has_owner_data && e.llc_dirty && e.data_given > s.last_ack_cycle) precedence_seen++;
    e.write_seen = 1'b1;
    entries[req.id] = e;
    w.due = cycle + 1 + $urandom_range(0, 30);
    w.id = req.id;
    w.err = ($urandom_range(0, 19) == 0);
    mem_rsps.push_back(w);
    writes_total++;
  endtask

  // registered outputs of the current cycle
  task automatic observe_outputs();
    if (retire_valid) begin
      entry_t e;
      e = entries[retire_id];
      check(e.state == ENT_COMPLETING, $sformatf(
            "retire of entry %0d before it completed", retire_id));
      check(cycle >= e.last_hit_cycle + 2, $sformatf(
            "retire of entry %0d one cycle after a lookup hit", retire_id));
      check(!e.write_expected || e.rsp_given, $sformatf(
            "retire of entry %0d before its write response", retire_id));
      check(!wbb_snoops[retire_id].active || wbb_snoops[retire_id].acks_left == 0, $sformatf(
            "retire of entry %0d before its acks", retire_id));
      e.state = ENT_FREE;
      entries[retire_id] = e;
      wbb_snoops[retire_id].active = 1'b0;
      retires_total++;
    end
    if (mshr_done_valid) begin
      snoop_t s;
      s = mshr_snoops[mshr_done.id];
      check(s.active && s.acks_left == 0 && s.last_ack_cycle < cycle, $sformatf(
            "MSHR %0d done before its last acknowledgement", mshr_done.id));
      check(mshr_done.has_data == s.has_owner_data, $sformatf("MSHR %0d done has_data", mshr_done.id
            ));
      if (s.has_owner_data) begin
        check(mshr_done.data == s.l1_data && mshr_done.poison == s.l1_poison, $sformatf(
              "MSHR %0d done data", mshr_done.id));
      end
      s.active = 1'b0;
      mshr_snoops[mshr_done.id] = s;
      mshr_done_total++;
    end
    if (fault_valid) begin
      tsp_fault_t f;
      check(faults_expected.size() != 0, "fault record with no write error");
      if (faults_expected.size() != 0) begin
        f = faults_expected.pop_front();
        check(fault.kind == FAULT_MEM_WR_ERR && fault.line == f.line && fault.part == f.part,
              "fault record fields");
      end
    end
    check(32'(free_count) == NUM_WBB - allocs_total + retires_total, $sformatf(
          "free count %0d, expected %0d", free_count, NUM_WBB - allocs_total + retires_total));
    check(free_valid == (free_count != 0), "free valid agrees with the count");
    if (!free_valid) full_seen++;
  endtask

  // inputs for the current cycle
  task automatic drive_inputs();
    tsp_wbb_alloc_t a;
    snoop_t         s;
    bit             l1_dirty;
    int             pick;

    // victim allocation
    alloc_valid = 1'b0;
    alloc       = '0;
    if (traffic_on && free_valid && ($urandom_range(0, 99) < 45)) begin
      make_alloc(a, s, l1_dirty);
      // The pipeline may allocate any line that missed the lookup a cycle
      // earlier, also one whose old entry still waits for its retire slot.
      if (!looked_hit && !(alloc_before && alloc_line_before == looked_line) && ($urandom_range(
              0, 1
          ) == 0)) begin
        a.line = looked_line;
        s.line = looked_line;
        for (int i = 0; i < NUM_WBB; i++) begin
          if (entries[i].state != ENT_FREE && entries[i].line == looked_line) again_seen++;
        end
      end
      alloc_valid      = 1'b1;
      alloc            = a;
      took_alloc_snoop = s;
      took_l1_dirty    = l1_dirty;
    end

    // E stage victim data
    data_valid = 1'b0;
    data_id    = '0;
    data       = '0;
    poison     = '0;
    for (int i = 0; i < NUM_WBB; i++) begin
      if (entries[i].state != ENT_FREE && entries[i].data_cycle == cycle) begin
        data_valid            = 1'b1;
        data_id               = tsp_wbb_id_t'(i);
        data                  = entries[i].llc_data;
        poison                = entries[i].llc_poison;
        entries[i].data_cycle = -1;
        entries[i].data_given = cycle;
        break;
      end
    end
    // a second entry due in the same cycle waits one more cycle
    for (int i = 0; i < NUM_WBB; i++) begin
      if (entries[i].state != ENT_FREE && entries[i].data_cycle == cycle) entries[i].data_cycle++;
    end

    // MSHR snoop request, held until taken
    if (!mshr_pending && traffic_on && ($urandom_range(0, 99) < 30)) begin
      int unsigned id;
      id = $urandom_range(0, NUM_MSHR - 1);
      if (!mshr_snoops[id].active) begin
        snoop_t m;
        m = empty_snoop();
        m.op = ($urandom_range(0, 1) == 1) ? DN_SNP_INV : DN_SNP_SHR;
        m.targets = tsp_core_vec_t'($urandom) & tsp_core_vec_t'($urandom);
        m.targets = m.targets & tsp_core_vec_t'($urandom);
        if ($urandom_range(0, 9) == 0) m.targets = '1;
        if (m.targets == '0) m.targets[$urandom_range(0, NUM_CORES-1)] = 1'b1;
        m.line = new_line();
        m.acks_left = popcount(m.targets);
        m.has_owner_data = ($urandom_range(0, 1) == 1);
        do m.data_core = tsp_core_id_t'($urandom); while (!m.targets[m.data_core]);
        m.l1_data = random_data();
        m.l1_poison = random_poison();
        m.last_ack_cycle = -1;
        mshr_snoops[id] = m;
        mshr_req = '0;
        mshr_req.tag.owner = SNP_OWNER_MSHR;
        mshr_req.tag.entry = MSHR_ID_W'(id);
        mshr_req.op = m.op;
        mshr_req.targets = m.targets;
        mshr_req.line = m.line;
        mshr_pending = 1'b1;
      end
    end
    mshr_snp_valid = mshr_pending;
    mshr_snp       = mshr_pending ? mshr_req : '0;

    // one snoop response per cycle, any due one
    srsp_valid     = 1'b0;
    srsp           = '0;
    pick           = -1;
    for (int i = 0; i < core_rsps.size(); i++) begin
      if (core_rsps[i].due <= cycle && (pick < 0 || $urandom_range(0, 2) == 0)) pick = i;
    end
    if (pick >= 0) begin
      pending_rsp_t r;
      snoop_t       t;
      r = core_rsps[pick];
      core_rsps.delete(pick);
      srsp_valid    = 1'b1;
      srsp.src      = r.core;
      srsp.snp_tag  = r.tag;
      srsp.has_data = r.has_data;
      srsp.poison   = r.poison;
      srsp.data     = r.data;
      if (r.tag.owner == SNP_OWNER_WBB) t = wbb_snoops[r.tag.entry];
      else t = mshr_snoops[r.tag.entry];
      t.acks_left--;
      t.last_ack_cycle = cycle;
      if (r.tag.owner == SNP_OWNER_WBB) begin
        wbb_snoops[r.tag.entry] = t;
        if (t.acks_left == 0 && !entries[r.tag.entry].write_expected) begin
          entries[r.tag.entry].state = ENT_COMPLETING;
        end
      end else begin
        mshr_snoops[r.tag.entry] = t;
      end
    end

    // memory: stalls in bursts so that the buffer fills up
    if (mem_stall != 0) mem_stall--;
    else if (traffic_on && $urandom_range(0, 499) == 0) mem_stall = $urandom_range(50, 400);
    mem_wr_ready     = (mem_stall == 0) && ($urandom_range(0, 3) != 0);

    mem_wr_rsp_valid = 1'b0;
    mem_wr_rsp       = '0;
    for (int i = 0; i < mem_rsps.size(); i++) begin
      if (mem_rsps[i].due <= cycle) begin
        pending_wr_t w;
        w = mem_rsps[i];
        mem_rsps.delete(i);
        mem_wr_rsp_valid = 1'b1;
        mem_wr_rsp.id    = w.id;
        mem_wr_rsp.err   = w.err;
        entries[w.id].rsp_given = 1'b1;
        entries[w.id].state = ENT_COMPLETING;
        if (w.err) begin
          tsp_fault_t f;
          f      = '0;
          f.kind = FAULT_MEM_WR_ERR;
          f.line = entries[w.id].line;
          f.part = entries[w.id].part;
          faults_expected.push_back(f);
          err_seen++;
        end
        break;
      end
    end

    // DN backpressure toward the snoop engine
    snp_ready = ($urandom_range(0, 9) < 7);

    // lookup: a line of an entry that is completing, of some entry, or a fresh one
    pick = $urandom_range(0, NUM_WBB - 1);
    for (int i = 0; i < NUM_WBB; i++) begin
      if (entries[(pick+i)%NUM_WBB].state == ENT_COMPLETING) begin
        pick = (pick + i) % NUM_WBB;
        break;
      end
    end
    case ($urandom_range(
        0, 2
    ))
      0:       lookup_line = entries[pick].line;
      1:       lookup_line = entries[$urandom_range(0, NUM_WBB-1)].line;
      default: lookup_line = {18'($urandom), 32'($urandom)};
    endcase
  endtask

  // combinational results and transfers of the current cycle
  task automatic sample_cycle();
    int live_match;
    int any_match;
    live_match = -1;
    any_match  = -1;
    for (int i = 0; i < NUM_WBB; i++) begin
      if (entries[i].state != ENT_FREE && entries[i].line == lookup_line) begin
        any_match = i;
        if (entries[i].state == ENT_LIVE) live_match = i;
      end
    end
    if (live_match >= 0) begin
      check(lookup_hit && lookup_id == tsp_wbb_id_t'(live_match), $sformatf(
            "lookup of entry %0d missed", live_match));
    end else if (any_match < 0) begin
      check(!lookup_hit, "lookup hit a line with no entry");
    end
    if (live_match >= 0) begin
      check(lookup_snooped == entries[live_match].snooped, $sformatf(
            "lookup of entry %0d: snooped %0b, expected %0b", live_match, lookup_snooped,
            entries[live_match].snooped));
      snooped_seen[entries[live_match].snooped]++;
    end
    if (lookup_hit) entries[lookup_id].last_hit_cycle = cycle;
    took_done = wbb_done_valid;
    took_done_id = tsp_wbb_id_t'(wbb_done.id);

    took_alloc = alloc_valid && free_valid;
    took_alloc_id = free_id;
    took_alloc_req = alloc;
    looked_line = lookup_line;
    looked_hit = lookup_hit;
    alloc_before = alloc_valid;
    alloc_line_before = alloc.line;
    took_mshr = mshr_snp_valid && mshr_snp_ready;
    took_snp = snp_valid && snp_ready;
    took_snp_msg = snp;
    took_mem_wr = mem_wr_valid && mem_wr_ready;
    took_mem_wr_req = mem_wr;
    check(srsp_ready == init_done, "SRSP ready follows initialization");
  endtask

  // Reset in the middle of traffic: the environment forgets everything in
  // flight, and the first cycle after reset already offers new work.
  task automatic mid_traffic_reset();
    alloc_valid = 1'b0;
    data_valid = 1'b0;
    mshr_snp_valid = 1'b0;
    srsp_valid = 1'b0;
    mem_wr_rsp_valid = 1'b0;
    snp_ready = 1'b0;
    mem_wr_ready = 1'b0;
    init_done = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    foreach (entries[i]) entries[i] = empty_entry();
    foreach (wbb_snoops[i]) wbb_snoops[i] = empty_snoop();
    foreach (mshr_snoops[i]) mshr_snoops[i] = empty_snoop();
    core_rsps.delete();
    mem_rsps.delete();
    faults_expected.delete();
    mshr_pending = 1'b0;
    mem_stall = 0;
    allocs_before_reset = allocs_total;
    allocs_total = 0;
    retires_total = 0;
    mshr_total = 0;
    mshr_done_total = 0;
    took_alloc = 0;
    took_mshr = 0;
    took_snp = 0;
    took_mem_wr = 0;
    took_done = 1'b0;
    looked_hit = 1'b1;
    alloc_before = 1'b0;
    check(!mshr_done_valid && !retire_valid && !fault_valid && !mem_wr_valid && !snp_valid,
          "no output valid in reset");
    rst_n = 1'b1;
    init_done = 1'b1;
    resets_done++;
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  function automatic bit all_quiet();
    for (int i = 0; i < NUM_WBB; i++) if (entries[i].state != ENT_FREE) return 1'b0;
    for (int i = 0; i < NUM_MSHR; i++) if (mshr_snoops[i].active) return 1'b0;
    return !mshr_pending && core_rsps.size() == 0 && mem_rsps.size() == 0;
  endfunction

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    line_counter = 0;
    allocs_total = 0;
    retires_total = 0;
    writes_total = 0;
    mshr_total = 0;
    mshr_done_total = 0;
    full_seen = 0;
    precedence_seen = 0;
    immediate_seen = 0;
    again_seen = 0;
    snooped_seen = '{0, 0};
    took_done = 1'b0;
    looked_line = '0;
    looked_hit = 1'b1;
    alloc_before = 1'b0;
    alloc_line_before = '0;
    err_seen = 0;
    resets_done = 0;
    allocs_before_reset = 0;
    mshr_pending = 1'b0;
    mem_stall = 0;
    traffic_on = 1'b0;
    foreach (entries[i]) entries[i] = empty_entry();
    foreach (wbb_snoops[i]) wbb_snoops[i] = empty_snoop();
    foreach (mshr_snoops[i]) mshr_snoops[i] = empty_snoop();
    took_alloc = 0;
    took_mshr = 0;
    took_snp = 0;
    took_mem_wr = 0;

    alloc_valid = 0;
    alloc = '0;
    data_valid = 0;
    data_id = '0;
    data = '0;
    poison = '0;
    lookup_line = '0;
    mshr_snp_valid = 0;
    mshr_snp = '0;
    srsp_valid = 0;
    srsp = '0;
    snp_ready = 0;
    mem_wr_ready = 0;
    mem_wr_rsp_valid = 0;
    mem_wr_rsp = '0;
    init_done = 0;
    rst_n = 0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1;
    repeat (2) @(posedge clk);
    #1;
    check(!srsp_ready, "SRSP not ready before initialization");
    check(free_valid && 32'(free_count) == NUM_WBB, "every entry free after reset");
    init_done  = 1;
    traffic_on = 1'b1;

    while (cycle < WATCHDOG_CYCLES) begin
      @(posedge clk);
      #1;
      cycle++;
      if (cycle == RESET_CYCLE) mid_traffic_reset();
      else book_transfers();
      observe_outputs();
      if (cycle >= TRAFFIC_CYCLES) traffic_on = 1'b0;
      if (!traffic_on && all_quiet()) break;
      drive_inputs();
      #1;
      sample_cycle();
    end
    alloc_valid = 0;
    mshr_snp_valid = 0;
    srsp_valid = 0;
    data_valid = 0;
    mem_wr_rsp_valid = 0;
    repeat (4) @(posedge clk);
    #1;

    check(cycle < WATCHDOG_CYCLES, "traffic drained before the watchdog");
    check(all_quiet(), "every entry retired and every snoop done");
    check(32'(free_count) == NUM_WBB && wbb_busy == '0, "writeback buffer empty at the end");
    check(!snp_busy, "snoop engine idle at the end");
    check(faults_expected.size() == 0, "every write error reported");
    check(full_seen > 0, "the buffer was full at least once");
    check(precedence_seen > 0, "snoop data arrived before late victim data at least once");
    check(immediate_seen > 0, "a victim with nothing to do was retired");
    check(again_seen > 0, "a line was allocated again while its old entry waited to retire");
    check(snooped_seen[0] > 0 && snooped_seen[1] > 0,
          "lookups hit entries both before and after their back-invalidation ended");
    check(err_seen > 0, "a write error was returned");
    check(resets_done == 1 && allocs_before_reset > 0, "reset came in the middle of traffic");
    $display("allocations of a line whose old entry was still held: %0d", again_seen);
    $display("lookup hits before and after the back-invalidation ended: %0d, %0d", snooped_seen[0],
             snooped_seen[1]);
    $display("after the reset: allocations %0d, retirements %0d, MSHR snoops %0d done %0d; %s %0d",
             allocs_total, retires_total, mshr_total, mshr_done_total, "memory writes in all",
             writes_total);
    check(allocs_total == retires_total && mshr_total == mshr_done_total, "totals agree");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_wbb_snoop failed");
    $finish;
  end

endmodule
