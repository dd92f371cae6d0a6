// ============================================================================
// tb_mig_engine.sv : migration engine unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_mig_engine;

  import tsp_pkg::*;
  import tsp_ctrl_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned TT_WAYS_MODEL = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1.3 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Names as the specification defines them
  // ==========================================================================

  // name [55:48] = PA [19:12], [47:20] = PA [47:20], [19:12] = color
  function automatic logic [43:0] name_of(logic [35:0] page, logic [7:0] color);
    return {page[7:0], page[35:8], color};
  endfunction

  function automatic logic [35:0] page_of(logic [43:0] name);
    return {name[35:8], name[43:36]};
  endfunction

  function automatic logic [3:0] slice_of(logic [7:0] color);
    return color[7:4];
  endfunction

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                                cmd_valid;
  logic                                cmd_ready;
  tsp_mig_cmd_t                        cmd = '0;
  logic                                cpl_valid;
  logic                                cpl_ready = 0;
  tsp_cpl_t                            cpl;
  logic         [                31:0] token_rate = 32'(TOKEN_RATE_RESET);
  logic         [                31:0] token_depth = 32'(TOKEN_DEPTH_RESET);
  logic         [      NUM_SLICES-1:0] op_valid;
  logic         [      NUM_SLICES-1:0] op_ready = '0;
  tsp_mig_op_t  [      NUM_SLICES-1:0] op;
  logic         [      NUM_SLICES-1:0] rsp_valid = '0;
  logic         [      NUM_SLICES-1:0] rsp_ready;
  tsp_mig_rsp_t [      NUM_SLICES-1:0] rsp = '0;
  logic         [      NUM_SLICES-1:0] fwd_valid;
  logic         [      NUM_SLICES-1:0] fwd_ready = '0;
  tsp_mig_fwd_t                        fwd;
  logic                                upd_valid;
  logic                                upd_ready = 0;
  tsp_tt_update_t                      upd;
  logic                                upd_rsp_valid = 0;
  tsp_tt_update_rsp_t                  upd_rsp = '0;
  logic                                ren_valid;
  logic                                ren_ready = 0;
  logic         [                 3:0] ren_slice;
  logic         [                 1:0] ren_ctx;
  logic         [                 3:0] ren_ack = '0;

  tsp_mig_engine u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cmd_valid_i       (cmd_valid),
      .cmd_ready_o       (cmd_ready),
      .cmd_i             (cmd),
      .cpl_valid_o       (cpl_valid),
      .cpl_ready_i       (cpl_ready),
      .cpl_o             (cpl),
      .token_rate_i      (token_rate),
      .token_depth_i     (token_depth),
      .mig_valid_o       (op_valid),
      .mig_ready_i       (op_ready),
      .mig_o             (op),
      .mig_rsp_valid_i   (rsp_valid),
      .mig_rsp_ready_o   (rsp_ready),
      .mig_rsp_i         (rsp),
      .mig_fwd_valid_o   (fwd_valid),
      .mig_fwd_ready_i   (fwd_ready),
      .mig_fwd_o         (fwd),
      .tt_upd_valid_o    (upd_valid),
      .tt_upd_ready_i    (upd_ready),
      .tt_upd_o          (upd),
      .tt_upd_rsp_valid_i(upd_rsp_valid),
      .tt_upd_rsp_i      (upd_rsp),
      .rename_valid_o    (ren_valid),
      .rename_ready_i    (ren_ready),
      .rename_slice_o    (ren_slice),
      .rename_ctx_o      (ren_ctx),
      .rename_ack_i      (ren_ack)
  );

  // ==========================================================================
  // Results
  // ==========================================================================

  int passed = 0;
  int failed = 0;
  int errors = 0;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $display("[%0d] FAIL: %s", cycle, what);
    end
  endfunction

  // ==========================================================================
  // Knobs
  // ==========================================================================

  int unsigned op_ready_pct = 80;
  int unsigned fwd_ready_pct = 60;
  int unsigned rsp_min_lat = 2;
  int unsigned rsp_max_lat = 14;
  int unsigned rename_lat = 30;
  int unsigned install_busy_pct = 10;
  int unsigned max_polls = 2;
  int unsigned max_forwards = 3;
  int unsigned tt_ready_pct = 80;
  int unsigned cpl_ready_pct = 80;
  int unsigned ack_max_lat = 20;
  int unsigned max_retire_polls = 2;

  // ==========================================================================
  // Unknown values on the outputs
  // ==========================================================================

  logic [3*NUM_SLICES+3:0] controls;
  int                      checked_cycles = 0;
  int                      unknown_cycles = 0;

  assign controls = {cmd_ready, cpl_valid, op_valid, rsp_ready, fwd_valid, upd_valid, ren_valid};

  // A netlist starts from unknown values, so every control output must be
  // known from the first edge after reset, and a message whenever its valid is.
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      bit unknown;
      checked_cycles++;
      unknown = $isunknown(controls);
      if (cpl_valid === 1'b1 && $isunknown(cpl)) unknown = 1'b1;
      if (upd_valid === 1'b1 && $isunknown(upd)) unknown = 1'b1;
      if (ren_valid === 1'b1 && $isunknown({ren_slice, ren_ctx})) unknown = 1'b1;
      for (int k = 0; k < NUM_SLICES; k++) begin
        if (op_valid[k] === 1'b1 && $isunknown(op[k])) unknown = 1'b1;
        if (fwd_valid[k] === 1'b1 && $isunknown(fwd[k])) unknown = 1'b1;
      end
      if (unknown) begin
        unknown_cycles++;
        if (unknown_cycles <= 5) check(0, $sformatf("control outputs or a message unknown: %b", controls));
      end
    end
  end

  // ==========================================================================
  // Moves seen by the models
  // ==========================================================================

  typedef struct packed {
    tsp_mig_line_state_t state;
    tsp_poison_t         poison;
    tsp_line_data_t      data;
  } line_t;

  typedef struct {
    logic [35:0]  page;
    logic [7:0]   from;
    logic [7:0]   to;
    bit           victim;
    int           ctx;
    bit           filter_s;
    bit           filter_d;
    bit           drained;
    bit           taken[64];
    bit           installed[64];
    int           lines_done;
    bit           renamed;
    bit           released_s;
    bit           released_d;
    bit           cleared;
    int           retire_polls;
    tsp_mig_req_t fwd_req[$];
    int           fwd_seen;
    longint unsigned start;
  } move_t;

  line_t           store      [logic [49:0]];
  line_t           orig       [logic [41:0]];
  bit              orig_valid [logic [41:0]];
  move_t           moves      [logic [35:0]];
  logic [35:0]     ctx_page   [4];
  bit              ctx_busy   [4];
  int              moves_done = 0;
  int              takes = 0;
  int              slice_passes[NUM_SLICES];

  // pending commands: page -> destination
  logic [7:0]      dest_of    [logic [35:0]];
  longint unsigned release_at [logic [35:0]];

  function automatic logic [49:0] key(logic [43:0] name, logic [5:0] idx);
    return {name, idx};
  endfunction

  // resident lines, dirty lines first among the resident ones
  function automatic void fill_page(logic [35:0] page, logic [7:0] color, int resident, int dirty);
    int order[64];
    foreach (order[i]) order[i] = i;
    order.shuffle();
    for (int i = 0; i < 64; i++) begin
      orig_valid[{page, 6'(i)}] = 0;
      store.delete(key(name_of(page, color), 6'(i)));
    end
    for (int n = 0; n < resident; n++) begin
      line_t l;
      int    i;
      i                   = order[n];
      l.state             = '0;
      l.state.valid       = 1'b1;
      l.state.dirty       = (n < dirty);
      l.state.sharers     = 16'($urandom);
      l.state.owner_valid = 1'($urandom);
      l.state.owner       = 4'($urandom);
      l.state.rrpv        = 2'($urandom);
      l.state.part        = 4'($urandom);
      l.poison            = ($urandom_range(0, 9) == 0) ? 8'($urandom) : 8'h0;
      for (int w = 0; w < 16; w++) l.data[w*32+:32] = $urandom;
      orig[{page, 6'(i)}] = l;
      orig_valid[{page, 6'(i)}] = 1;
      store[key(name_of(page, color), 6'(i))] = l;
    end
  endfunction

  // ==========================================================================
  // Translation table model
  // ==========================================================================

  typedef struct {
    bit         valid;
    logic [35:0] page;
    logic [7:0] color;
    bit         moving;
    bit         permitted;
  } tt_entry_t;

  tt_entry_t      tt[logic [9:0]][TT_WAYS_MODEL];
  bit             tt_err_set[logic [9:0]];
  // every update taken, and the pages the model has marked moving
  tsp_tt_update_t upd_log[$];
  int             marks[logic [35:0]];

  typedef struct {
    longint unsigned    due;
    tsp_tt_update_rsp_t rsp;
  } tt_pend_t;
  tt_pend_t tt_q[$];

  function automatic int tt_hit(logic [35:0] page);
    logic [9:0] set;
    set = page[9:0];
    if (!tt.exists(set)) return -1;
    for (int w = 0; w < TT_WAYS_MODEL; w++) begin
      if (tt[set][w].valid && tt[set][w].page == page) return w;
    end
    return -1;
  endfunction

  function automatic int tt_free(logic [9:0] set);
    for (int w = 0; w < TT_WAYS_MODEL; w++) begin
      if (!tt.exists(set) || !tt[set][w].valid) return w;
    end
    return -1;
  endfunction

  function automatic logic [7:0] tt_color(logic [35:0] page);
    int w;
    w = tt_hit(page);
    return (w >= 0) ? tt[page[9:0]][w].color : page[7:0];
  endfunction

  function automatic void tt_put(logic [35:0] page, logic [7:0] color, bit permitted);
    int w;
    w = tt_hit(page);
    if (w < 0) w = tt_free(page[9:0]);
    tt[page[9:0]][w] = '{1, page, color, 0, permitted};
  endfunction

  function automatic void start_move(logic [35:0] page, logic [7:0] from, logic [7:0] to,
                                     bit victim);
    move_t m;
    m.page = page;
    m.from = from;
    m.to = to;
    m.victim = victim;
    m.ctx = -1;
    m.start = cycle;
    m.retire_polls = $urandom_range(0, max_retire_polls);
    moves[page] = m;
  endfunction

  // A victim picked while its own previous move still retires starts its move
  // in the model when that move has ended: the engine must not set a filter
  // entry for it before then.
  typedef struct {
    logic [7:0] from;
    logic [7:0] to;
  } victim_wait_t;
  victim_wait_t victim_wait[logic [35:0]];
  int           victims_waited = 0;

  function automatic tsp_tt_update_rsp_t tt_apply(tsp_tt_update_t u);
    tsp_tt_update_rsp_t r;
    logic [9:0]         set;
    int                 w;
    r   = '0;
    set = u.page[9:0];
    if (tt_err_set.exists(set)) begin
      r.err = 1'b1;
      return r;
    end
    w = tt_hit(u.page);
    unique case (u.op)
      // the answer carries the page's current color, also when it is busy,
      // already at the destination or needs an entry in a full set, and only
      // ok changed the table
      TT_UPD_SET_MOVING: begin
        r.color = tt_color(u.page);
        if (w >= 0 && tt[set][w].moving) begin
          r.busy = 1'b1;
        end else if (r.color == u.color) begin
          r.ok = 1'b0;
        end else if (w >= 0 || tt_free(set) >= 0) begin
          if (w < 0) begin
            w = tt_free(set);
            tt[set][w] = '{1, u.page, u.page[7:0], 0, 0};
          end
          tt[set][w].moving = 1;
          marks[u.page] = marks.exists(u.page) ? marks[u.page] + 1 : 1;
          r.ok    = 1'b1;
          r.color = tt[set][w].color;
          if (dest_of.exists(u.page) && dest_of[u.page] != r.color) begin
            start_move(u.page, r.color, dest_of[u.page], 0);
          end
        end
      end
      TT_UPD_PICK_VICTIM: begin
        if (w >= 0 || tt_free(set) >= 0) begin
          r.ok = 1'b1;
        end else begin
          for (int v = 0; v < TT_WAYS_MODEL; v++) begin
            if (!r.ok && tt[set][v].valid && !tt[set][v].moving && tt[set][v].permitted) begin
              tt[set][v].moving = 1;
              marks[tt[set][v].page] = marks.exists(tt[set][v].page) ? marks[tt[set][v].page] + 1 : 1;
              r.ok           = 1'b1;
              r.victim_valid = 1'b1;
              r.victim_page  = tt[set][v].page;
              r.victim_color = tt[set][v].color;
              if (moves.exists(tt[set][v].page)) begin
                victim_wait[tt[set][v].page] = '{tt[set][v].color, tt[set][v].page[7:0]};
                victims_waited++;
              end else begin
                start_move(tt[set][v].page, tt[set][v].color, tt[set][v].page[7:0], 1);
              end
            end
          end
        end
      end
      TT_UPD_COMMIT: begin
        check(moves.exists(u.page), $sformatf("COMMIT of page %h with no move", u.page));
        if (moves.exists(u.page)) begin
          check(moves[u.page].lines_done == 64,
                $sformatf("COMMIT of page %h after %0d of 64 lines", u.page, moves[u.page].lines_done));
          check(u.color == moves[u.page].to, $sformatf("COMMIT of page %h to color %h", u.page, u.color));
        end
        if (w >= 0 && tt[set][w].moving) begin
          tt[set][w].color = u.color;
          r.ok = 1'b1;
        end
      end
      default: begin
        if (moves.exists(u.page)) begin
          check(moves[u.page].released_d, $sformatf("CLEAR_MOVING of page %h before D's release", u.page));
          moves[u.page].cleared = 1;
        end
        if (w >= 0 && tt[set][w].moving) begin
          tt[set][w].moving = 0;
          if (tt[set][w].color == u.page[7:0]) tt[set][w].valid = 0;
          r.ok = 1'b1;
        end
      end
    endcase
    return r;
  endfunction

  always @(posedge clk) begin
    upd_rsp_valid <= 1'b0;
    if (rst_n && upd_valid && upd_ready) begin
      tt_pend_t p;
      upd_log.push_back(upd);
      p.rsp = tt_apply(upd);
      p.due = cycle + 1 + longint'($urandom_range(0, 3));
      if (tt_q.size() > 0 && p.due < tt_q[$].due) p.due = tt_q[$].due;
      tt_q.push_back(p);
    end
    if (tt_q.size() > 0 && tt_q[0].due <= cycle) begin
      tt_pend_t p;
      p = tt_q.pop_front();
      upd_rsp_valid <= 1'b1;
      upd_rsp       <= p.rsp;
    end
    upd_ready <= ($urandom_range(0, 99) < tt_ready_pct);
  end

  // ==========================================================================
  // End of a move
  // ==========================================================================

  function automatic void finish_move(logic [35:0] page);
    move_t m;
    m = moves[page];
    for (int i = 0; i < 64; i++) begin
      logic [49:0] ks;
      logic [49:0] kd;
      ks = key(name_of(page, m.from), 6'(i));
      kd = key(name_of(page, m.to), 6'(i));
      check(!store.exists(ks), $sformatf("page %h line %0d still in S", page, i));
      if (orig_valid.exists({page, 6'(i)}) && orig_valid[{page, 6'(i)}]) begin
        line_t now;
        line_t was;
        bit    same;
        now  = store.exists(kd) ? store[kd] : '0;
        was  = orig[{page, 6'(i)}];
        same = store.exists(kd);
        if (now != was) same = 0;
        check(same, $sformatf("page %h line %0d not in D as it was in S", page, i));
      end else begin
        check(!store.exists(kd), $sformatf("page %h absent line %0d appeared in D", page, i));
      end
      check(m.taken[i], $sformatf("page %h line %0d never taken", page, i));
    end
    check(m.fwd_seen == 0 && m.fwd_req.size() == 0, $sformatf("page %h forwards left", page));
    moves.delete(page);
    if (m.ctx >= 0) ctx_busy[m.ctx] = 0;
    moves_done++;
    if (victim_wait.exists(page)) begin
      start_move(page, victim_wait[page].from, victim_wait[page].to, 1);
      victim_wait.delete(page);
    end
  endfunction

  // ==========================================================================
  // Slice models
  // ==========================================================================

  typedef struct {
    longint unsigned due;
    tsp_mig_rsp_t    rsp;
  } sl_pend_t;

  sl_pend_t    sl_q[NUM_SLICES][4][$];
  int          polls[logic [35:0]];
  logic [35:0] retired_pages[$];
  int          force_forwards[logic [35:0]];

  // A move ends in the model when its retiring entry has gone, which the
  // retire poll's done answer reports.
  always @(posedge clk) begin
    if (rst_n) begin
      while (retired_pages.size() != 0) begin
        logic [35:0] page;
        page = retired_pages.pop_front();
        if (moves.exists(page)) finish_move(page);
      end
    end
  end

  function automatic bit find_move(tsp_mig_op_t o, int s, output logic [35:0] page);
    if (o.op == MIG_FILTER_SET) begin
      page = page_of(o.page);
      if (!moves.exists(page)) return 0;
      check(moves[page].ctx < 0 || moves[page].ctx == o.ctx,
            $sformatf("context %0d sets a filter entry of page %h, which context %0d still moves",
                      o.ctx, page, moves[page].ctx));
      check(ctx_busy[o.ctx] == 0 || ctx_page[o.ctx] == page,
            $sformatf("context %0d takes page %h while it moves %h", o.ctx, page, ctx_page[o.ctx]));
      ctx_page[o.ctx] = page;
      ctx_busy[o.ctx] = 1;
      moves[page].ctx = o.ctx;
      return 1;
    end
    page = ctx_page[o.ctx];
    return ctx_busy[o.ctx] && moves.exists(page);
  endfunction

  function automatic void slice_op(int s, tsp_mig_op_t o);
    logic [35:0] page;
    sl_pend_t    p;
    bit          respond;
    logic [43:0] sname;
    logic [43:0] dname;
    slice_passes[s]++;
    respond       = 1;
    p.rsp         = '0;
    p.rsp.op      = o.op;
    p.rsp.ctx     = o.ctx;
    p.rsp.done    = 1'b1;
    p.rsp.line_index = o.line_index;
    p.due         = cycle + longint'($urandom_range(rsp_min_lat, rsp_max_lat));
    if (!find_move(o, s, page)) begin
      check(0, $sformatf("slice %0d: op %s of context %0d belongs to no move", s, o.op.name(), o.ctx));
      return;
    end
    sname = name_of(page, moves[page].from);
    dname = name_of(page, moves[page].to);
    check(s == (o.role_dest ? slice_of(moves[page].to) : slice_of(moves[page].from)),
          $sformatf("op %s for page %h sent to slice %0d", o.op.name(), page, s));
    check(o.page == (o.role_dest ? dname : sname),
          $sformatf("op %s names %h for page %h", o.op.name(), o.page, page));
    unique case (o.op)
      MIG_FILTER_SET: begin
        check(o.new_color == moves[page].to, "FILTER_SET carries another new color");
        if (o.role_dest) moves[page].filter_d = 1;
        else begin
          moves[page].filter_s = 1;
          moves[page].fwd_req.delete();
          for (int n = force_forwards.exists(page) ? force_forwards[page] :
                       $urandom_range(0, max_forwards); n > 0; n--) begin
            moves[page].fwd_req.push_back(tsp_mig_req_t'($urandom));
          end
        end
      end
      // after RELEASE the poll asks for the end of S's retiring entry, which
      // the model ends after a random number of refused polls
      MIG_DRAIN_POLL: if (moves[page].released_s) begin
        check(!o.role_dest && moves[page].released_d && moves[page].cleared,
              $sformatf("retire poll of page %h before D's release and the table's clear", page));
        p.rsp.done = (moves[page].retire_polls == 0);
        if (moves[page].retire_polls == 0) begin
          retired_pages.push_back(page);
        end else begin
          moves[page].retire_polls--;
        end
      end else begin
        check(!o.role_dest && moves[page].filter_s && moves[page].filter_d,
              "DRAIN_POLL before both filters are set");
        if (!polls.exists(page)) polls[page] = $urandom_range(0, max_polls);
        p.rsp.done = (polls[page] == 0);
        if (polls[page] == 0) begin
          polls.delete(page);
          moves[page].drained = 1;
        end else begin
          polls[page]--;
        end
      end
      MIG_LINE_TAKE: begin
        logic [49:0] k;
        check(moves[page].drained, $sformatf("take of page %h before the drain ended", page));
        check(!moves[page].taken[o.line_index],
              $sformatf("page %h line %0d taken twice", page, o.line_index));
        moves[page].taken[o.line_index] = 1;
        takes++;
        k = key(sname, o.line_index);
        if (store.exists(k)) begin
          p.rsp.state  = store[k].state;
          p.rsp.poison = store[k].poison;
          p.rsp.data   = store[k].data;
          store.delete(k);
        end else begin
          p.rsp.state = '0;
          moves[page].lines_done++;
        end
      end
      MIG_LINE_INSTALL: begin
        logic [49:0] k;
        check(moves[page].filter_d, $sformatf("install of page %h before D's filter", page));
        check(moves[page].taken[o.line_index] && !moves[page].installed[o.line_index],
              $sformatf("page %h line %0d installed without a take, or twice", page, o.line_index));
        check(o.state.valid, "install of an absent line");
        if ($urandom_range(0, 99) < install_busy_pct) begin
          p.rsp.done = 1'b0;
        end else begin
          k = key(dname, o.line_index);
          check(!store.exists(k), "install meets a line already in D");
          store[k] = '{o.state, o.poison, o.data};
          moves[page].installed[o.line_index] = 1;
          moves[page].lines_done++;
        end
      end
      MIG_RENAME: begin
        check(!o.role_dest && moves[page].lines_done == 64,
              $sformatf("RENAME of page %h after %0d of 64 lines", page, moves[page].lines_done));
        check(o.new_color == moves[page].to, "RENAME carries another new color");
        moves[page].renamed = 1;
        p.due = cycle + longint'(rename_lat) + longint'($urandom_range(0, rsp_max_lat));
      end
      MIG_RELEASE: begin
        if (!o.role_dest) begin
          check(moves[page].renamed, $sformatf("RELEASE in S of page %h before RENAME", page));
          foreach (moves[page].fwd_req[i]) begin
            sl_pend_t f;
            f.due            = p.due;
            f.rsp            = '0;
            f.rsp.op         = MIG_FORWARD;
            f.rsp.ctx        = o.ctx;
            f.rsp.line_index = 6'(i * 7);
            f.rsp.req        = moves[page].fwd_req[i];
            f.rsp.state.part = 4'(i);
            f.rsp.data       = {16{32'(i) ^ 32'(page)}};
            sl_q[s][o.ctx].push_back(f);
          end
          moves[page].released_s = 1;
        end else begin
          check(moves[page].released_s, $sformatf("RELEASE in D of page %h before S's", page));
          check(moves[page].fwd_seen == moves[page].fwd_req.size(),
                $sformatf("RELEASE in D of page %h after %0d of %0d forwards", page,
                          moves[page].fwd_seen, moves[page].fwd_req.size()));
          moves[page].fwd_req.delete();
          moves[page].fwd_seen = 0;
          moves[page].released_d = 1;
          release_at[page] = p.due;
        end
      end
      default: check(0, $sformatf("unexpected op %s", o.op.name()));
    endcase
    if (respond) sl_q[s][o.ctx].push_back(p);
  endfunction

  // a forward arrives at D on its own port and is not answered
  function automatic void slice_fwd(int s, tsp_mig_fwd_t f);
    logic [35:0] page;
    int          i;
    page = ctx_page[f.ctx];
    if (!ctx_busy[f.ctx] || !moves.exists(page)) begin
      check(0, $sformatf("slice %0d: forward of context %0d belongs to no move", s, f.ctx));
      return;
    end
    check(s == slice_of(moves[page].to), $sformatf("forward for page %h sent to slice %0d", page, s));
    check(moves[page].released_s && !moves[page].released_d,
          $sformatf("forward of page %h outside the release", page));
    i = moves[page].fwd_seen;
    check(i < moves[page].fwd_req.size(), "unexpected forward");
    if (i < moves[page].fwd_req.size()) begin
      check(f.req == moves[page].fwd_req[i] && f.line_index == 6'(i * 7) &&
            f.part == 4'(i) && f.data == {16{32'(i) ^ 32'(page)}},
            $sformatf("forward %0d of page %h changed on its way", i, page));
    end
    moves[page].fwd_seen++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= '0;
      op_ready  <= '0;
      fwd_ready <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        bit busy;
        busy = rsp_valid[s] && !rsp_ready[s];
        if (fwd_valid[s] && fwd_ready[s]) slice_fwd(s, fwd);
        if (op_valid[s] && op_ready[s]) slice_op(s, op[s]);
        if (!busy) begin
          int pick;
          pick = -1;
          for (int c = 0; c < 4; c++) begin
            if (sl_q[s][c].size() > 0 && sl_q[s][c][0].due <= cycle &&
                (pick < 0 || $urandom_range(0, 1) == 1)) pick = c;
          end
          rsp_valid[s] <= (pick >= 0);
          if (pick >= 0) begin
            sl_pend_t head;
            head = sl_q[s][pick].pop_front();
            rsp[s] <= head.rsp;
          end
        end
        op_ready[s] <= ($urandom_range(0, 99) < op_ready_pct);
        fwd_ready[s] <= ($urandom_range(0, 99) < fwd_ready_pct);
      end
    end
  end

  // ==========================================================================
  // I/O port model
  // ==========================================================================

  longint unsigned ack_due[4];
  bit              ack_pend[4];

  always @(posedge clk) begin
    ren_ack <= '0;
    if (rst_n && ren_valid && ren_ready) begin
      check(!ack_pend[ren_ctx], "second notice before the ack");
      check(ctx_busy[ren_ctx] && moves.exists(ctx_page[ren_ctx]) &&
            slice_of(moves[ctx_page[ren_ctx]].from) == ren_slice &&
            moves[ctx_page[ren_ctx]].lines_done == 64, "notice with another slice or before the move");
      ack_pend[ren_ctx] = 1;
      ack_due[ren_ctx]  = cycle + 1 + longint'($urandom_range(0, ack_max_lat));
    end
    for (int k = 0; k < 4; k++) begin
      if (ack_pend[k] && ack_due[k] <= cycle) begin
        ack_pend[k] = 0;
        ren_ack[k] <= 1'b1;
      end
    end
    ren_ready <= ($urandom_range(0, 99) < 70);
  end

  // ==========================================================================
  // Commands and completions
  // ==========================================================================

  tsp_cpl_t        cpls[$];
  logic [35:0]     tag_page[logic [7:0]];
  longint unsigned cpl_cycle[$];
  longint unsigned accept_cycle[logic [7:0]];

  always @(posedge clk) begin
    if (rst_n && cpl_valid && cpl_ready) begin
      cpls.push_back(cpl);
      cpl_cycle.push_back(cycle);
      if (cpl.status == CPL_OK && tag_page.exists(cpl.tag)) begin
        // a victim move of the page may already have started in its place
        check(!moves.exists(tag_page[cpl.tag]) || moves[tag_page[cpl.tag]].victim,
              $sformatf("tag %h completes while S's entry of page %h still retires", cpl.tag,
                        tag_page[cpl.tag]));
      end
    end
    if (rst_n && cmd_valid && cmd_ready) begin
      accept_cycle[cmd.tag] = cycle;
      if ($test$plusargs("PHASES")) $display("[%0d] accepted tag %h page %h", cycle, cmd.tag, cmd.page);
    end
    cpl_ready <= ($urandom_range(0, 99) < cpl_ready_pct);
  end

  // commands wait in a queue that one process drives onto the port
  tsp_mig_cmd_t cmd_q[$];
  int           cmds_accepted = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        void'(cmd_q.pop_front());
        cmds_accepted++;
      end
      cmd_valid <= (cmd_q.size() > 0);
      if (cmd_q.size() > 0) cmd <= cmd_q[0];
    end
  end

  task automatic push(logic [7:0] tag, logic [35:0] page, logic [7:0] color);
    tsp_mig_cmd_t c;
    int           target;
    dest_of[page] = color;
    tag_page[tag] = page;
    c.tag   = tag;
    c.page  = page;
    c.color = color;
    target  = cmds_accepted + cmd_q.size() + 1;
    cmd_q.push_back(c);
    while (cmds_accepted < target) @(posedge clk);
  endtask

  task automatic wait_cpls(int n, int limit = 100000);
    int k;
    k = 0;
    while (cpls.size() < n && k < limit) begin
      @(posedge clk);
      k++;
    end
    check(cpls.size() >= n, $sformatf("%0d of %0d completions", cpls.size(), n));
  endtask

  function automatic int find_cpl(logic [7:0] tag, tsp_cpl_status_e status);
    foreach (cpls[i]) if (cpls[i].tag == tag && cpls[i].status == status) return i;
    return -1;
  endfunction

  function automatic void expect_cpl(logic [7:0] tag, tsp_cpl_status_e status, logic [31:0] result);
    int i;
    i = find_cpl(tag, status);
    check(i >= 0, $sformatf("no completion of tag %h with status %s", tag, status.name()));
    if (i >= 0) begin
      check(cpls[i].opcode == 4'(CMD_MIGRATE) && cpls[i].result == result &&
            (status == CPL_VICTIM_MOVED || cpls[i].result2 == 0),
            $sformatf("tag %h: opcode %0d result %h result2 %h, expected result %h", tag,
                      cpls[i].opcode, cpls[i].result, cpls[i].result2, result));
    end
  endfunction

  // a page in slice-spread position k with its original color
  function automatic logic [35:0] pick_page(int k, logic [7:0] color);
    return {16'h0123 + 16'(k), 12'($urandom), color};
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic single_move(logic [7:0] tag, logic [35:0] page, logic [7:0] to, int resident,
                             int dirty);
    fill_page(page, tt_color(page), resident, dirty);
    push(tag, page, to);
  endtask

  task automatic test_basic();
    logic [35:0] page;
    page = pick_page(0, 8'h35);
    single_move(8'h01, page, 8'hc7, 40, 10);
    wait_cpls(1);
    expect_cpl(8'h01, CPL_OK, 32'h35);
    check(tt_color(page) == 8'hc7 && tt_hit(page) >= 0, "TT entry after the move");
    // and back, which frees the entry
    cpls.delete();
    single_move(8'h02, page, 8'h35, 64, 64);
    wait_cpls(1);
    expect_cpl(8'h02, CPL_OK, 32'hc7);
    check(tt_hit(page) < 0, "entry left after the page went back to its original color");
  endtask

  task automatic test_concurrent(int rounds);
    int n;
    n = 0;
    for (int r = 0; r < rounds; r++) begin
      for (int k = 0; k < 4; k++) begin
        logic [35:0] page;
        logic [7:0]  to;
        page = pick_page(r * 4 + k, 8'($urandom));
        do to = 8'($urandom); while (to == page[7:0]);
        single_move(8'(n), page, to, $urandom_range(0, 64), $urandom_range(0, 16));
        n++;
      end
    end
    wait_cpls(n, 400000);
    for (int i = 0; i < n; i++) check(find_cpl(8'(i), CPL_OK) >= 0, $sformatf("tag %0d not OK", i));
    check(moves.size() == 0, $sformatf("%0d moves never ended", moves.size()));
  endtask

  // Completions and table updates are held back while four moves run, so every
  // context waits at a stalled output register before its turn.
  task automatic test_held_outputs();
    tt_ready_pct  = 0;
    cpl_ready_pct = 0;
    for (int k = 0; k < 4; k++) begin
      logic [35:0] page;
      logic [7:0]  to;
      page = pick_page(k, 8'($urandom));
      do to = 8'($urandom); while (to == page[7:0]);
      single_move(8'(k), page, to, 8, 2);
    end
    repeat (2000) @(posedge clk);
    check(upd_valid, "no table update waits at the held port");
    tt_ready_pct = 80;
    repeat (2000) @(posedge clk);
    check(cpl_valid, "no completion waits at the held port");
    cpl_ready_pct = 80;
    wait_cpls(4, 400000);
    for (int i = 0; i < 4; i++) check(find_cpl(8'(i), CPL_OK) >= 0, $sformatf("tag %0d not OK", i));
    check(moves.size() == 0, $sformatf("%0d moves never ended", moves.size()));
  endtask

  task automatic test_swap();
    logic [35:0] a;
    logic [35:0] b;
    a = pick_page(1, 8'h24);
    b = pick_page(2, 8'h93);
    fill_page(a, 8'h24, 64, 16);
    fill_page(b, 8'h93, 64, 16);
    push(8'h10, a, 8'h93);
    push(8'h11, b, 8'h24);
    wait_cpls(2);
    expect_cpl(8'h10, CPL_OK, 32'h24);
    expect_cpl(8'h11, CPL_OK, 32'h93);
  endtask

  task automatic test_one_slice();
    logic [35:0] page;
    page = pick_page(3, 8'h51);
    single_move(8'h20, page, 8'h5e, 64, 16);
    wait_cpls(1);
    expect_cpl(8'h20, CPL_OK, 32'h51);
  endtask

  task automatic test_victim();
    logic [35:0] page;
    logic [35:0] victim[$];
    page = pick_page(4, 8'h42);
    // fill the set: way 3 is the only return-permitted entry
    for (int w = 0; w < TT_WAYS_MODEL; w++) begin
      logic [35:0] other;
      other = {page[35:10] + 26'(w + 1), page[9:0]};
      tt_put(other, 8'h70 + 8'(w), w == 3);
      fill_page(other, 8'h70 + 8'(w), 20, 5);
      victim.push_back(other);
    end
    single_move(8'h30, page, 8'hd2, 32, 8);
    wait_cpls(2);
    check(cpls.size() == 2 && cpls[0].status == CPL_VICTIM_MOVED && cpls[1].status == CPL_OK,
          "VICTIM_MOVED does not come first");
    expect_cpl(8'h30, CPL_VICTIM_MOVED, victim[3][31:0]);
    expect_cpl(8'h30, CPL_OK, 32'(page[7:0]));
    if (find_cpl(8'h30, CPL_VICTIM_MOVED) >= 0) begin
      check(cpls[find_cpl(8'h30, CPL_VICTIM_MOVED)].result2 ==
            {16'd0, 8'h73, 4'd0, victim[3][35:32]}, "VICTIM_MOVED result2");
    end
    check(tt_hit(victim[3]) < 0, "victim entry not freed");
    // no victim left now: every other entry is not return-permitted
    cpls.delete();
    single_move(8'h31, {page[35:10] + 26'h100, page[9:0]}, 8'h11, 4, 1);
    wait_cpls(1);
    expect_cpl(8'h31, CPL_NO_VICTIM, 0);
  endtask

  task automatic test_errors();
    logic [35:0] page;
    page = pick_page(5, 8'h66);
    // destination equals the current color
    single_move(8'h40, page, 8'h66, 10, 2);
    wait_cpls(1);
    expect_cpl(8'h40, CPL_BAD_ARG, 0);
    check(tt_hit(page) < 0, "BAD_ARG left an entry");
    // a page already moving in the engine, and one the table reports busy
    cpls.delete();
    rename_lat = 2000;
    single_move(8'h41, page, 8'h67, 64, 4);
    repeat (50) @(posedge clk);
    push(8'h42, page, 8'h68);
    wait_cpls(1);
    expect_cpl(8'h42, CPL_BUSY_PAGE, 0);
    rename_lat = 30;
    wait_cpls(2);
    expect_cpl(8'h41, CPL_OK, 32'h66);
    // uncorrectable set
    cpls.delete();
    tt_err_set[10'h2a5] = 1;
    push(8'h43, {26'h155, 10'h2a5}, 8'h01);
    wait_cpls(1);
    expect_cpl(8'h43, CPL_TT_ERROR, 0);
    tt_err_set.delete();
  endtask

  // A page without an entry, moved to its own color while its set is full
  // with one return-permitted entry, completes BAD_ARG before any victim is
  // picked, and the table keeps every entry as it was.
  task automatic test_bad_arg_full();
    logic [35:0] page;
    logic [35:0] other[$];
    page = pick_page(7, 8'h5a);
    for (int w = 0; w < TT_WAYS_MODEL; w++) begin
      logic [35:0] p;
      p = {page[35:10] + 26'(w + 1), page[9:0]};
      tt_put(p, 8'h6a + 8'(w * 16), w == 2);
      other.push_back(p);
    end
    push(8'h49, page, page[7:0]);
    wait_cpls(1);
    repeat (500) @(posedge clk);
    check(cpls.size() == 1, $sformatf("%0d completions, expected 1", cpls.size()));
    expect_cpl(8'h49, CPL_BAD_ARG, 0);
    check(find_cpl(8'h49, CPL_VICTIM_MOVED) < 0, "a victim was moved");
    check(tt_hit(page) < 0, "BAD_ARG left an entry");
    foreach (other[i]) begin
      int w;
      w = tt_hit(other[i]);
      check(w >= 0, $sformatf("entry of page %h lost", other[i]));
      if (w >= 0) begin
        check(tt[page[9:0]][w].color == 8'h6a + 8'(i * 16) && !tt[page[9:0]][w].moving,
              $sformatf("entry of page %h changed", other[i]));
      end
    end
  endtask

  // A MIGRATE to the page's current color completes BAD_ARG after one
  // SET_MOVING that carries the destination, and no entry is created or
  // marked, for a page without an entry and for one with an entry.
  task automatic test_bad_arg_color();
    logic [35:0] plain;
    logic [35:0] moved;
    tt_entry_t   entry_before;
    int          updates;
    plain = pick_page(8, 8'h9a);
    moved = pick_page(9, 8'h3c);
    tt_put(moved, 8'h14, 1'b1);
    entry_before = tt[moved[9:0]][tt_hit(moved)];
    upd_log.delete();
    marks.delete();
    push(8'h4a, plain, 8'h9a);
    push(8'h4b, moved, 8'h14);
    wait_cpls(2);
    repeat (200) @(posedge clk);
    check(cpls.size() == 2, $sformatf("%0d completions, expected 2", cpls.size()));
    expect_cpl(8'h4a, CPL_BAD_ARG, 0);
    expect_cpl(8'h4b, CPL_BAD_ARG, 0);
    check(tt_hit(plain) < 0, "BAD_ARG created an entry");
    check(tt_hit(moved) >= 0, "BAD_ARG removed the entry");
    if (tt_hit(moved) >= 0) begin
      tt_entry_t entry_after;
      entry_after = tt[moved[9:0]][tt_hit(moved)];
      check(entry_after.color == entry_before.color && entry_after.moving == entry_before.moving &&
            entry_after.permitted == entry_before.permitted, "BAD_ARG changed the entry");
    end
    check(!marks.exists(plain) && !marks.exists(moved), "BAD_ARG marked a page moving");
    check(moves.size() == 0, "a move was started");
    updates = 0;
    foreach (upd_log[i]) begin
      updates++;
      check(upd_log[i].op == TT_UPD_SET_MOVING && upd_log[i].color == dest_of[upd_log[i].page],
            $sformatf("update %s of page %h to color %h for a BAD_ARG", upd_log[i].op.name(),
                      upd_log[i].page, upd_log[i].color));
    end
    check(updates == 2, $sformatf("%0d table updates for two BAD_ARG commands", updates));
  endtask

  task automatic test_tt_busy();
    logic [35:0] page;
    page = pick_page(6, 8'h12);
    tt_put(page, 8'h13, 0);
    tt[page[9:0]][tt_hit(page)].moving = 1;
    push(8'h44, page, 8'h20);
    wait_cpls(1);
    expect_cpl(8'h44, CPL_BUSY_PAGE, 0);
  endtask

  task automatic test_rate(int unsigned rate, int unsigned depth, int moves_n);
    longint unsigned t0;
    int              k0;
    real             measured;
    token_rate  = 32'(rate);
    token_depth = 32'(depth);
    rsp_max_lat = 4;
    rename_lat  = 4;
    op_ready_pct = 100;
    fork
      begin
        for (int i = 0; i < moves_n; i++) begin
          logic [35:0] page;
          page = pick_page(20 + i, 8'($urandom));
          single_move(8'(i), page, page[7:0] ^ 8'h80, 0, 0);
        end
      end
      begin
        // measure once the bucket has been emptied
        while (takes < 2 * depth + 64) @(posedge clk);
        t0 = cycle;
        k0 = takes;
        while (takes < k0 + (moves_n - 3) * 64) @(posedge clk);
        measured = real'(takes - k0) / real'(cycle - t0);
        $display("  %0d line moves in %0d cycles: %f per cycle, TOKEN_RATE/256 = %f",
                 takes - k0, cycle - t0, measured, real'(rate) / 256.0);
        check(measured * 256.0 <= real'(rate) + 1.0 && measured * 256.0 >= real'(rate) - 1.0,
              "line move rate outside TOKEN_RATE/256 +- 1/256");
      end
    join
    wait_cpls(moves_n, 400000);
  endtask

  task automatic test_stop();
    logic [35:0] page;
    int          k0;
    token_rate = 0;
    page = pick_page(9, 8'h3a);
    single_move(8'h50, page, 8'hb1, 8, 1);
    repeat (2000) @(posedge clk);
    k0 = takes;
    check(k0 <= TOKEN_DEPTH_RESET, $sformatf("%0d line moves with rate 0", k0));
    repeat (2000) @(posedge clk);
    check(takes == k0, "line moves continue with rate 0");
    token_depth = 0;
    token_rate  = 32'(TOKEN_RATE_RESET);
    repeat (500) @(posedge clk);
    check(takes == k0, "line moves continue with depth 0");
    token_depth = 32'(TOKEN_DEPTH_RESET);
    wait_cpls(1);
    expect_cpl(8'h50, CPL_OK, 32'h3a);
  endtask

  // 64 resident lines, 16 dirty, at the reset rate and depth, with the
  // slice model's latencies: operations 10 cycles, RENAME 40, the I/O port 10
  task automatic test_budget();
    logic [35:0]     page;
    longint unsigned t;
    longint unsigned rel;
    int              ps;
    int              pd;
    int              budget_rate;
    rsp_min_lat = 10;
    rsp_max_lat = 10;
    rename_lat  = 40;
    ack_max_lat = 10;
    install_busy_pct = 0;
    max_polls = 0;
    max_forwards = 0;
    op_ready_pct = 100;
    if ($value$plusargs("RATE=%d", budget_rate)) token_rate = 32'(budget_rate);
    page = pick_page(10, 8'h17);
    fill_page(page, 8'h17, 64, 16);
    slice_passes = '{default: 0};
    push(8'h60, page, 8'hea);
    t = accept_cycle[8'h60];
    while (!release_at.exists(page)) @(posedge clk);
    rel = release_at[page];
    ps = slice_passes[1];
    pd = slice_passes[14];
    wait_cpls(1);
    expect_cpl(8'h60, CPL_OK, 32'h17);
    $display("  MIGRATE accepted to RELEASE done: %0d cycles (limit 400)", rel - t);
    $display("  migration passes: S %0d, D %0d over %0d cycles (%f, %f of the pipeline)", ps, pd,
             rel - t, real'(ps) / real'(rel - t), real'(pd) / real'(rel - t));
    check(rel - t <= 400, "move takes longer than 400 cycles");
    check(real'(ps) / real'(rel - t) <= 0.2 && real'(pd) / real'(rel - t) <= 0.2,
          "migration takes more than 20% of the S or D pipeline");
  endtask

  task automatic test_reset_mid();
    for (int k = 0; k < 4; k++) begin
      logic [35:0] page;
      page = pick_page(30 + k, 8'($urandom));
      single_move(8'(k), page, page[7:0] ^ 8'h44, 64, 16);
    end
    while (takes <= 60) @(posedge clk);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    // the models start again with an empty table, as the block does after reset
    tt.delete();
    moves.delete();
    store.delete();
    tt_q.delete();
    foreach (sl_q[s, c]) sl_q[s][c].delete();
    ctx_busy = '{default: 0};
    ack_pend = '{default: 0};
    polls.delete();
    cpls.delete();
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    check(!cpl_valid && !(|op_valid) && !upd_valid && !ren_valid, "outputs active after reset");
    test_concurrent(1);
  endtask

  `include "tb_mig_engine_drain.svh"
  `include "tb_mig_engine_retire.svh"

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "basic";
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    unique case (test)
      "basic":      test_basic();
      "concurrent": test_concurrent(6);
      "held_outputs": test_held_outputs();
      "swap":       test_swap();
      "one_slice":  test_one_slice();
      "victim":     test_victim();
      "bad_arg_full": test_bad_arg_full();
      "bad_arg_color": test_bad_arg_color();
      "errors": begin
        test_errors();
        cpls.delete();
        test_tt_busy();
      end
      "rate":       test_rate(20, 16, 16);
      "rate_reset": test_rate(TOKEN_RATE_RESET, TOKEN_DEPTH_RESET, 12);
      "stop":       test_stop();
      "budget":     test_budget();
      "reset_mid":  test_reset_mid();
      "drain_gap":  test_drain_gap();
      "busy_retire": test_busy_retire();
      "fwd_rate":   test_fwd_rate();
      "victim_retire": test_victim_retire();
      default:      check(0, {"unknown test ", test});
    endcase

    repeat (20) @(posedge clk);
    check(cpl_valid == 0, "completion left over");
    check(checked_cycles > 0 && unknown_cycles == 0, $sformatf(
          "%0d cycles with unknown outputs", unknown_cycles));
    $display("control outputs checked on %0d cycles after reset", checked_cycles);
    if (errors == 0) passed = 1;
    else failed = 1;
    $display("%s: %0d passed, %0d failed", test, passed, failed);
    if (failed != 0) $fatal(1, "failures");
    $finish;
  end

`ifndef TSP_GATE_LEVEL
  // phase trace of context 0 with +PHASES
  always @(posedge clk) begin
    if ($test$plusargs("PHASES") && u_dut.g_ctx[0].u_ctx.phase_q != u_dut.g_ctx[0].u_ctx.phase_d) begin
      $display("[%0d] context 0 %s -> %s", cycle, u_dut.g_ctx[0].u_ctx.phase_q.name(),
               u_dut.g_ctx[0].u_ctx.phase_d.name());
    end
  end
`endif

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("watchdog: %0d cycles", WATCHDOG_CYCLES);
`ifndef TSP_GATE_LEVEL
    $display("  phases %s %s %s %s", u_dut.phase[0].name(), u_dut.phase[1].name(),
             u_dut.phase[2].name(), u_dut.phase[3].name());
`endif
    $display("  %0d moves open, %0d completions", moves.size(), cpls.size());
    foreach (moves[p]) begin
      $display("  page %h ctx %0d lines %0d drained %0d", p, moves[p].ctx, moves[p].lines_done,
               moves[p].drained);
    end
    $display("0 passed, 1 failed");
    $fatal(1, "watchdog");
  end

endmodule
