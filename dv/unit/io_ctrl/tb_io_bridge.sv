// ============================================================================
// tb_io_bridge.sv : I/O bridge unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb;

  import tsp_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Names as the specification writes them
  // ==========================================================================

  // name = {PA[19:12], PA[47:20], color, PA[11:6]} for the line bits [55:6]
  function automatic logic [49:0] spec_name(logic [41:0] pa_line, logic [7:0] color);
    logic [55:0] name;
    logic [47:0] pa;
    pa = {pa_line, 6'd0};
    name = {pa[19:12], pa[47:20], color, pa[11:0]};
    return name[55:6];
  endfunction

  function automatic logic [41:0] spec_pa(logic [49:0] line);
    logic [55:0] name;
    logic [47:0] pa;
    name = {line, 6'd0};
    pa = {name[47:20], name[55:48], name[11:0]};
    return pa[47:6];
  endfunction

  function automatic logic [511:0] init_data(logic [41:0] pa_line);
    logic [511:0] d;
    for (int w = 0; w < 8; w++) begin
      d[w*64+:64] = {pa_line[31:0], 24'h5a5a00, 8'(w)};
    end
    return d;
  endfunction

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                                 awvalid = 0;
  logic                                 awready;
  logic        [                   7:0] awid = 0;
  logic        [                  47:0] awaddr = 0;
  logic        [                   7:0] awlen = 0;
  logic        [                   2:0] awsize = 0;
  logic        [                   1:0] awburst = 0;
  logic        [                   3:0] awuser = 0;
  logic                                 wvalid = 0;
  logic                                 wready;
  logic        [                 511:0] wdata = 0;
  logic        [                  63:0] wstrb = 0;
  logic                                 wlast = 0;
  logic                                 bvalid;
  logic                                 bready = 0;
  logic        [                   7:0] bid;
  logic        [                   1:0] bresp;
  logic                                 arvalid = 0;
  logic                                 arready;
  logic        [                   7:0] arid = 0;
  logic        [                  47:0] araddr = 0;
  logic        [                   7:0] arlen = 0;
  logic        [                   2:0] arsize = 0;
  logic        [                   1:0] arburst = 0;
  logic        [                   3:0] aruser = 0;
  logic                                 rvalid;
  logic                                 rready = 0;
  logic        [                   7:0] rid;
  logic        [                 511:0] rdata;
  logic        [                   1:0] rresp;
  logic                                 rlast;
  logic        [                   7:0] ruser;
  logic                                 tt_req_valid;
  logic                                 tt_req_ready = 0;
  tsp_pa_page_t                         tt_req_page;
  logic                                 tt_rsp_valid = 0;
  logic                                 tt_rsp_moving = 0;
  logic                                 tt_rsp_err = 0;
  tsp_color_t                           tt_rsp_color = 0;
  logic        [        NUM_SLICES-1:0] req_valid;
  logic        [        NUM_SLICES-1:0] req_ready = '0;
  tsp_io_req_t [        NUM_SLICES-1:0] req;
  logic        [        NUM_SLICES-1:0] rsp_valid = '0;
  logic        [        NUM_SLICES-1:0] rsp_ready;
  tsp_io_rsp_t [        NUM_SLICES-1:0] rsp = '0;
  logic                                 fault_valid;
  logic                                 fault_ready = 0;
  tsp_fault_t                           fault;
  logic                                 rename_valid = 0;
  logic                                 rename_ready;
  logic        [                   3:0] rename_slice = 0;
  logic        [                   1:0] rename_ctx = 0;
  logic        [                   3:0] rename_ack;

  tsp_io_bridge u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .init_done_i    (init_done),
      .s_axi_awvalid_i(awvalid),
      .s_axi_awready_o(awready),
      .s_axi_awid_i   (awid),
      .s_axi_awaddr_i (awaddr),
      .s_axi_awlen_i  (awlen),
      .s_axi_awsize_i (awsize),
      .s_axi_awburst_i(awburst),
      .s_axi_awuser_i (awuser),
      .s_axi_wvalid_i (wvalid),
      .s_axi_wready_o (wready),
      .s_axi_wdata_i  (wdata),
      .s_axi_wstrb_i  (wstrb),
      .s_axi_wlast_i  (wlast),
      .s_axi_bvalid_o (bvalid),
      .s_axi_bready_i (bready),
      .s_axi_bid_o    (bid),
      .s_axi_bresp_o  (bresp),
      .s_axi_arvalid_i(arvalid),
      .s_axi_arready_o(arready),
      .s_axi_arid_i   (arid),
      .s_axi_araddr_i (araddr),
      .s_axi_arlen_i  (arlen),
      .s_axi_arsize_i (arsize),
      .s_axi_arburst_i(arburst),
      .s_axi_aruser_i (aruser),
      .s_axi_rvalid_o (rvalid),
      .s_axi_rready_i (rready),
      .s_axi_rid_o    (rid),
      .s_axi_rdata_o  (rdata),
      .s_axi_rresp_o  (rresp),
      .s_axi_rlast_o  (rlast),
      .s_axi_ruser_o  (ruser),
      .tt_req_valid_o (tt_req_valid),
      .tt_req_ready_i (tt_req_ready),
      .tt_req_page_o  (tt_req_page),
      .tt_rsp_valid_i (tt_rsp_valid),
      .tt_rsp_moving_i(tt_rsp_moving),
      .tt_rsp_err_i   (tt_rsp_err),
      .tt_rsp_color_i (tt_rsp_color),
      .rename_valid_i (rename_valid),
      .rename_ready_o (rename_ready),
      .rename_slice_i (rename_slice),
      .rename_ctx_i   (rename_ctx),
      .rename_ack_o   (rename_ack),
      .io_req_valid_o (req_valid),
      .io_req_ready_i (req_ready),
      .io_req_o       (req),
      .io_rsp_valid_i (rsp_valid),
      .io_rsp_ready_o (rsp_ready),
      .io_rsp_i       (rsp),
      .fault_valid_o  (fault_valid),
      .fault_ready_i  (fault_ready),
      .fault_o        (fault)
  );

  // ==========================================================================
  // Results
  // ==========================================================================

  int passed = 0;
  int failed = 0;
  int case_errors = 0;
  string case_name = "";

  task automatic check(bit ok, string what);
    if (!ok) begin
      case_errors++;
      $display("[%0d] FAIL %s: %s", cycle, case_name, what);
    end
  endtask

  task automatic begin_case(string name);
    case_name = name;
    case_errors = 0;
  endtask

  task automatic end_case();
    if (case_errors == 0) begin
      passed++;
      $display("PASS %s", case_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", case_name, case_errors);
    end
  endtask

  // ==========================================================================
  // Knobs of the responders
  // ==========================================================================

  int unsigned slice_ready_pct = 80;
  bit [NUM_SLICES-1:0] slice_stall = '0;
  int unsigned slice_min_lat = 2;
  int unsigned slice_max_lat = 12;
  int unsigned retry_pct = 0;
  int unsigned axi_ready_pct = 80;
  bit hold_r = 0;
  int unsigned tt_ready_pct = 80;
  bit [15:0] deny_part = '0;
  logic [7:0] poison_map[logic [41:0]];
  bit memerr_map[logic [41:0]];
  logic [7:0] moved_color[logic [35:0]];
  int moving_left[logic [35:0]];
  // pages whose translation-table set is uncorrectable
  bit tt_damaged[logic [35:0]];
  int lookups[logic [35:0]];
  // one line answered with Retry while its page starts a move to move_to_color
  bit move_armed = 0;
  logic [41:0] move_on_pa;
  logic [7:0] move_to_color;
  int move_moving_lookups = 2;
  // old color of a moved page, whose stale names a slice answers with Retry
  logic [7:0] stale_color[logic [35:0]];
  // one line answered with Retry while its page's set turns uncorrectable
  bit damage_armed = 0;
  logic [41:0] damage_on_pa;

  // ==========================================================================
  // Translation table responder
  // ==========================================================================

  typedef struct {
    longint unsigned due;
    logic [35:0]     page;
  } tt_pend_t;
  tt_pend_t tt_q[$];

  always @(posedge clk) begin
    tt_rsp_valid <= 1'b0;
    if (tt_req_valid && tt_req_ready) begin
      tt_pend_t p;
      p.due  = cycle + 1 + longint'($urandom_range(0, 3));
      if (tt_q.size() > 0 && p.due < tt_q[$].due) p.due = tt_q[$].due;
      p.page = tt_req_page;
      tt_q.push_back(p);
      lookups[tt_req_page] = lookups.exists(tt_req_page) ? lookups[tt_req_page] + 1 : 1;
    end
    if (tt_q.size() > 0 && tt_q[0].due <= cycle) begin
      tt_pend_t p;
      p = tt_q.pop_front();
      tt_rsp_valid <= 1'b1;
      tt_rsp_err   <= 1'b0;
      if (tt_damaged.exists(p.page)) begin
        tt_rsp_err    <= 1'b1;
        tt_rsp_moving <= 1'b0;
        tt_rsp_color  <= '0;
      end else if (moving_left.exists(p.page) && moving_left[p.page] > 0) begin
        moving_left[p.page] = moving_left[p.page] - 1;
        tt_rsp_moving <= 1'b1;
        tt_rsp_color  <= $urandom;
      end else begin
        tt_rsp_moving <= 1'b0;
        tt_rsp_color  <= moved_color.exists(p.page) ? moved_color[p.page] : p.page[7:0];
      end
    end
    tt_req_ready <= ($urandom_range(0, 99) < tt_ready_pct);
  end

  // ==========================================================================
  // Slice responders
  // ==========================================================================

  typedef struct {
    longint unsigned due;
    tsp_io_rsp_t     rsp;
    logic [41:0]     pa;
  } sl_pend_t;

  sl_pend_t        sl_q[NUM_SLICES][$];
  logic [511:0]    mem[logic [41:0]];
  int              busy_line[logic [41:0]];
  int              retry_tag[logic [41:0]];
  logic [511:0]    retry_data[logic [41:0]];
  logic [63:0]     retry_strb[logic [41:0]];
  int              inflight = 0;
  int              max_inflight = 0;
  int              requests_seen = 0;
  int              writes_seen = 0;
  int              retries_given = 0;
  int              resends_seen = 0;
  logic [63:0]     strb_log[$];
  logic [49:0]     name_log[$];
  bit              rsp_busy[NUM_SLICES];
  bit              pend_pa[NUM_SLICES][logic [41:0]];
  logic [41:0]     rsp_pa[NUM_SLICES];

  function automatic logic [511:0] line_of(logic [41:0] pa);
    return mem.exists(pa) ? mem[pa] : init_data(pa);
  endfunction

  function automatic logic [511:0] merge(logic [511:0] old, logic [511:0] data, logic [63:0] strb);
    logic [511:0] r;
    r = old;
    for (int b = 0; b < 64; b++) begin
      if (strb[b]) r[b*8+:8] = data[b*8+:8];
    end
    return r;
  endfunction

  always @(posedge clk) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      // response taken
      if (rsp_valid[s] && rsp_ready[s]) begin
        rsp_valid[s] <= 1'b0;
        rsp_busy[s] = 1'b0;
        busy_line.delete(rsp_pa[s]);
        pend_pa[s].delete(rsp_pa[s]);
        inflight--;
      end

      // request arrives
      if (req_valid[s] && req_ready[s]) begin
        sl_pend_t    p;
        logic [41:0] pa;
        logic [35:0] page;
        logic [7:0]  color;
        bit          stale;
        pa    = spec_pa(req[s].line);
        page  = pa[41:6];
        color = moved_color.exists(page) ? moved_color[page] : page[7:0];
        requests_seen++;
        stale = stale_color.exists(page) && !retry_tag.exists(pa) &&
                (req[s].line == spec_name(pa, stale_color[page]));
        check(stale || req[s].line == spec_name(pa, color), $sformatf(
              "name %h for PA line %h, color %h", req[s].line, pa, color));
        check(req[s].line[13:10] == 4'(s), $sformatf("line %h sent to slice %0d", req[s].line, s));
        check(!busy_line.exists(pa), $sformatf("second request for line %h while one is open", pa));
        if (retry_tag.exists(pa)) begin
          resends_seen++;
          check(req[s].tag == 6'(retry_tag[pa]), $sformatf("line %h: a new request before the resend", pa));
          if (req[s].write) begin
            check(req[s].data == retry_data[pa] && req[s].strb == retry_strb[pa],
                  $sformatf("line %h: resend carries other data", pa));
          end
          retry_tag.delete(pa);
        end
        busy_line[pa] = 1;
        inflight++;
        if (inflight > max_inflight) max_inflight = inflight;
        if (req[s].write) begin
          writes_seen++;
          strb_log.push_back(req[s].strb);
        end else begin
          check(req[s].strb == '0, "read carries a byte mask");
        end
        name_log.push_back(req[s].line);
        p.pa         = pa;
        p.due        = cycle + longint'($urandom_range(slice_min_lat, slice_max_lat));
        p.rsp.tag    = req[s].tag;
        p.rsp.poison = '0;
        p.rsp.data   = '0;
        pend_pa[s][pa] = 1;
        if (damage_armed && pa == damage_on_pa) begin
          damage_armed = 0;
          tt_damaged[page] = 1'b1;
          p.rsp.status = IO_RSP_RETRY;
          retries_given++;
          retry_tag[pa]  = int'(req[s].tag);
          retry_data[pa] = req[s].data;
          retry_strb[pa] = req[s].strb;
        end else if (stale || (move_armed && pa == move_on_pa)) begin
          if (!stale) begin
            stale_color[page] = color;
            moved_color[page] = move_to_color;
            moving_left[page] = move_moving_lookups;
          end
          move_armed = 0;
          p.rsp.status = IO_RSP_RETRY;
          retries_given++;
          retry_tag[pa] = int'(req[s].tag);
          retry_data[pa] = req[s].data;
          retry_strb[pa] = req[s].strb;
        end else if ($urandom_range(0, 99) < retry_pct) begin
          p.rsp.status = IO_RSP_RETRY;
          retries_given++;
          retry_tag[pa]  = int'(req[s].tag);
          retry_data[pa] = req[s].data;
          retry_strb[pa] = req[s].strb;
        end else if (deny_part[req[s].part]) begin
          p.rsp.status = IO_RSP_DENIED;
        end else if (memerr_map.exists(pa)) begin
          p.rsp.status = IO_RSP_MEMERR;
        end else begin
          p.rsp.status = IO_RSP_OKAY;
          if (req[s].write) begin
            mem[pa] = merge(line_of(pa), req[s].data, req[s].strb);
          end else begin
            p.rsp.data   = line_of(pa);
            p.rsp.poison = poison_map.exists(pa) ? poison_map[pa] : 8'h00;
          end
        end
        sl_q[s].push_back(p);
      end

      // pick any due response, out of order
      if (!rsp_busy[s]) begin
        int pick;
        pick = -1;
        for (int i = 0; i < sl_q[s].size(); i++) begin
          if (sl_q[s][i].due <= cycle && (pick < 0 || $urandom_range(0, 1) == 1)) pick = i;
        end
        if (pick >= 0) begin
          rsp[s]       <= sl_q[s][pick].rsp;
          rsp_valid[s] <= 1'b1;
          rsp_busy[s] = 1'b1;
          rsp_pa[s] = sl_q[s][pick].pa;
          sl_q[s].delete(pick);
        end
      end
      req_ready[s] <= init_done && !slice_stall[s] && ($urandom_range(0, 99) < slice_ready_pct);
    end
  end

  // ==========================================================================
  // Offers to the slices
  // ==========================================================================

  // An offer that is not taken must be offered again with every field as it
  // was, data and strobes included, and a read carries no data.
  tsp_io_req_t held_req      [NUM_SLICES];
  bit          held_wait     [NUM_SLICES];
  int          held_checks = 0;

  always @(posedge clk) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (rst_n && held_wait[s]) begin
        held_checks++;
        check(req_valid[s], $sformatf("offer to slice %0d withdrawn while it waited", s));
        check(req[s] == held_req[s], $sformatf(
              "offer to slice %0d changed while it waited: write %0d tag %h line %h data %s strb %s",
              s, req[s].write, req[s].tag, req[s].line,
              req[s].data == held_req[s].data ? "held" : "changed",
              req[s].strb == held_req[s].strb ? "held" : "changed"));
      end
      if (rst_n && req_valid[s] && !req[s].write) begin
        check(req[s].data == '0 && req[s].strb == '0, $sformatf(
              "read offer to slice %0d carries data or a byte mask", s));
      end
      held_wait[s] = rst_n && req_valid[s] && !req_ready[s];
      held_req[s]  = req[s];
    end
  end

  // ==========================================================================
  // AXI master
  // ==========================================================================

  typedef struct {
    logic [7:0]  id;
    logic [47:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic [3:0]  user;
  } ax_t;

  typedef struct {
    logic [511:0] data;
    logic [63:0]  strb;
    logic         last;
  } w_t;

  typedef struct {
    logic [7:0]   id;
    logic [1:0]   resp;
  } b_t;

  typedef struct {
    logic [7:0]   id;
    logic [511:0] data;
    logic [1:0]   resp;
    logic         last;
    logic [7:0]   user;
  } r_t;

  ax_t aw_q[$];
  ax_t ar_q[$];
  w_t  w_q[$];
  b_t  exp_b[$];
  r_t  exp_r[$];
  int  b_seen = 0;
  int  r_seen = 0;
  tsp_fault_t faults[$];

  always @(posedge clk) begin
    bit free;
    free = !awvalid || awready;
    if (awvalid && awready) void'(aw_q.pop_front());
    if (free) begin
      if (aw_q.size() > 0 && $urandom_range(0, 99) < axi_ready_pct) begin
        ax_t a;
        a = aw_q[0];
        awvalid <= 1'b1;
        {awid, awaddr, awlen, awsize, awburst, awuser} <= {a.id, a.addr, a.len, a.size, a.burst, a.user};
      end else begin
        awvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    bit free;
    free = !arvalid || arready;
    if (arvalid && arready) void'(ar_q.pop_front());
    if (free) begin
      if (ar_q.size() > 0 && $urandom_range(0, 99) < axi_ready_pct) begin
        ax_t a;
        a = ar_q[0];
        arvalid <= 1'b1;
        {arid, araddr, arlen, arsize, arburst, aruser} <= {a.id, a.addr, a.len, a.size, a.burst, a.user};
      end else begin
        arvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    bit free;
    free = !wvalid || wready;
    if (wvalid && wready) void'(w_q.pop_front());
    if (free) begin
      if (w_q.size() > 0 && $urandom_range(0, 99) < axi_ready_pct) begin
        w_t w;
        w = w_q[0];
        wvalid <= 1'b1;
        {wdata, wstrb, wlast} <= {w.data, w.strb, w.last};
      end else begin
        wvalid <= 1'b0;
      end
    end
  end

  // a watched write burst must have every line completed before its B
  bit          b_watch = 0;
  logic [7:0]  b_watch_id;
  logic [47:0] b_watch_addr;
  logic [7:0]  b_watch_len;

  always @(posedge clk) begin
    if (bvalid && bready && b_watch && bid == b_watch_id) begin
      check(lines_logged(b_watch_addr[47:12]) == int'(b_watch_len) + 1 &&
            !page_open(b_watch_addr[47:12]),
            $sformatf("B for id %h before its %0d lines completed", bid, int'(b_watch_len) + 1));
      b_watch = 0;
    end
    if (bvalid && bready) begin
      b_seen++;
      if (exp_b.size() == 0) begin
        check(0, "unexpected B");
      end else begin
        b_t e;
        e = exp_b.pop_front();
        check(bid == e.id && bresp == e.resp, $sformatf("B id %h resp %0d, expected id %h resp %0d",
                                                       bid, bresp, e.id, e.resp));
      end
    end
    if (rvalid && rready) begin
      r_seen++;
      if (exp_r.size() == 0) begin
        check(0, "unexpected R");
      end else begin
        r_t e;
        e = exp_r.pop_front();
        check(rid == e.id && rresp == e.resp && rlast == e.last && ruser == e.user,
              $sformatf("R id %h resp %0d last %0d user %h, expected id %h resp %0d last %0d user %h",
                        rid, rresp, rlast, ruser, e.id, e.resp, e.last, e.user));
        check(rdata == e.data, $sformatf("R data for id %h differs", rid));
      end
    end
    if (fault_valid && fault_ready) faults.push_back(fault);
    bready      <= ($urandom_range(0, 99) < axi_ready_pct);
    rready      <= !hold_r && ($urandom_range(0, 99) < axi_ready_pct);
    fault_ready <= ($urandom_range(0, 99) < 70);
  end

  // ==========================================================================
  // Rename notices: a notice must be answered only once every line request
  // that reached the slice before it has had its response taken.
  // ==========================================================================

  logic [3:0]  rename_slice_of[4];
  bit          notice_wait[4][logic [41:0]];
  bit          notice_open[4];
  int          acks_seen[4];

  always @(posedge clk) begin
    for (int k = 0; k < 4; k++) begin
      if (rst_n && rename_ack[k]) begin
        acks_seen[k]++;
        check(notice_open[k], $sformatf("rename ack for context %0d without a notice", k));
        foreach (notice_wait[k][pa]) begin
          check(!pend_pa[rename_slice_of[k]].exists(pa),
                $sformatf("context %0d acked while line %h sent before the notice is open", k, pa));
        end
        notice_open[k] = 0;
        notice_wait[k].delete();
      end
    end
  end

  task automatic send_notice(logic [3:0] slice, logic [1:0] ctx);
    @(posedge clk);
    check(rename_ready, "notice refused");
    rename_valid <= 1'b1;
    rename_slice <= slice;
    rename_ctx   <= ctx;
    notice_wait[ctx].delete();
    foreach (pend_pa[slice][pa]) notice_wait[ctx][pa] = 1;
    rename_slice_of[ctx] = slice;
    notice_open[ctx] = 1;
    @(posedge clk);
    rename_valid <= 1'b0;
  endtask

  // ==========================================================================
  // Burst tasks (expected values from the reference model above)
  // ==========================================================================

  function automatic bit is_bad(logic [47:0] addr, logic [7:0] len, logic [2:0] size,
                                logic [1:0] burst);
    return size != 3'd6 || burst != 2'b01 || addr[5:0] != 0 || (int'(addr[11:6]) + int'(len) > 63);
  endfunction

  logic [511:0] ref_mem[logic [41:0]];

  function automatic logic [511:0] ref_line(logic [41:0] pa);
    return ref_mem.exists(pa) ? ref_mem[pa] : init_data(pa);
  endfunction

  task automatic write_burst(logic [7:0] id, logic [47:0] addr, logic [7:0] len, logic [3:0] part,
                             logic [511:0] data[$], logic [63:0] strb[$],
                             logic [2:0] size = 3'd6, logic [1:0] burst = 2'b01);
    ax_t a;
    b_t  b;
    bit  bad;
    bit  err;
    bad = is_bad(addr, len, size, burst) || tt_damaged.exists(addr[47:12]);
    err = bad || deny_part[part];
    for (int i = 0; i <= int'(len); i++) begin
      w_t w;
      logic [41:0] pa;
      w.data = data[i];
      w.strb = strb[i];
      w.last = (i == int'(len));
      w_q.push_back(w);
      pa = addr[47:6] + 42'(i);
      if (!bad && memerr_map.exists(pa)) err = 1;
      if (!bad && !deny_part[part] && !memerr_map.exists(pa)) begin
        ref_mem[pa] = merge(ref_line(pa), data[i], strb[i]);
      end
    end
    a = '{id, addr, len, size, burst, part};
    aw_q.push_back(a);
    b.id = id;
    b.resp = err ? RESP_SLVERR : RESP_OKAY;
    exp_b.push_back(b);
  endtask

  // beats from cut_at on fail, as in a burst that turned bad after cut_at lines were sent,
  // and so does beat fail_beat
  task automatic expect_read(logic [7:0] id, logic [47:0] addr, logic [7:0] len, logic [3:0] part,
                             bit bad, int cut_at = 256, int fail_beat = -1);
    for (int i = 0; i <= int'(len); i++) begin
      r_t r;
      logic [41:0] pa;
      pa = addr[47:6] + 42'(i);
      r.id = id;
      r.last = (i == int'(len));
      if (bad || i >= cut_at || i == fail_beat || deny_part[part] || memerr_map.exists(pa)) begin
        r.data = '0;
        r.user = '0;
        r.resp = RESP_SLVERR;
      end else begin
        r.data = ref_line(pa);
        r.user = poison_map.exists(pa) ? poison_map[pa] : 8'h00;
        r.resp = (r.user != 0) ? RESP_SLVERR : RESP_OKAY;
      end
      exp_r.push_back(r);
    end
  endtask

  task automatic read_burst(logic [7:0] id, logic [47:0] addr, logic [7:0] len, logic [3:0] part,
                            logic [2:0] size = 3'd6, logic [1:0] burst = 2'b01);
    ax_t a;
    expect_read(id, addr, len, part, is_bad(addr, len, size, burst) || tt_damaged.exists(addr[47:12]));
    a = '{id, addr, len, size, burst, part};
    ar_q.push_back(a);
  endtask

  function automatic int lines_logged(logic [35:0] page);
    int n;
    n = 0;
    foreach (name_log[i]) begin
      logic [41:0] pa;
      pa = spec_pa(name_log[i]);
      if (pa[41:6] == page) n++;
    end
    return n;
  endfunction

  // Line requests of the page seen by the slices must be the burst's first beats in order.
  function automatic bit lines_in_order(logic [47:0] addr);
    int k;
    k = 0;
    foreach (name_log[i]) begin
      logic [41:0] pa;
      pa = spec_pa(name_log[i]);
      if (pa[41:6] == addr[47:12]) begin
        if (pa != addr[47:6] + 42'(k)) return 0;
        k++;
      end
    end
    return 1;
  endfunction

  // The page's set turns uncorrectable and a rename notice sends the burst
  // at addr back for a lookup, which fails. The slices then take requests
  // again, and sent gives the lines of the burst that reached them, which
  // must be its first beats and not all of them.
  task automatic fail_at_notice(logic [47:0] addr, logic [7:0] len, logic [1:0] ctx,
                                output int sent);
    logic [35:0] page;
    logic [3:0]  slice;
    int          n;

    page  = addr[47:12];
    slice = page[7:4];
    tt_damaged[page] = 1'b1;
    send_notice(slice, ctx);
    n = 0;
    while (n < 2000 && !(lookups.exists(page) && lookups[page] == 2 && tt_q.size() == 0)) begin
      @(posedge clk);
      n++;
    end
    repeat (10) @(posedge clk);
    check(lookups.exists(page) && lookups[page] == 2, $sformatf(
          "%0d lookups of the page, expected 2", lookups.exists(page) ? lookups[page] : 0));
    slice_ready_pct = 80;

    // every line sent before the lookup reaches its slice
    repeat (100) @(posedge clk);
    sent = lines_logged(page);
    $display("  %0d of %0d lines sent before the failed lookup", sent, int'(len) + 1);
    check(sent >= 1 && sent <= int'(len), $sformatf("%0d lines sent, expected a cut burst", sent));
    check(lines_in_order(addr), "the cut burst's lines are not its first beats");
  endtask

  // A rename notice sends the read burst at addr back for a lookup in the
  // middle of its split, and the lookup meets an uncorrectable set. The lines
  // the slices got from it must return as usual and every later beat SLVERR,
  // and the burst at next_addr behind it must be served in full. With
  // stall_slices the slices take nothing until the lookup is answered,
  // otherwise R is held until the split stops for want of slots.
  task automatic cut_read(logic [47:0] addr, logic [7:0] len, logic [47:0] next_addr,
                          logic [7:0] next_len, logic [1:0] ctx, bit stall_slices);
    ax_t         a;
    logic [35:0] page;
    logic [3:0]  slice;
    int          sent;
    int          last_count;
    int          still;
    int          n;

    page  = addr[47:12];
    slice = page[7:4];
    acks_seen[ctx] = 0;
    lookups.delete();
    name_log.delete();
    hold_r = 1;
    if (stall_slices) slice_ready_pct = 0;
    a = '{8'h80, addr, len, 3'd6, 2'b01, 4'd0};
    ar_q.push_back(a);
    a = '{8'h81, next_addr, next_len, 3'd6, 2'b01, 4'd0};
    ar_q.push_back(a);

    // split under way and stopped
    n = 0;
    still = 0;
    last_count = 0;
    while (n < 5000 && still < 50) begin
      @(posedge clk);
      n++;
      if (stall_slices) begin
        if (req_valid[slice]) still++;
      end else if (lines_logged(page) > 0 && lines_logged(page) == last_count) begin
        still++;
      end else begin
        still = 0;
      end
      last_count = lines_logged(page);
    end
    check(still == 50, "the burst sent no line request");
    check(lines_logged(page) <= int'(len), "the burst split in full before the notice");

    fail_at_notice(addr, len, ctx, sent);

    expect_read(8'h80, addr, len, 4'd0, 1'b0, sent);
    expect_read(8'h81, next_addr, next_len, 4'd0, 1'b0);
    hold_r = 0;
    wait_idle();
    check(lines_logged(page) == sent, "a line of the cut burst was sent after the failed lookup");
    check(lines_in_order(next_addr), "the next burst does not start at its first beat");
    check(lines_logged(next_addr[47:12]) == int'(next_len) + 1,
          $sformatf("%0d lines of the next burst", lines_logged(next_addr[47:12])));
    check(acks_seen[ctx] == 1, $sformatf("%0d acks for the notice", acks_seen[ctx]));
    tt_damaged.delete(page);
  endtask

  function automatic bit page_open(logic [35:0] page);
    for (int s = 0; s < NUM_SLICES; s++) begin
      foreach (pend_pa[s][pa]) begin
        if (pa[41:6] == page) return 1;
      end
    end
    return 0;
  endfunction

  function automatic logic [511:0] random_line();
    return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
            $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  // A rename notice sends the write burst at addr back for a lookup after
  // its first given beats were offered, and the lookup meets an
  // uncorrectable set. The lines the slices got from it must be written and
  // no other, the burst must get SLVERR, and the burst at next_addr behind
  // it must be written in full and get OKAY only after all its lines
  // completed. With stall_slices the slices take nothing until the lookup
  // is answered.
  task automatic cut_write(logic [47:0] addr, logic [7:0] len, int given, logic [47:0] next_addr,
                           logic [7:0] next_len, logic [1:0] ctx, bit stall_slices);
    ax_t          a;
    b_t           b;
    w_t           w;
    logic [511:0] d[$];
    logic [511:0] nd[$];
    logic [35:0]  page;
    logic [3:0]   slice;
    int           sent;
    int           still;
    int           n;

    page  = addr[47:12];
    slice = page[7:4];
    acks_seen[ctx] = 0;
    lookups.delete();
    name_log.delete();
    for (int i = 0; i <= int'(len); i++) d.push_back(random_line());
    for (int i = 0; i <= int'(next_len); i++) nd.push_back(random_line());
    if (stall_slices) slice_ready_pct = 0;
    b = '{8'h90, RESP_SLVERR};
    exp_b.push_back(b);
    b = '{8'h91, RESP_OKAY};
    exp_b.push_back(b);
    b_watch_id   = 8'h91;
    b_watch_addr = next_addr;
    b_watch_len  = next_len;
    b_watch      = 1;
    a = '{8'h90, addr, len, 3'd6, 2'b01, 4'd0};
    aw_q.push_back(a);
    a = '{8'h91, next_addr, next_len, 3'd6, 2'b01, 4'd0};
    aw_q.push_back(a);
    for (int i = 0; i < given; i++) begin
      w = '{d[i], '1, i == int'(len)};
      w_q.push_back(w);
    end

    // split under way and stopped
    n = 0;
    still = 0;
    while (n < 5000 && still < 50) begin
      @(posedge clk);
      n++;
      if (stall_slices) begin
        if (req_valid[slice]) still++;
      end else if (w_q.size() == 0 && lines_logged(page) == given && !page_open(page)) begin
        still++;
      end else begin
        still = 0;
      end
    end
    check(still == 50, "the burst sent no line request");

    fail_at_notice(addr, len, ctx, sent);

    for (int i = 0; i < sent; i++) begin
      ref_mem[addr[47:6] + 42'(i)] = merge(ref_line(addr[47:6] + 42'(i)), d[i], '1);
    end
    for (int i = 0; i <= int'(next_len); i++) begin
      ref_mem[next_addr[47:6] + 42'(i)] = nd[i];
    end
    for (int i = given; i <= int'(len); i++) begin
      w = '{d[i], '1, i == int'(len)};
      w_q.push_back(w);
    end
    for (int i = 0; i <= int'(next_len); i++) begin
      w = '{nd[i], '1, i == int'(next_len)};
      w_q.push_back(w);
    end
    wait_idle();
    check(!b_watch, "no B for the burst behind");
    b_watch = 0;
    check(lines_logged(page) == sent, "a line of the cut burst was sent after the failed lookup");
    check(lines_in_order(next_addr), "the next burst does not start at its first beat");
    check(lines_logged(next_addr[47:12]) == int'(next_len) + 1,
          $sformatf("%0d lines of the next burst", lines_logged(next_addr[47:12])));
    check(acks_seen[ctx] == 1, $sformatf("%0d acks for the notice", acks_seen[ctx]));
    tt_damaged.delete(page);

    // a slot left behind by either burst would answer this one early
    b_watch_id   = 8'h92;
    b_watch_addr = next_addr + 48'h1000;
    b_watch_len  = 8'd0;
    b_watch      = 1;
    full_write(8'h92, next_addr + 48'h1000, 8'd0, 4'd0);
    wait_idle();
    check(!b_watch, "no B for the single-beat burst");
    b_watch = 0;

    // read back
    read_burst(8'h93, addr, len, 4'd0);
    read_burst(8'h94, next_addr, next_len, 4'd0);
    read_burst(8'h95, next_addr + 48'h1000, 8'd0, 4'd0);
    wait_idle();
  endtask

  // Line fail_beat of the burst at addr is answered with Retry and its
  // page's set turns uncorrectable, so the fresh lookup of the retried line
  // fails. That line must complete with SLVERR (zero data for a read)
  // without a second request, the other lines as usual, and the burst at
  // next_addr behind it in full.
  task automatic failed_relook(bit write, logic [47:0] addr, logic [7:0] len, int fail_beat,
                               logic [47:0] next_addr, logic [7:0] next_len);
    ax_t          a;
    b_t           b;
    w_t           w;
    logic [35:0]  page;
    logic [41:0]  fail_pa;
    int           n;

    page    = addr[47:12];
    fail_pa = addr[47:6] + 42'(fail_beat);
    lookups.delete();
    name_log.delete();
    retries_given = 0;
    damage_on_pa = fail_pa;
    damage_armed = 1;
    if (write) begin
      a = '{8'h94, addr, len, 3'd6, 2'b01, 4'd0};
      for (int i = 0; i <= int'(len); i++) begin
        w = '{random_line(), '1, i == int'(len)};
        w_q.push_back(w);
        if (i != fail_beat) ref_mem[addr[47:6] + 42'(i)] = w.data;
      end
      aw_q.push_back(a);
      b = '{8'h94, RESP_SLVERR};
      exp_b.push_back(b);
      b_watch_id   = 8'h95;
      b_watch_addr = next_addr;
      b_watch_len  = next_len;
      b_watch      = 1;
      full_write(8'h95, next_addr, next_len, 4'd0);
    end else begin
      expect_read(8'h94, addr, len, 4'd0, 1'b0, 256, fail_beat);
      a = '{8'h94, addr, len, 3'd6, 2'b01, 4'd0};
      ar_q.push_back(a);
      read_burst(8'h95, next_addr, next_len, 4'd0);
    end
    wait_idle();
    if (write) check(!b_watch, "no B for the burst behind");
    b_watch = 0;
    check(!damage_armed && retries_given == 1, $sformatf("%0d retries given", retries_given));
    n = 0;
    foreach (name_log[i]) begin
      if (spec_pa(name_log[i]) == fail_pa) n++;
    end
    check(n == 1, $sformatf("%0d requests for the failed line, expected 1", n));
    check(lookups.exists(page) && lookups[page] == 2, $sformatf(
          "%0d lookups of the page, expected 2", lookups.exists(page) ? lookups[page] : 0));
    check(lines_logged(page) == int'(len) + 1, $sformatf("%0d lines of the burst", lines_logged(page)));
    check(lines_logged(next_addr[47:12]) == int'(next_len) + 1,
          $sformatf("%0d lines of the next burst", lines_logged(next_addr[47:12])));
    retry_tag.delete(fail_pa);
    tt_damaged.delete(page);

    // read back both pages
    read_burst(8'h96, addr, len, 4'd0);
    read_burst(8'h97, next_addr, next_len, 4'd0);
    wait_idle();
  endtask

  task automatic full_write(logic [7:0] id, logic [47:0] addr, logic [7:0] len, logic [3:0] part);
    logic [511:0] d[$];
    logic [63:0]  s[$];
    for (int i = 0; i <= int'(len); i++) begin
      d.push_back({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                   $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      s.push_back('1);
    end
    write_burst(id, addr, len, part, d, s);
  endtask

  task automatic wait_idle(int limit = 20000);
    int n;
    n = 0;
    while ((aw_q.size() + ar_q.size() + w_q.size() + exp_b.size() + exp_r.size()) != 0 && n < limit) begin
      @(posedge clk);
      n++;
    end
    check(n < limit, $sformatf("traffic did not drain: %0d B and %0d R beats still expected",
                               exp_b.size(), exp_r.size()));
    repeat (20) @(posedge clk);
  endtask

  // ==========================================================================
  // Test cases
  // ==========================================================================

  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("watchdog: %0d cycles", WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog expired");
  end

  initial begin : test
    logic [511:0] d[$];
    logic [63:0]  s[$];
    int           req_before;
    int           n;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    begin_case("nothing accepted before init");
    full_write(8'h01, 48'h0000_1234_5000, 8'd0, 4'd0);
    repeat (30) @(posedge clk);
    check(requests_seen == 0 && b_seen == 0, "a request or response before init");
    check(awvalid && !awready, "AW accepted before init");
    init_done <= 1'b1;
    wait_idle();
    end_case();

    begin_case("single beat write and read");
    full_write(8'h02, 48'h0000_00ab_c040, 8'd0, 4'd1);
    wait_idle();
    read_burst(8'h03, 48'h0000_00ab_c040, 8'd0, 4'd1);
    wait_idle();
    end_case();

    begin_case("burst split into line requests with names and home slices");
    name_log.delete();
    full_write(8'h04, 48'h0012_3456_7000, 8'd15, 4'd2);
    wait_idle();
    check(name_log.size() == 16, $sformatf("%0d line requests for 16 beats", name_log.size()));
    for (int i = 0; i < name_log.size(); i++) begin
      check(name_log[i] == spec_name((42'h0012_3456_7000 >> 6) | 42'(i), 8'h67), $sformatf("beat %0d name %h", i, name_log[i]));
    end
    read_burst(8'h05, 48'h0012_3456_7000, 8'd15, 4'd2);
    wait_idle();
    end_case();

    begin_case("partial write strobes carried and merged");
    strb_log.delete();
    d.delete();
    s.delete();
    for (int i = 0; i < 4; i++) begin
      d.push_back({16{$urandom}});
      s.push_back({$urandom, $urandom});
    end
    s[0] = 64'h0000_0000_0000_0001;
    s[3] = 64'h8000_0000_0000_0000;
    write_burst(8'h06, 48'h0000_0777_7100, 8'd3, 4'd0, d, s);
    wait_idle();
    check(strb_log.size() == 4, "four write line requests");
    for (int i = 0; i < strb_log.size() && i < 4; i++) begin
      check(strb_log[i] == s[i], $sformatf("beat %0d strobe %h expected %h", i, strb_log[i], s[i]));
    end
    read_burst(8'h07, 48'h0000_0777_7100, 8'd3, 4'd0);
    wait_idle();
    end_case();

    begin_case("moved page uses the current color");
    moved_color[36'h0_0999_a] = 8'h3c;
    full_write(8'h08, 48'h0000_0999_a000, 8'd3, 4'd0);
    wait_idle();
    read_burst(8'h09, 48'h0000_0999_a080, 8'd1, 4'd0);
    wait_idle();
    end_case();

    begin_case("moving page is looked up again");
    moving_left[36'h0_0888_b] = 3;
    moved_color[36'h0_0888_b] = 8'h11;
    lookups.delete();
    full_write(8'h0a, 48'h0000_0888_b000, 8'd1, 4'd0);
    wait_idle();
    check(lookups.exists(36'h0_0888_b) && lookups[36'h0_0888_b] == 4,
          $sformatf("%0d lookups, expected 4", lookups.exists(36'h0_0888_b) ? lookups[36'h0_0888_b] : 0));
    read_burst(8'h0b, 48'h0000_0888_b000, 8'd1, 4'd0);
    wait_idle();
    end_case();

    begin_case("unsupported size, burst type, alignment and page crossing");
    req_before = requests_seen;
    faults.delete();
    d.delete();
    s.delete();
    for (int i = 0; i < 8; i++) begin
      d.push_back('1);
      s.push_back('1);
    end
    write_burst(8'h10, 48'h0000_0100_0000, 8'd1, 4'd3, d, s, 3'd5);
    write_burst(8'h11, 48'h0000_0100_0000, 8'd1, 4'd3, d, s, 3'd6, 2'b00);
    write_burst(8'h12, 48'h0000_0100_0fc0, 8'd1, 4'd3, d, s);
    read_burst(8'h13, 48'h0000_0100_0020, 8'd0, 4'd3);
    read_burst(8'h14, 48'h0000_0100_0f80, 8'd3, 4'd3);
    read_burst(8'h15, 48'h0000_0100_0000, 8'd2, 4'd3, 3'd6, 2'b10);
    wait_idle();
    check(requests_seen == req_before, "an unsupported burst reached a slice");
    check(faults.size() == 6, $sformatf("%0d IO_BURST records, expected 6", faults.size()));
    foreach (faults[i]) begin
      check(faults[i].kind == FAULT_IO_BURST && faults[i].unit == 5'd16 && faults[i].part == 4'd3 &&
            faults[i].from_io, $sformatf("record %0d fields", i));
    end
    end_case();

    begin_case("uncorrectable translation-table set refuses the burst without access");
    req_before = requests_seen;
    faults.delete();
    tt_damaged[36'h0_0246_8] = 1'b1;
    full_write(8'h30, 48'h0000_0246_8000, 8'd3, 4'd0);
    read_burst(8'h31, 48'h0000_0246_8040, 8'd1, 4'd0);
    full_write(8'h32, 48'h0000_0246_9000, 8'd0, 4'd0);
    wait_idle();
    check(requests_seen == req_before + 1, $sformatf(
          "%0d line requests, expected 1 for the good page", requests_seen - req_before));
    check(faults.size() == 0, "the bridge logs no record for a translation-table error");
    tt_damaged.delete();
    end_case();

    begin_case("responses in acceptance order across slices");
    slice_max_lat = 40;
    for (int i = 0; i < 24; i++) begin
      full_write(8'(i), {20'h00042, 4'(i), 4'(15 - i), 8'(i * 3), 12'h000}, 8'(i % 4), 4'd0);
    end
    wait_idle();
    for (int i = 0; i < 24; i++) begin
      read_burst(8'(i), {20'h00042, 4'(i), 4'(15 - i), 8'(i * 3), 12'h000}, 8'(i % 4), 4'd0);
    end
    wait_idle();
    slice_max_lat = 12;
    end_case();

    begin_case("same ID writes to one line take effect in order");
    for (int i = 0; i < 6; i++) begin
      d.delete();
      s.delete();
      d.push_back({16{32'(i) + 32'hc0de0000}});
      s.push_back(64'h00ff_00ff_00ff_00ff << (i % 2) * 8);
      write_burst(8'h20, 48'h0000_0555_5040, 8'd0, 4'd0, d, s);
    end
    wait_idle();
    read_burst(8'h21, 48'h0000_0555_5040, 8'd0, 4'd0);
    wait_idle();
    end_case();

    begin_case("retry is resent before any later request for the line");
    retry_pct = 40;
    retries_given = 0;
    resends_seen = 0;
    for (int i = 0; i < 12; i++) begin
      full_write(8'h30, 48'h0000_0666_0000 + 48'((i % 3) * 64), 8'd0, 4'd0);
      read_burst(8'h31, 48'h0000_0666_1000 + 48'((i % 3) * 64), 8'd1, 4'd0);
    end
    wait_idle();
    for (int i = 0; i < 3; i++) begin
      read_burst(8'h32, 48'h0000_0666_0000 + 48'(i * 64), 8'd0, 4'd0);
    end
    wait_idle();
    $display("  %0d retries given, %0d resends seen", retries_given, resends_seen);
    check(retries_given > 0 && resends_seen == retries_given,
          $sformatf("%0d retries, %0d resends", retries_given, resends_seen));
    retry_pct = 0;
    end_case();

    begin_case("denied partition gives SLVERR and zero data");
    deny_part[4'd9] = 1'b1;
    full_write(8'h40, 48'h0000_0444_4000, 8'd2, 4'd9);
    read_burst(8'h41, 48'h0000_0444_4000, 8'd2, 4'd9);
    wait_idle();
    deny_part = '0;
    end_case();

    begin_case("poisoned read beat and memory error");
    poison_map[42'h0000_0333_3000 >> 6 | 42'd1] = 8'h24;
    memerr_map[42'h0000_0333_3000 >> 6 | 42'd2] = 1'b1;
    read_burst(8'h50, 48'h0000_0333_3000, 8'd3, 4'd0);
    wait_idle();
    full_write(8'h51, 48'h0000_0333_3080, 8'd0, 4'd0);
    wait_idle();
    full_write(8'h52, 48'h0000_0333_3000, 8'd3, 4'd0);
    wait_idle();
    end_case();

    begin_case("many line requests in flight");
    slice_min_lat = 20;
    slice_max_lat = 30;
    slice_ready_pct = 100;
    axi_ready_pct = 100;
    max_inflight = 0;
    for (int i = 0; i < 8; i++) begin
      read_burst(8'h60, {20'h00077, 4'(i), 4'(i), 8'(i * 17), 12'h000}, 8'd7, 4'd0);
    end
    wait_idle();
    $display("  %0d line requests in flight at most", max_inflight);
    check(max_inflight >= 14, $sformatf("at most %0d line requests in flight", max_inflight));
    slice_min_lat = 2;
    slice_max_lat = 12;
    slice_ready_pct = 80;
    axi_ready_pct = 80;
    end_case();

    begin_case("random traffic with backpressure and retries");
    retry_pct = 10;
    for (int i = 0; i < 40; i++) begin
      logic [47:0] addr;
      logic [7:0]  len;
      addr = {20'h00099, 4'($urandom), 4'($urandom), 8'($urandom), 6'($urandom_range(0, 31)), 6'd0};
      len  = 8'($urandom_range(0, 7));
      full_write(8'($urandom), addr, len, 4'd0);
      if (i % 4 == 3) wait_idle();
    end
    wait_idle();
    foreach (ref_mem[pa]) begin
      if (pa[41:22] == 20'h00099) begin
        check(line_of(pa) == ref_mem[pa], $sformatf("line %h holds other data", pa));
      end
    end
    retry_pct = 0;
    end_case();

    begin_case("retried request is named again from a fresh lookup");
    lookups.delete();
    retries_given = 0;
    resends_seen = 0;
    move_on_pa = 42'h0000_0abc_d040 >> 6;
    move_to_color = 8'h5d;
    move_moving_lookups = 2;
    move_armed = 1;
    full_write(8'h70, 48'h0000_0abc_d000, 8'd3, 4'd0);
    wait_idle();
    check(!move_armed && retries_given >= 1 && resends_seen == retries_given,
          $sformatf("%0d retries, %0d resends", retries_given, resends_seen));
    check(lookups.exists(36'h0_0abc_d) && lookups[36'h0_0abc_d] >= 4,
          $sformatf("%0d lookups of the page, expected the burst's, two while moving and one after",
                    lookups.exists(36'h0_0abc_d) ? lookups[36'h0_0abc_d] : 0));
    read_burst(8'h71, 48'h0000_0abc_d000, 8'd3, 4'd0);
    wait_idle();
    end_case();

    begin_case("read held off by one slice while writes to other slices proceed");
    begin
      logic [47:0] read_addr;
      logic [47:0] write_addr[$];
      int          waited;
      int          writes_while_held;
      int          checks_before;

      // slice 5 takes nothing while the read's first line waits on its port
      read_addr = 48'h0000_0525_3000;
      slice_stall[5] = 1'b1;
      slice_ready_pct = 90;
      checks_before = held_checks;
      writes_while_held = 0;
      read_burst(8'hA0, read_addr, 8'd3, 4'd0);
      n = 0;
      while (n < 2000 && !(req_valid[5] && !req[5].write)) begin
        @(posedge clk);
        n++;
      end
      check(req_valid[5] && !req[5].write, "the read's line request never reached slice 5");

      // write bursts to every other slice, each beat with fresh data
      for (int i = 0; i < 24; i++) begin
        logic [3:0] target;
        target = 4'(i % 15);
        if (target >= 4'd5) target = target + 4'd1;
        write_addr.push_back({20'h00052, 8'(i), target, 4'(i), 12'h000});
        full_write(8'hA1 + 8'(i % 4), write_addr[$], 8'(i % 4), 4'd0);
      end
      waited = 0;
      while (waited < 20000 && exp_b.size() != 0) begin
        @(posedge clk);
        waited++;
        for (int s = 0; s < NUM_SLICES; s++) begin
          if (s != 5 && req_valid[s] && req_ready[s] && req[s].write) writes_while_held++;
        end
      end
      check(exp_b.size() == 0, $sformatf("%0d write bursts unanswered while slice 5 stalls",
                                         exp_b.size()));
      check(req_valid[5] && !req[5].write && exp_r.size() == 4,
            "the read did not wait on slice 5 for the whole case");
      $display("  read waited %0d cycles on slice 5, %0d write lines taken by other slices",
               waited, writes_while_held);
      check(writes_while_held >= 60, $sformatf("only %0d write lines while the read waited",
                                               writes_while_held));
      check(held_checks - checks_before >= waited, "held offers not checked on every cycle");

      slice_stall[5] = 1'b0;
      slice_ready_pct = 80;
      wait_idle();
      foreach (write_addr[i]) read_burst(8'hB0, write_addr[i], 8'(i % 4), 4'd0);
      read_burst(8'hB1, read_addr, 8'd3, 4'd0);
      wait_idle();
    end
    end_case();

    begin_case("rename notice waits for the line requests sent to the slice");
    acks_seen = '{default: 0};
    slice_min_lat = 60;
    slice_max_lat = 90;
    slice_ready_pct = 100;
    for (int i = 0; i < 4; i++) begin
      read_burst(8'h72, {20'h00031, 4'(i), 4'h7, 8'h70 + 8'(i), 12'h000}, 8'd3, 4'd0);
    end
    repeat (40) @(posedge clk);
    check(pend_pa[7].size() > 0, "no request open in slice 7 at the notice");
    send_notice(4'd7, 2'd2);
    send_notice(4'd3, 2'd1);
    repeat (10) @(posedge clk);
    check(acks_seen[1] == 1, $sformatf("%0d acks for a notice with nothing open", acks_seen[1]));
    check(acks_seen[2] == 0, "notice answered while its slice still has requests open");
    wait_idle();
    repeat (10) @(posedge clk);
    check(acks_seen[2] == 1, $sformatf("%0d acks for context 2, expected 1", acks_seen[2]));
    slice_min_lat = 2;
    slice_max_lat = 12;
    slice_ready_pct = 80;
    end_case();

    begin_case("read burst cut by a failed lookup after a rename notice, slices stalled");
    cut_read(48'h0000_0123_7000, 8'd7, 48'h0000_0456_9000, 8'd3, 2'd3, 1'b1);
    end_case();

    begin_case("read burst cut by a failed lookup after a rename notice, slots full");
    slice_min_lat = 20;
    slice_max_lat = 30;
    full_write(8'h82, 48'h0000_0457_c000, 8'd5, 4'd0);
    wait_idle();
    cut_read(48'h0000_0124_a000, 8'd63, 48'h0000_0457_c000, 8'd5, 2'd0, 1'b0);
    read_burst(8'h83, 48'h0000_0457_c040, 8'd2, 4'd0);
    wait_idle();
    slice_min_lat = 2;
    slice_max_lat = 12;
    end_case();

    begin_case("write burst cut by a failed lookup after a rename notice, slices stalled");
    cut_write(48'h0000_0126_8000, 8'd7, 8, 48'h0000_0462_4000, 8'd3, 2'd3, 1'b1);
    end_case();

    begin_case("write burst cut by a failed lookup after a rename notice, W held");
    slice_min_lat = 20;
    slice_max_lat = 30;
    cut_write(48'h0000_0127_b000, 8'd15, 5, 48'h0000_0463_5000, 8'd5, 2'd1, 1'b0);
    slice_min_lat = 2;
    slice_max_lat = 12;
    end_case();

    begin_case("retried write line whose fresh lookup meets an uncorrectable set");
    failed_relook(1'b1, 48'h0000_0128_c000, 8'd3, 1, 48'h0000_0464_6000, 8'd2);
    end_case();

    begin_case("retried read line whose fresh lookup meets an uncorrectable set");
    failed_relook(1'b0, 48'h0000_0129_d000, 8'd3, 2, 48'h0000_0465_7000, 8'd3);
    end_case();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "failures");
    $finish;
  end

endmodule
