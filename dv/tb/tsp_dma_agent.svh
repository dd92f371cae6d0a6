// ============================================================================
// tsp_dma_agent.svh : AXI4 master on the I/O slave port
// ============================================================================

class tsp_dma_burst;
  bit                      write;
  logic [IO_AXI_ID_W-1:0]  id;
  logic [PA_W-1:0]         addr;
  logic [7:0]              len;
  logic [2:0]              size = 3'd6;
  logic [1:0]              burst = 2'b01;
  logic [IO_AXI_USER_W-1:0] part;
  // set by a test that keeps every other request of the burst's sets away
  // until its response, so that the model can look it up in order
  bit                      ordered;
  tsp_line_data_t          data[$];
  tsp_byte_mask_t          strb[$];
  // results
  longint                  issued;
  longint                  done_cycle;
  bit                      done;
  logic [1:0]              resp[$];
  tsp_line_data_t          rdata[$];
  tsp_poison_t             ruser[$];
  int unsigned             uid;

  function bit supported();
    return size == 3'd6 && burst == 2'b01 && addr[LINE_OFFSET_W-1:0] == 0 &&
           (addr[PAGE_OFFSET_W-1:LINE_OFFSET_W] + len) < LINES_PER_PAGE;
  endfunction

  function tsp_pa_line_t beat_pa(int unsigned beat);
    return tsp_pa_line_t'(addr >> LINE_OFFSET_W) + tsp_pa_line_t'(beat);
  endfunction
endclass

class tsp_dma_agent;
  virtual tsp_tb_if vif;
  tsp_ref_model     model;
  tsp_data_checker  chk;

  int unsigned  bp_pct;
  bit           check_data = 1'b1;

  tsp_dma_burst aw_todo[$];
  tsp_dma_burst ar_todo[$];
  tsp_dma_burst w_todo[$];
  int unsigned  w_beat;
  tsp_dma_burst b_wait[$];
  tsp_dma_burst r_wait[$];
  int unsigned  r_beat;
  int unsigned  next_uid;

  // sampled
  bit aw_fire, w_fire, ar_fire, b_fire, r_fire;
  logic [IO_AXI_ID_W-1:0] b_id;
  logic [1:0]             b_resp;
  logic [IO_AXI_ID_W-1:0] r_id;
  logic [1:0]             r_resp;
  logic                   r_last;
  tsp_line_data_t         r_data;
  tsp_poison_t            r_user;

  longint unsigned slverr_beats;
  longint unsigned move_bursts;
  longint unsigned move_latency_max;
  bit              w_valid_q;
  // translation-table sets given an uncorrectable entry by the test, until reset
  bit              tt_ue_set[int unsigned];

  function new(virtual tsp_tb_if vif, tsp_ref_model model, tsp_data_checker chk);
    this.vif = vif;
    this.model = model;
    this.chk = chk;
  endfunction

  function void reset();
    aw_todo.delete();
    ar_todo.delete();
    w_todo.delete();
    b_wait.delete();
    r_wait.delete();
    w_beat = 0;
    r_beat = 0;
    w_valid_q = 1'b0;
    tt_ue_set.delete();
  endfunction

  function bit idle();
    return aw_todo.size() == 0 && ar_todo.size() == 0 && w_todo.size() == 0 && b_wait.size() == 0 &&
           r_wait.size() == 0;
  endfunction

  function void push(tsp_dma_burst b);
    b.uid = next_uid++;
    if (b.write) aw_todo.push_back(b);
    else ar_todo.push_back(b);
  endfunction

  function void sample();
    aw_fire = vif.s_awvalid && vif.s_awready;
    w_fire = vif.s_wvalid && vif.s_wready;
    ar_fire = vif.s_arvalid && vif.s_arready;
    b_fire = vif.s_bvalid && vif.s_bready;
    r_fire = vif.s_rvalid && vif.s_rready;
    b_id = vif.s_bid;
    b_resp = vif.s_bresp;
    r_id = vif.s_rid;
    r_resp = vif.s_rresp;
    r_last = vif.s_rlast;
    r_data = vif.s_rdata;
    r_user = vif.s_ruser;
  endfunction

  function void process();
    if (aw_fire) begin
      tsp_dma_burst b;
      b = aw_todo.pop_front();
      b.issued = tsp_log::cycle;
      w_todo.push_back(b);
      b_wait.push_back(b);
      if (b.supported())
        for (int i = 0; i <= b.len; i++) begin
          if (b.ordered) model.io_lookup(b.beat_pa(i), 1'b1, b.strb[i], b.part);
          else model.io_access(b.beat_pa(i));
          chk.dma_write_issued(b.beat_pa(i), b.strb[i], b.data[i], b.uid);
        end
    end
    if (w_fire) begin
      w_beat++;
      if (w_beat > w_todo[0].len) begin
        void'(w_todo.pop_front());
        w_beat = 0;
      end
    end
    if (ar_fire) begin
      tsp_dma_burst b;
      b = ar_todo.pop_front();
      b.issued = tsp_log::cycle;
      r_wait.push_back(b);
      if (b.supported())
        for (int i = 0; i <= b.len; i++)
          if (b.ordered) model.io_lookup(b.beat_pa(i), 1'b0, '0, b.part);
          else model.io_access(b.beat_pa(i));
    end
    if (b_fire) begin
      tsp_dma_burst b;
      if (b_wait.size() == 0) tsp_log::fail("I/O port: B with no write burst open");
      else begin
        b = b_wait.pop_front();
        tsp_log::check(b_id == b.id, $sformatf("I/O port: B id %h, expected %h (acceptance order)", b_id, b.id));
        b.resp.push_back(b_resp);
        b.done = 1'b1;
        b.done_cycle = tsp_log::cycle;
        check_move(b, b_resp, 1'b0);
        if (b.supported())
          for (int i = 0; i <= b.len; i++) chk.dma_write_done(b.beat_pa(i), b.uid, b_resp == 2'b00);
      end
    end
    if (r_fire) begin
      tsp_dma_burst b;
      if (r_wait.size() == 0) tsp_log::fail("I/O port: R with no read burst open");
      else begin
        string why;
        b = r_wait[0];
        tsp_log::check(r_id == b.id, $sformatf("I/O port: R id %h, expected %h (acceptance order)", r_id, b.id));
        tsp_log::check(r_last == (r_beat == b.len), $sformatf("I/O port: RLAST %b on beat %0d of %0d", r_last, r_beat, b.len + 1));
        b.resp.push_back(r_resp);
        check_move(b, r_resp, r_user != '0);
        b.rdata.push_back(r_data);
        b.ruser.push_back(r_user);
        if (r_resp != 2'b00) slverr_beats++;
        if (r_resp == 2'b00 && r_user != '0) tsp_log::fail("I/O port: poisoned beat with RRESP OKAY");
        if (check_data && b.supported() && (r_resp == 2'b00 || r_user != '0)) begin
          if (!chk.check_dma_read(b.beat_pa(r_beat), r_data, r_user, b.issued, why))
            tsp_log::fail($sformatf("I/O read of PA line %h: %s", b.beat_pa(r_beat), why));
          else tsp_log::passed++;
        end
        r_beat++;
        if (r_beat > b.len) begin
          b.done = 1'b1;
          b.done_cycle = tsp_log::cycle;
          void'(r_wait.pop_front());
          r_beat = 0;
        end
      end
    end
  endfunction

  // A burst to a page in a move is delayed, never refused, unless its lookup
  // meets an uncorrectable translation-table entry.
  local function void check_move(tsp_dma_burst b, logic [1:0] resp, bit poisoned);
    tsp_ref_move m;
    if (!b.supported()) return;
    if (tt_ue_set.exists(model.tt_set_of(pa_page(b.beat_pa(0))))) return;
    m = model.move_for(b.beat_pa(0), b.issued, tsp_log::cycle);
    if (m == null) return;
    if (b.resp.size() == 1) begin
      move_bursts++;
      if (tsp_log::cycle - b.issued > move_latency_max) move_latency_max = tsp_log::cycle - b.issued;
    end
    if (!poisoned && model.part_allowed(b.part, model.current_color(b.beat_pa(0))))
      tsp_log::check(resp == 2'b00, $sformatf("I/O %s burst id %h to PA %h got %0d during the %s", b.write ? "write" : "read",
                                             b.id, b.addr, resp, m.describe()));
  endfunction

  function void drive();
    vif.s_awvalid = aw_todo.size() > 0;
    if (aw_todo.size() > 0) begin
      vif.s_awid = aw_todo[0].id;
      vif.s_awaddr = aw_todo[0].addr;
      vif.s_awlen = aw_todo[0].len;
      vif.s_awsize = aw_todo[0].size;
      vif.s_awburst = aw_todo[0].burst;
      vif.s_awuser = aw_todo[0].part;
    end
    // W valid, once raised, stays up until the beat is taken
    if (!(w_valid_q && !w_fire)) w_valid_q = w_todo.size() > 0 && !(bp_pct != 0 && $urandom_range(99) < bp_pct);
    vif.s_wvalid = w_valid_q;
    if (w_todo.size() > 0) begin
      vif.s_wdata = w_todo[0].data[w_beat];
      vif.s_wstrb = w_todo[0].strb[w_beat];
      vif.s_wlast = (w_beat == w_todo[0].len);
    end
    vif.s_arvalid = ar_todo.size() > 0;
    if (ar_todo.size() > 0) begin
      vif.s_arid = ar_todo[0].id;
      vif.s_araddr = ar_todo[0].addr;
      vif.s_arlen = ar_todo[0].len;
      vif.s_arsize = ar_todo[0].size;
      vif.s_arburst = ar_todo[0].burst;
      vif.s_aruser = ar_todo[0].part;
    end
    vif.s_bready = !(bp_pct != 0 && $urandom_range(99) < bp_pct);
    vif.s_rready = !(bp_pct != 0 && $urandom_range(99) < bp_pct);
  endfunction

  function void drive_idle();
    w_valid_q = 1'b0;
    vif.s_awvalid = 1'b0;
    vif.s_wvalid = 1'b0;
    vif.s_arvalid = 1'b0;
    vif.s_bready = 1'b0;
    vif.s_rready = 1'b0;
    vif.s_awid = '0;
    vif.s_awaddr = '0;
    vif.s_awlen = '0;
    vif.s_awsize = '0;
    vif.s_awburst = '0;
    vif.s_awuser = '0;
    vif.s_wdata = '0;
    vif.s_wstrb = '0;
    vif.s_wlast = '0;
    vif.s_arid = '0;
    vif.s_araddr = '0;
    vif.s_arlen = '0;
    vif.s_arsize = '0;
    vif.s_arburst = '0;
    vif.s_aruser = '0;
  endfunction
endclass
