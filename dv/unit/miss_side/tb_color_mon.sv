// ============================================================================
// tb_color_mon.sv : color monitor unit test
// ============================================================================

module tb_color_mon;

  import tsp_pkg::*;
  import tsp_slice_pkg::*;
  import tsp_adv_pkg::*;

  localparam int unsigned NUM_ROUNDS = 40;
  localparam int unsigned SMALL_EPOCH_W = 4;
  localparam int unsigned SMALL_OCC_W = 3;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk;
  logic rst_n;
  int   passed;
  int   failed;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("watchdog: %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_color_mon watchdog");
    end
  end

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Counters of one monitor, written from the counting rules alone.
  class mon_model;
    longint unsigned epoch_max;
    longint unsigned occ_max;
    longint unsigned hits[COLORS_PER_SLICE];
    longint unsigned misses[COLORS_PER_SLICE];
    longint unsigned usage[COLORS_PER_SLICE];
    longint unsigned snap_hits[COLORS_PER_SLICE];
    longint unsigned snap_misses[COLORS_PER_SLICE];
    longint unsigned snap_usage[COLORS_PER_SLICE];
    longint unsigned occ_color[COLORS_PER_SLICE];
    longint unsigned occ_part[NUM_PARTS];
    // ways lost in the previous cycle, lowered one cycle after an event
    bit              lost_pending;
    int unsigned     lost_color;
    bit              lost_ways[NUM_WAYS];
    int unsigned     lost_part[NUM_WAYS];

    function new(int unsigned epoch_w, int unsigned occ_w);
      epoch_max = (longint'(1) << epoch_w) - 1;
      occ_max   = (longint'(1) << occ_w) - 1;
      foreach (hits[c]) begin
        hits[c] = 0;
        misses[c] = 0;
        usage[c] = 0;
        snap_hits[c] = 0;
        snap_misses[c] = 0;
        snap_usage[c] = 0;
        occ_color[c] = 0;
      end
      foreach (occ_part[p]) occ_part[p] = 0;
      lost_pending = 0;
    endfunction

    // each lost way that reads valid lowers its color and its partition by
    // one, and a level at 0 stays at 0
    function void lower_lost();
      if (lost_pending) begin
        foreach (lost_ways[w]) begin
          if (lost_ways[w]) begin
            drop(occ_color[lost_color]);
            drop(occ_part[lost_part[w]]);
          end
        end
      end
      lost_pending = 0;
    endfunction

    function void take_lost(bit valid, tsp_local_color_t color, logic [NUM_WAYS-1:0] ways,
                            tsp_part_t [NUM_WAYS-1:0] parts);
      lost_pending = valid;
      lost_color   = color;
      foreach (lost_ways[w]) begin
        lost_ways[w] = ways[w];
        lost_part[w] = parts[w];
      end
    endfunction

    function void bump(ref longint unsigned count, input longint unsigned max);
      if (count < max) count++;
    endfunction

    function void drop(ref longint unsigned count);
      if (count > 0) count--;
    endfunction

    // one cycle: the event first, then the snapshot, so the event counts in
    // the epoch that ends
    function void step(bit valid, tsp_mon_evt_t evt, bit snapshot);
      if (valid) begin
        if (evt.hit) bump(hits[evt.color], epoch_max);
        if (evt.miss) bump(misses[evt.color], epoch_max);
        if (evt.first_touch) bump(usage[evt.color], epoch_max);
        if (evt.alloc && !(evt.evict && evt.evict_color == evt.alloc_color))
          bump(occ_color[evt.alloc_color], occ_max);
        if (evt.evict && !(evt.alloc && evt.evict_color == evt.alloc_color))
          drop(occ_color[evt.evict_color]);
        if (evt.alloc && !(evt.evict && evt.evict_part == evt.alloc_part))
          bump(occ_part[evt.alloc_part], occ_max);
        if (evt.evict && !(evt.alloc && evt.evict_part == evt.alloc_part))
          drop(occ_part[evt.evict_part]);
      end
      lower_lost();
      if (snapshot) begin
        foreach (hits[c]) begin
          snap_hits[c] = hits[c];
          snap_misses[c] = misses[c];
          snap_usage[c] = usage[c];
          hits[c] = 0;
          misses[c] = 0;
          usage[c] = 0;
        end
      end
    endfunction

    function longint unsigned value(tsp_mon_addr_t addr);
      case (addr.kind)
        MON_HITS:      return addr.snapshot ? snap_hits[addr.index] : hits[addr.index];
        MON_MISSES:    return addr.snapshot ? snap_misses[addr.index] : misses[addr.index];
        MON_USAGE:     return addr.snapshot ? snap_usage[addr.index] : usage[addr.index];
        MON_OCC_COLOR: return occ_color[addr.index];
        MON_OCC_PART:  return occ_part[addr.index];
        default:       return 0;
      endcase
    endfunction
  endclass

  // ==========================================================================
  // Devices: full size, and small counters that reach saturation
  // ==========================================================================

  logic                  evt_valid;
  tsp_mon_evt_t          evt;
  tsp_mon_evt_t          evt_small;
  tsp_set_t              epoch_set;
  logic                  epoch_valid;
  logic                  epoch_valid_small;
  logic                  epoch_set_valid;
  logic                  snapshot;
  logic                  rd_valid;
  tsp_mon_addr_t         rd_addr;
  logic           [31:0] rd_data;
  logic           [31:0] rd_data_small;
  tsp_usage_row_t        snap_usage;
  tsp_usage_row_t        snap_usage_small;
  logic                  lost_valid;
  tsp_local_color_t      lost_color;
  logic           [NUM_WAYS-1:0] lost_ways;
  tsp_part_t      [NUM_WAYS-1:0] lost_part;

  tsp_color_mon u_mon (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .evt_valid_i      (evt_valid),
      .evt_i            (evt),
      .lost_valid_i     (lost_valid),
      .lost_color_i     (lost_color),
      .lost_ways_i      (lost_ways),
      .lost_part_i      (lost_part),
      .epoch_set_i      (epoch_set),
      .epoch_valid_o    (epoch_valid),
      .epoch_set_valid_i(epoch_set_valid),
      .snapshot_i       (snapshot),
      .rd_valid_i       (rd_valid),
      .rd_addr_i        (rd_addr),
      .rd_data_o        (rd_data),
      .snap_usage_o     (snap_usage)
  );

  tsp_color_mon #(
      .EPOCH_W(SMALL_EPOCH_W),
      .OCC_W  (SMALL_OCC_W)
  ) u_mon_small (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .evt_valid_i      (evt_valid),
      .evt_i            (evt_small),
      .lost_valid_i     (lost_valid),
      .lost_color_i     (lost_color),
      .lost_ways_i      (lost_ways),
      .lost_part_i      (lost_part),
      .epoch_set_i      (epoch_set),
      .epoch_valid_o    (epoch_valid_small),
      .epoch_set_valid_i(epoch_set_valid),
      .snapshot_i       (snapshot),
      .rd_valid_i       (rd_valid),
      .rd_addr_i        (rd_addr),
      .rd_data_o        (rd_data_small),
      .snap_usage_o     (snap_usage_small)
  );

  // The small monitor sees no evictions, because its saturated levels would
  // underflow where the full-size ones do not.
  always_comb begin
    evt_small       = evt;
    evt_small.evict = 1'b0;
  end

  mon_model model;
  mon_model model_small;
  bit       epoch_flop     [NUM_SETS];
  tsp_set_t epoch_set_last;

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  // inputs change just after the rising edge
  task automatic idle_inputs();
    evt_valid       = 1'b0;
    evt             = '0;
    epoch_set       = '0;
    epoch_set_valid = 1'b0;
    snapshot        = 1'b0;
    rd_valid        = 1'b0;
    rd_addr         = '0;
    lost_valid      = 1'b0;
    lost_color      = '0;
    lost_ways       = '0;
    lost_part       = '0;
  endtask

  function automatic tsp_mon_evt_t random_event(bit allow_evict);
    tsp_mon_evt_t e;
    int unsigned  kind;
    e             = '0;
    e.color       = tsp_local_color_t'($urandom);
    e.part        = tsp_part_t'($urandom);
    kind          = $urandom_range(0, 2);
    e.hit         = (kind == 0);
    e.miss        = (kind == 1);
    e.first_touch = e.hit && ($urandom_range(0, 1) == 1);
    e.alloc       = ($urandom_range(0, 2) == 0);
    e.alloc_color = ($urandom_range(0, 1) == 1) ? e.color : tsp_local_color_t'($urandom);
    e.alloc_part  = tsp_part_t'($urandom_range(0, 3));
    e.evict       = allow_evict && ($urandom_range(0, 2) == 0);
    e.evict_color = tsp_local_color_t'($urandom_range(0, 3));
    e.evict_part  = tsp_part_t'($urandom_range(0, 3));
    // only lines that exist are evicted
    if (e.evict && (model.occ_color[e.evict_color] == 0 || model.occ_part[e.evict_part] == 0)) begin
      e.evict = 1'b0;
    end
    return e;
  endfunction

  // One clock: apply inputs, check the combinational epoch-valid output,
  // then advance the models as the design will at the edge.
  task automatic cycle_step(input bit v, input tsp_mon_evt_t e, input bit snap, input tsp_set_t set,
                            input bit set_valid, input bit lv = 1'b0,
                            input tsp_local_color_t lc = '0,
                            input logic [NUM_WAYS-1:0] lw = '0,
                            input tsp_part_t [NUM_WAYS-1:0] lp = '0);
    bit expected_valid;
    evt_valid       = v;
    evt             = e;
    snapshot        = snap;
    epoch_set       = set;
    epoch_set_valid = set_valid;
    lost_valid      = lv;
    lost_color      = lc;
    lost_ways       = lw;
    lost_part       = lp;
    #1;
    expected_valid = epoch_flop[set] && !snap;
    check(epoch_valid == expected_valid, $sformatf(
          "epoch_valid set %0d: got %0b expected %0b", set, epoch_valid, expected_valid));
    check(epoch_valid_small == expected_valid, "small monitor epoch_valid");
    model.step(v, e, snap);
    model_small.step(v, evt_small, snap);
    model.take_lost(lv, lc, lw, lp);
    model_small.take_lost(lv, lc, lw, lp);
    if (snap) begin
      foreach (epoch_flop[s]) epoch_flop[s] = 0;
    end else if (set_valid) begin
      epoch_flop[epoch_set_last] = 1;
    end
    epoch_set_last = set;
    @(posedge clk);
    #1;
  endtask

  // reads every counter of both monitors after the pipeline has settled
  task automatic read_all(input string label);
    tsp_mon_addr_t addr;
    idle_inputs();
    epoch_set_last = '0;
    model.lower_lost();
    model_small.lower_lost();
    repeat (3) @(posedge clk);
    #1;
    for (int c = 0; c < COLORS_PER_SLICE; c++) begin
      longint unsigned usage_limit;
      usage_limit = (longint'(1) << USAGE_W) - 1;
      check(
          64'(snap_usage[c]) == ((model.snap_usage[c] > usage_limit) ? usage_limit :
                                   model.snap_usage[c]),
          $sformatf("%s snapshot usage output %0d: got %0d", label, c, snap_usage[c]));
      check(64'(snap_usage_small[c]) == model_small.snap_usage[c], $sformatf(
            "%s small snapshot usage output %0d: got %0d", label, c, snap_usage_small[c]));
    end
    for (int kind = 0; kind < 6; kind++) begin
      for (int snap = 0; snap < 2; snap++) begin
        for (int index = 0; index < 16; index++) begin
          addr          = '0;
          addr.kind     = tsp_mon_kind_e'(kind);
          addr.snapshot = snap[0];
          addr.index    = 4'(index);
          rd_valid      = 1'b1;
          rd_addr       = addr;
          @(posedge clk);
          #1;
          rd_valid = 1'b0;
          check(64'(rd_data) == model.value(addr), $sformatf(
                "%s kind %0d snap %0d index %0d: got %0d expected %0d",
                label,
                kind,
                snap,
                index,
                rd_data,
                model.value(
                    addr
                )
                ));
          check(64'(rd_data_small) == model_small.value(addr), $sformatf(
                "%s small kind %0d snap %0d index %0d: got %0d expected %0d",
                label,
                kind,
                snap,
                index,
                rd_data_small,
                model_small.value(
                    addr
                )
                ));
        end
      end
    end
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    tsp_mon_evt_t e;
    tsp_set_t     set;
    int unsigned  snapshots_with_event;

    passed               = 0;
    failed               = 0;
    cycle                = 0;
    snapshots_with_event = 0;
    model                = new(EPOCH_CNT_W, OCC_CNT_W);
    model_small          = new(SMALL_EPOCH_W, SMALL_OCC_W);
    foreach (epoch_flop[s]) epoch_flop[s] = 0;
    epoch_set_last = '0;
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;

    // reset values
    read_all("after reset");

    // directed: an increment in the snapshot cycle counts in the ending epoch
    e             = '0;
    e.color       = 4'd5;
    e.hit         = 1'b1;
    e.first_touch = 1'b1;
    cycle_step(1'b1, e, 1'b0, '0, 1'b0);
    cycle_step(1'b1, e, 1'b1, '0, 1'b0);
    cycle_step(1'b1, e, 1'b0, '0, 1'b0);
    read_all("snapshot with increment");
    check(model.snap_hits[5] == 2 && model.hits[5] == 1, "model: snapshot cycle rule");

    // directed: a clear wins over a set of the epoch-valid flop
    set = tsp_set_t'(17);
    cycle_step(1'b0, '0, 1'b0, set, 1'b0);
    cycle_step(1'b0, '0, 1'b0, set, 1'b1);
    cycle_step(1'b0, '0, 1'b0, set, 1'b0);
    check(epoch_flop[17] == 1, "model: flop 17 set");
    cycle_step(1'b0, '0, 1'b0, set, 1'b0);
    cycle_step(1'b0, '0, 1'b1, set, 1'b1);
    cycle_step(1'b0, '0, 1'b0, set, 1'b0);
    check(epoch_flop[17] == 0, "model: clear wins over set");

    // directed: allocation and eviction of one color in one event
    e = '0;
    e.alloc = 1'b1;
    e.alloc_color = 4'd9;
    e.alloc_part = 4'd2;
    repeat (3) cycle_step(1'b1, e, 1'b0, '0, 1'b0);
    e.evict = 1'b1;
    e.evict_color = 4'd9;
    e.evict_part = 4'd2;
    cycle_step(1'b1, e, 1'b0, '0, 1'b0);
    read_all("alloc and evict together");

    // directed: ways lost to a tag error in one pass, three partitions, one
    // of them lowered below what it holds, alongside an allocation
    e = '0;
    e.alloc = 1'b1;
    e.alloc_color = 4'd6;
    e.alloc_part = 4'd4;
    repeat (3) cycle_step(1'b1, e, 1'b0, '0, 1'b0);
    e.alloc_part = 4'd5;
    cycle_step(1'b1, e, 1'b0, '0, 1'b0);
    begin
      logic      [NUM_WAYS-1:0] ways;
      tsp_part_t [NUM_WAYS-1:0] parts;
      ways      = '0;
      parts     = '0;
      ways[1]   = 1'b1;
      parts[1]  = 4'd4;
      ways[7]   = 1'b1;
      parts[7]  = 4'd4;
      ways[12]  = 1'b1;
      parts[12] = 4'd5;
      ways[15]  = 1'b1;
      parts[15] = 4'd9;
      parts[3]  = 4'd5;
      cycle_step(1'b1, e, 1'b0, '0, 1'b0, 1'b1, 4'd6, ways, parts);
      cycle_step(1'b1, e, 1'b0, '0, 1'b0);
    end
    read_all("lost ways");
    check(model.occ_color[6] == 2 && model.occ_part[4] == 1 && model.occ_part[5] == 2 &&
          model.occ_part[9] == 0, "model: lost ways lowered");

    // random rounds: traffic, snapshots, flop sets and reads
    for (int round = 0; round < NUM_ROUNDS; round++) begin
      int unsigned length;
      length = $urandom_range(20, 200);
      for (int i = 0; i < length; i++) begin
        bit v;
        bit snap;
        v    = ($urandom_range(0, 3) != 0);
        snap = ($urandom_range(0, 40) == 0);
        e    = random_event(1'b1);
        if (snap && v) snapshots_with_event++;
        set = tsp_set_t'($urandom_range(0, 63));
        if ($urandom_range(0, 15) == 0) begin
          logic      [NUM_WAYS-1:0] ways;
          tsp_part_t [NUM_WAYS-1:0] parts;
          ways = '0;
          for (int w = 0; w < NUM_WAYS; w++) begin
            ways[w]  = ($urandom_range(0, 7) == 0);
            parts[w] = tsp_part_t'($urandom_range(0, 3));
          end
          cycle_step(v, e, snap, set, $urandom_range(0, 1) == 1, 1'b1,
                     tsp_local_color_t'($urandom_range(0, 3)), ways, parts);
        end else begin
          cycle_step(v, e, snap, set, $urandom_range(0, 1) == 1);
        end
      end
      read_all($sformatf("round %0d", round));
    end

    // saturation of the small counters
    e = '0;
    e.color = 4'd3;
    e.hit = 1'b1;
    e.first_touch = 1'b1;
    e.alloc = 1'b1;
    e.alloc_color = 4'd3;
    e.alloc_part = 4'd7;
    repeat (40) cycle_step(1'b1, e, 1'b0, '0, 1'b0);
    read_all("saturation");
    check(model_small.hits[3] == (1 << SMALL_EPOCH_W) - 1, "model: small hits saturated");
    check(model_small.occ_color[3] == (1 << SMALL_OCC_W) - 1, "model: small occupancy saturated");
    cycle_step(1'b1, e, 1'b1, '0, 1'b0);
    read_all("saturated snapshot");

    // the advisor's usage saturates at 16 bits while the counter goes on
    e = '0;
    e.color = 4'd11;
    e.hit = 1'b1;
    e.first_touch = 1'b1;
    repeat (70000) cycle_step(1'b1, e, 1'b0, '0, 1'b0);
    cycle_step(1'b0, e, 1'b1, '0, 1'b0);
    read_all("usage above 16 bits");
    check(model.snap_usage[11] > 65535, "model: snapshot usage above 16 bits");

    // reset in the middle of traffic, then an event in the first cycle after it
    for (int i = 0; i < 50; i++) begin
      e = random_event(1'b1);
      cycle_step(1'b1, e, 1'b0, tsp_set_t'($urandom_range(0, 63)), 1'b1);
    end
    rst_n = 1'b0;
    evt_valid = 1'b1;
    snapshot = 1'b1;
    epoch_set_valid = 1'b1;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model = new(EPOCH_CNT_W, OCC_CNT_W);
    model_small = new(SMALL_EPOCH_W, SMALL_OCC_W);
    foreach (epoch_flop[s]) epoch_flop[s] = 0;
    epoch_set_last = '0;
    e = '0;
    e.color = 4'd1;
    e.miss = 1'b1;
    e.alloc = 1'b1;
    e.alloc_color = 4'd1;
    e.alloc_part = 4'd1;
    cycle_step(1'b1, e, 1'b0, tsp_set_t'(5), 1'b1);
    cycle_step(1'b0, '0, 1'b0, tsp_set_t'(0), 1'b0);
    check(epoch_flop[0] == 1, "model: flop 0 set in the first cycle after reset");
    read_all("after a reset in traffic");

    check(snapshots_with_event > 0, "random traffic reached a snapshot with an event");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_color_mon failed");
    $finish;
  end

endmodule
