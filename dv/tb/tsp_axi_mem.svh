// ============================================================================
// tsp_axi_mem.svh : memory behind the four AXI4 master ports
// ============================================================================

typedef struct {
  logic [MEM_AXI_ID_W-1:0] id;
  tsp_pa_line_t            pa;
  longint                  at;
  bit                      err;
} tsp_mem_rd_t;

typedef struct {
  logic [MEM_AXI_ID_W-1:0] id;
  tsp_pa_line_t            pa;
} tsp_mem_aw_t;

typedef struct {
  tsp_line_data_t  data;
  tsp_byte_mask_t  strb;
  tsp_poison_t     user;
  bit              last;
} tsp_mem_w_t;

typedef struct {
  logic [MEM_AXI_ID_W-1:0] id;
  tsp_pa_line_t            pa;
  longint                  at;
  bit                      err;
} tsp_mem_b_t;

class tsp_axi_mem;
  virtual tsp_tb_if vif;
  tsp_ref_model     model;
  tsp_data_checker  chk;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  int unsigned latency  = 58;
  int unsigned jitter   = 8;
  int unsigned ar_bp_pct;
  int unsigned aw_bp_pct;
  int unsigned w_bp_pct;
  bit          check_expected = 1'b1;

  // --------------------------------------------------------------------------
  // Contents and error plans
  // --------------------------------------------------------------------------
  tsp_line_data_t mem[u64_t];
  tsp_poison_t    mem_poison[u64_t];
  int unsigned    rd_err[u64_t];
  int unsigned    wr_err[u64_t];
  bit             rd_hold[u64_t];      // reads of these PA lines are not answered until cleared
  bit             b_hold;              // no write is answered while set

  // --------------------------------------------------------------------------
  // Transactions
  // --------------------------------------------------------------------------
  tsp_mem_rd_t rd_q[NUM_MEM_PORTS][$];
  tsp_mem_aw_t aw_q[NUM_MEM_PORTS][$];
  tsp_mem_w_t  w_q[NUM_MEM_PORTS][$];
  tsp_mem_b_t  b_q[NUM_MEM_PORTS][$];
  int unsigned wr_open[u64_t];
  bit          r_valid[NUM_MEM_PORTS];
  int unsigned r_index[NUM_MEM_PORTS];
  bit          b_valid[NUM_MEM_PORTS];
  int unsigned b_index[NUM_MEM_PORTS];
  bit          ar_ready[NUM_MEM_PORTS];
  bit          aw_ready[NUM_MEM_PORTS];
  bit          w_ready[NUM_MEM_PORTS];

  // sampled
  bit          ar_fire[NUM_MEM_PORTS];
  bit          aw_fire[NUM_MEM_PORTS];
  bit          w_fire[NUM_MEM_PORTS];
  bit          r_fire[NUM_MEM_PORTS];
  bit          b_fire[NUM_MEM_PORTS];
  bit          any_valid_s;
  tsp_mem_aw_t ar_s[NUM_MEM_PORTS];
  tsp_mem_aw_t aw_s[NUM_MEM_PORTS];
  tsp_mem_w_t  w_s[NUM_MEM_PORTS];
  bit          r_not_taken[NUM_MEM_PORTS];
  bit          b_not_taken[NUM_MEM_PORTS];

  // statistics
  longint unsigned reads[NUM_MEM_PORTS];
  longint unsigned writes[NUM_MEM_PORTS];
  int unsigned     max_in_flight[NUM_MEM_PORTS];
  longint unsigned in_flight_sum[NUM_MEM_PORTS];
  longint unsigned stat_cycles;
  longint unsigned page_reads[u64_t];
  longint unsigned page_writes[u64_t];
  tsp_pa_line_t    read_log[$];
  bit              log_reads;

  function new(virtual tsp_tb_if vif, tsp_ref_model model, tsp_data_checker chk);
    this.vif = vif;
    this.model = model;
    this.chk = chk;
  endfunction

  // The memory forgets transfers in flight; its contents stay.
  function void reset();
    foreach (rd_q[p]) begin
      rd_q[p].delete();
      aw_q[p].delete();
      w_q[p].delete();
      b_q[p].delete();
      r_valid[p] = 1'b0;
      b_valid[p] = 1'b0;
      ar_fire[p] = 1'b0;
      aw_fire[p] = 1'b0;
      w_fire[p] = 1'b0;
      r_fire[p] = 1'b0;
      b_fire[p] = 1'b0;
    end
    wr_open.delete();
  endfunction

  function tsp_line_data_t peek(tsp_pa_line_t pa, output tsp_poison_t poison);
    u64_t k;
    k = pa_key(pa);
    poison = mem_poison.exists(k) ? mem_poison[k] : '0;
    return mem.exists(k) ? mem[k] : initial_line(pa);
  endfunction

  function void clear_stats();
    foreach (reads[p]) begin
      reads[p] = 0;
      writes[p] = 0;
      max_in_flight[p] = 0;
      in_flight_sum[p] = 0;
    end
    stat_cycles = 0;
  endfunction

  function bit idle();
    foreach (rd_q[p]) if (rd_q[p].size() || aw_q[p].size() || w_q[p].size() || b_q[p].size()) return 1'b0;
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Clock edge
  // --------------------------------------------------------------------------
  function void sample();
    any_valid_s = 1'b0;
    for (int p = 0; p < NUM_MEM_PORTS; p++) begin
      ar_fire[p] = vif.m_arvalid[p] && vif.m_arready[p];
      aw_fire[p] = vif.m_awvalid[p] && vif.m_awready[p];
      w_fire[p] = vif.m_wvalid[p] && vif.m_wready[p];
      r_fire[p] = vif.m_rvalid[p] && vif.m_rready[p];
      b_fire[p] = vif.m_bvalid[p] && vif.m_bready[p];
      r_not_taken[p] = vif.m_rvalid[p] && !vif.m_rready[p];
      b_not_taken[p] = vif.m_bvalid[p] && !vif.m_bready[p];
      if (vif.m_arvalid[p] || vif.m_awvalid[p] || vif.m_wvalid[p]) any_valid_s = 1'b1;
      if (ar_fire[p]) begin
        ar_s[p].id = vif.m_arid[p];
        ar_s[p].pa = tsp_pa_line_t'(vif.m_araddr[p] >> LINE_OFFSET_W);
        check_attr(p, "AR", vif.m_araddr[p], vif.m_arlen[p], vif.m_arsize[p], vif.m_arburst[p],
                   vif.m_arcache[p], vif.m_arprot[p], vif.m_arqos[p], vif.m_arid[p]);
      end
      if (aw_fire[p]) begin
        aw_s[p].id = vif.m_awid[p];
        aw_s[p].pa = tsp_pa_line_t'(vif.m_awaddr[p] >> LINE_OFFSET_W);
        check_attr(p, "AW", vif.m_awaddr[p], vif.m_awlen[p], vif.m_awsize[p], vif.m_awburst[p],
                   vif.m_awcache[p], vif.m_awprot[p], vif.m_awqos[p], vif.m_awid[p]);
      end
      if (w_fire[p]) begin
        w_s[p].data = vif.m_wdata[p];
        w_s[p].strb = vif.m_wstrb[p];
        w_s[p].user = vif.m_wuser[p];
        w_s[p].last = vif.m_wlast[p];
      end
    end
  endfunction

  local function void check_attr(int p, string ch, logic [PA_W-1:0] addr, logic [7:0] len, logic [2:0] size,
                                 logic [1:0] burst, logic [3:0] cache, logic [2:0] prot, logic [3:0] qos,
                                 logic [MEM_AXI_ID_W-1:0] id);
    tsp_pa_line_t pa;
    int unsigned  slice;
    pa = tsp_pa_line_t'(addr >> LINE_OFFSET_W);
    slice = model.home_slice(pa);
    tsp_log::check(addr[LINE_OFFSET_W-1:0] == 0 && len == 0 && size == 3'd6 && burst == 2'b01 &&
                   cache == 4'b0011 && prot == 3'b000 && qos == 4'd0,
                   $sformatf("port %0d %s attributes: addr %h len %0d size %0d burst %0d cache %b prot %b qos %0d",
                             p, ch, addr, len, size, burst, cache, prot, qos));
    // a page that has moved may be written or read by its old or new home
    slice = p * SLICES_PER_PORT + int'(id[MEM_AXI_ID_W-1 -: SLICE_IN_PORT_W]);
    tsp_log::check(model.home_ok(pa, slice),
                   $sformatf("port %0d %s id %h for PA %h: slice %0d, home %0d", p, ch, id, addr, slice, model.home_slice(pa)));
  endfunction

  // --------------------------------------------------------------------------
  // Transfers
  // --------------------------------------------------------------------------
  function void process();
    for (int p = 0; p < NUM_MEM_PORTS; p++) begin
      if (r_not_taken[p]) tsp_log::fail($sformatf("port %0d: R not accepted", p));
      if (b_not_taken[p]) tsp_log::fail($sformatf("port %0d: B not accepted", p));
      if (r_fire[p]) begin
        rd_q[p].delete(r_index[p]);
        r_valid[p] = 1'b0;
      end
      if (b_fire[p]) begin
        u64_t k;
        k = pa_key(b_q[p][b_index[p]].pa);
        if (wr_open.exists(k) && wr_open[k] > 0) wr_open[k]--;
        b_q[p].delete(b_index[p]);
        b_valid[p] = 1'b0;
      end
      if (ar_fire[p]) begin
        tsp_mem_rd_t r;
        u64_t k;
        k = pa_key(ar_s[p].pa);
        reads[p]++;
        page_reads[pa_page(ar_s[p].pa)]++;
        if (log_reads) read_log.push_back(ar_s[p].pa);
        if (wr_open.exists(k) && wr_open[k] > 0)
          tsp_log::fail($sformatf("port %0d: read of PA line %h while its write has no response", p, ar_s[p].pa));
        if (check_expected && !model.mem_read(ar_s[p].pa))
          tsp_log::fail($sformatf("port %0d: unexpected read of PA line %h (a hit, or a second read)", p, ar_s[p].pa));
        for (int i = 0; i < rd_q[p].size(); i++)
          if (rd_q[p][i].id == ar_s[p].id) tsp_log::fail($sformatf("port %0d: read id %h reused while open", p, ar_s[p].id));
        r.id = ar_s[p].id;
        r.pa = ar_s[p].pa;
        r.at = tsp_log::cycle + latency + (jitter != 0 ? $urandom_range(jitter) : 0);
        r.err = 1'b0;
        if (rd_err.exists(k) && rd_err[k] > 0) begin
          rd_err[k]--;
          r.err = 1'b1;
        end
        rd_q[p].push_back(r);
      end
      if (aw_fire[p]) begin
        aw_q[p].push_back(aw_s[p]);
        wr_open[pa_key(aw_s[p].pa)]++;
      end
      if (w_fire[p]) w_q[p].push_back(w_s[p]);
      while (aw_q[p].size() > 0 && w_q[p].size() > 0) begin
        tsp_mem_aw_t a;
        tsp_mem_w_t  w;
        tsp_mem_b_t  b;
        string       why;
        u64_t        k;
        a = aw_q[p].pop_front();
        w = w_q[p].pop_front();
        k = pa_key(a.pa);
        writes[p]++;
        page_writes[pa_page(a.pa)]++;
        tsp_log::check(w.strb == '1 && w.last, $sformatf("port %0d: write of %h strb %h last %b", p, a.pa, w.strb, w.last));
        if (check_expected && !model.mem_write(a.pa))
          tsp_log::fail($sformatf("port %0d: unexpected write of PA line %h", p, a.pa));
        if (!chk.check_mem_write(a.pa, w.data, w.user, why))
          tsp_log::fail($sformatf("port %0d: write of PA line %h: %s", p, a.pa, why));
        else tsp_log::passed++;
        b.id = a.id;
        b.pa = a.pa;
        b.at = tsp_log::cycle + latency / 2 + (jitter != 0 ? $urandom_range(jitter) : 0);
        b.err = 1'b0;
        if (wr_err.exists(k) && wr_err[k] > 0) begin
          wr_err[k]--;
          b.err = 1'b1;
        end else begin
          mem[k] = w.data;
          mem_poison[k] = w.user;
        end
        b_q[p].push_back(b);
      end
      if (rd_q[p].size() > max_in_flight[p]) max_in_flight[p] = rd_q[p].size();
      in_flight_sum[p] += rd_q[p].size();
    end
    stat_cycles++;
  endfunction

  function void drive();
    for (int p = 0; p < NUM_MEM_PORTS; p++) begin
      if (!r_valid[p]) begin
        longint best;
        best = -1;
        for (int i = 0; i < rd_q[p].size(); i++)
          if (rd_q[p][i].at <= tsp_log::cycle && !rd_hold.exists(pa_key(rd_q[p][i].pa)) && (best < 0 || rd_q[p][i].at < rd_q[p][best].at)) best = i;
        if (best >= 0) begin
          tsp_poison_t poison;
          tsp_line_data_t data;
          r_valid[p] = 1'b1;
          r_index[p] = best;
          data = peek(rd_q[p][best].pa, poison);
          vif.m_rid[p] = rd_q[p][best].id;
          vif.m_rdata[p] = rd_q[p][best].err ? '0 : data;
          vif.m_ruser[p] = rd_q[p][best].err ? '0 : poison;
          vif.m_rresp[p] = rd_q[p][best].err ? 2'b10 : 2'b00;
          vif.m_rlast[p] = 1'b1;
        end
      end
      if (!b_valid[p] && !b_hold) begin
        for (int i = 0; i < b_q[p].size(); i++)
          if (b_q[p][i].at <= tsp_log::cycle) begin
            b_valid[p] = 1'b1;
            b_index[p] = i;
            vif.m_bid[p] = b_q[p][i].id;
            vif.m_bresp[p] = b_q[p][i].err ? 2'b10 : 2'b00;
            break;
          end
      end
      ar_ready[p] = !(ar_bp_pct != 0 && $urandom_range(99) < ar_bp_pct);
      aw_ready[p] = !(aw_bp_pct != 0 && $urandom_range(99) < aw_bp_pct);
      w_ready[p] = !(w_bp_pct != 0 && $urandom_range(99) < w_bp_pct);
      vif.m_rvalid[p] = r_valid[p];
      vif.m_bvalid[p] = b_valid[p];
      vif.m_arready[p] = ar_ready[p];
      vif.m_awready[p] = aw_ready[p];
      vif.m_wready[p] = w_ready[p];
    end
  endfunction

  function void drive_idle();
    vif.m_rvalid = '0;
    vif.m_bvalid = '0;
    vif.m_arready = '0;
    vif.m_awready = '0;
    vif.m_wready = '0;
    vif.m_rid = '0;
    vif.m_rdata = '0;
    vif.m_rresp = '0;
    vif.m_rlast = '0;
    vif.m_ruser = '0;
    vif.m_bid = '0;
    vif.m_bresp = '0;
  endfunction
endclass
