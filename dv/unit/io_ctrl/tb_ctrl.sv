// ============================================================================
// tb_ctrl.sv : control block unit testbench through APB
// ============================================================================

`timescale 1ns / 1ps

module tb;

  import tsp_pkg::*;
  import tsp_adv_pkg::*;
  import tsp_ctrl_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                                             psel = 0;
  logic                                             penable = 0;
  logic                                             pwrite = 0;
  logic            [          15:0]                 paddr = 0;
  logic            [          31:0]                 pwdata = 0;
  logic                                             pready;
  logic            [          31:0]                 prdata;
  logic                                             pslverr;
  logic                                             irq;
  logic            [NUM_SLICES-1:0]                 sf_valid = '0;
  logic            [NUM_SLICES-1:0]                 sf_ready;
  tsp_fault_t      [NUM_SLICES-1:0]                 sf = '0;
  tsp_fault_lost_t [NUM_SLICES-1:0]                 sf_lost = '0;
  logic                                             ttf_valid = 0;
  logic                                             ttf_ready;
  tsp_fault_t                                       ttf = '0;
  logic                                             iof_valid = 0;
  logic                                             iof_ready;
  tsp_fault_t                                       iof = '0;
  logic                                             tt_valid;
  logic                                             tt_ready = 0;
  logic                                             tt_permit;
  tsp_pa_page_t                                     tt_page;
  logic                                             tt_permitted;
  logic                                             tt_rsp_valid = 0;
  logic                                             tt_rsp_present = 0;
  logic                                             tt_rsp_moving = 0;
  logic                                             tt_rsp_err = 0;
  tsp_color_t                                       tt_rsp_color = 0;
  logic            [NUM_SLICES-1:0]                 mon_valid;
  tsp_mon_addr_t                                    mon_addr;
  logic            [NUM_SLICES-1:0][          31:0] mon_data = '0;
  logic            [ NUM_PARTS-1:0][NUM_COLORS-1:0] part_mask;
  logic                                             snapshot;
  logic            [          31:0]                 token_rate;
  logic            [          31:0]                 token_depth;
  logic            [          31:0]                 adv_weights;
  logic                                             mig_cmd_valid;
  logic                                             mig_cmd_ready = 0;
  tsp_mig_cmd_t                                     mig_cmd;
  logic                                             mig_cpl_valid = 0;
  logic                                             mig_cpl_ready;
  tsp_cpl_t                                         mig_cpl = '0;
  logic            [NUM_SLICES-1:0]                 trk_lookup_valid;
  tsp_page_t                                        trk_lookup_page;
  logic            [NUM_SLICES-1:0]                 trk_lookup_rsp_valid = '0;
  logic            [NUM_SLICES-1:0]                 trk_lookup_found = '0;
  tsp_trk_counts_t [NUM_SLICES-1:0]                 trk_lookup_counts = '0;
  logic            [NUM_SLICES-1:0]                 trk_rd_valid;
  tsp_trk_addr_t                                    trk_rd_addr;
  tsp_trk_word_t   [NUM_SLICES-1:0]                 trk_rd_data = '0;
  tsp_usage_row_t  [NUM_SLICES-1:0]                 usage = '0;

  tsp_ctrl u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .init_done_i         (init_done),
      .psel_i              (psel),
      .penable_i           (penable),
      .pwrite_i            (pwrite),
      .paddr_i             (paddr),
      .pwdata_i            (pwdata),
      .pstrb_i             (4'hf),
      .pprot_i             (3'd0),
      .pready_o            (pready),
      .prdata_o            (prdata),
      .pslverr_o           (pslverr),
      .irq_o               (irq),
      .slice_fault_valid_i (sf_valid),
      .slice_fault_ready_o (sf_ready),
      .slice_fault_i       (sf),
      .slice_fault_lost_i  (sf_lost),
      .tt_fault_valid_i    (ttf_valid),
      .tt_fault_ready_o    (ttf_ready),
      .tt_fault_i          (ttf),
      .io_fault_valid_i    (iof_valid),
      .io_fault_ready_o    (iof_ready),
      .io_fault_i          (iof),
      .tt_cmd_valid_o      (tt_valid),
      .tt_cmd_ready_i      (tt_ready),
      .tt_cmd_permit_o     (tt_permit),
      .tt_cmd_page_o       (tt_page),
      .tt_cmd_permitted_o  (tt_permitted),
      .tt_cmd_rsp_valid_i  (tt_rsp_valid),
      .tt_cmd_rsp_present_i(tt_rsp_present),
      .tt_cmd_rsp_moving_i (tt_rsp_moving),
      .tt_cmd_rsp_err_i    (tt_rsp_err),
      .tt_cmd_rsp_color_i  (tt_rsp_color),
      .mig_cmd_valid_o     (mig_cmd_valid),
      .mig_cmd_ready_i     (mig_cmd_ready),
      .mig_cmd_o           (mig_cmd),
      .mig_cpl_valid_i     (mig_cpl_valid),
      .mig_cpl_ready_o     (mig_cpl_ready),
      .mig_cpl_i           (mig_cpl),
      .trk_lookup_valid_o  (trk_lookup_valid),
      .trk_lookup_page_o   (trk_lookup_page),
      .trk_rsp_valid_i     (trk_lookup_rsp_valid),
      .trk_rsp_found_i     (trk_lookup_found),
      .trk_rsp_counts_i    (trk_lookup_counts),
      .trk_rd_valid_o      (trk_rd_valid),
      .trk_rd_addr_o       (trk_rd_addr),
      .trk_rd_data_i       (trk_rd_data),
      .usage_i             (usage),
      .mon_rd_valid_o      (mon_valid),
      .mon_rd_addr_o       (mon_addr),
      .mon_rd_data_i       (mon_data),
      .part_mask_o         (part_mask),
      .snapshot_o          (snapshot),
      .token_rate_o        (token_rate),
      .token_depth_o       (token_depth),
      .adv_weights_o       (adv_weights)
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
    case_name   = name;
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
  // Register map of the specification
  // ==========================================================================

  localparam logic [15:0] ID = 16'h0000, STATUS = 16'h0004, IRQ_STATUS = 16'h0010;
  localparam logic [15:0] IRQ_MASK = 16'h0014, CE_COUNT = 16'h0018, UE_COUNT = 16'h001C;
  localparam logic [15:0] VIOL_COUNT = 16'h0020, FAULT_LOST = 16'h0024, EPOCH_LEN = 16'h0030;
  localparam logic [15:0] TOKEN_RATE = 16'h0034, TOKEN_DEPTH = 16'h0038, ADV_WEIGHTS = 16'h003C;
  localparam logic [15:0] FAULT_REC0 = 16'h0040, FAULT_REC1 = 16'h0044, FAULT_REC2 = 16'h0048;
  localparam logic [15:0] FAULT_POP = 16'h004C, FAULT_COUNT = 16'h0050, CMD_ARG0 = 16'h0060;
  localparam logic [15:0] CMD_ARG1 = 16'h0064, CMD_ARG2 = 16'h0068, CMD_PUSH = 16'h006C;
  localparam logic [15:0] CPL0 = 16'h0070, CPL1 = 16'h0074, CPL_POP = 16'h0078;
  localparam logic [15:0] MON_SEL = 16'h0080, MON_DATA = 16'h0084, PART_MASK = 16'h0200;
  localparam logic [15:0] CPL2 = 16'h007C, TRK_SEL = 16'h0088, TRK_DATA = 16'h008C;
  localparam logic [15:0] ADV_MASK = 16'h0100;

  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_W1C,
    ACC_WO
  } acc_e;

  typedef struct {
    logic [15:0] addr;
    acc_e        acc;
    logic [31:0] reset;
    logic [31:0] rw_bits;
    string       name;
  } reg_t;

  reg_t regs[$];

  initial begin
    regs.push_back('{ID, ACC_RO, 32'h5453_5001, 0, "ID"});
    regs.push_back('{STATUS, ACC_RO, 32'h0, 0, "STATUS"});
    regs.push_back('{IRQ_STATUS, ACC_W1C, 32'h0, 0, "IRQ_STATUS"});
    regs.push_back('{IRQ_MASK, ACC_RW, 32'h0, 32'h7f, "IRQ_MASK"});
    regs.push_back('{CE_COUNT, ACC_RO, 32'h0, 0, "CE_COUNT"});
    regs.push_back('{UE_COUNT, ACC_RO, 32'h0, 0, "UE_COUNT"});
    regs.push_back('{VIOL_COUNT, ACC_RO, 32'h0, 0, "VIOL_COUNT"});
    regs.push_back('{FAULT_LOST, ACC_RO, 32'h0, 0, "FAULT_LOST"});
    regs.push_back('{EPOCH_LEN, ACC_RW, 32'h0, 32'hffff_ffff, "EPOCH_LEN"});
    regs.push_back('{TOKEN_RATE, ACC_RW, 32'h2d, 32'hffff_ffff, "TOKEN_RATE"});
    regs.push_back('{TOKEN_DEPTH, ACC_RW, 32'h10, 32'hffff_ffff, "TOKEN_DEPTH"});
    regs.push_back('{ADV_WEIGHTS, ACC_RW, 32'h1000_1000, 32'hffff_ffff, "ADV_WEIGHTS"});
    regs.push_back('{FAULT_REC0, ACC_RO, 32'h0, 0, "FAULT_REC0"});
    regs.push_back('{FAULT_REC1, ACC_RO, 32'h0, 0, "FAULT_REC1"});
    regs.push_back('{FAULT_REC2, ACC_RO, 32'h0, 0, "FAULT_REC2"});
    regs.push_back('{FAULT_POP, ACC_WO, 32'h0, 0, "FAULT_POP"});
    regs.push_back('{FAULT_COUNT, ACC_RO, 32'h0, 0, "FAULT_COUNT"});
    regs.push_back('{CMD_ARG0, ACC_RW, 32'h0, 32'hffff_ffff, "CMD_ARG0"});
    regs.push_back('{CMD_ARG1, ACC_RW, 32'h0, 32'hffff_ffff, "CMD_ARG1"});
    regs.push_back('{CMD_ARG2, ACC_RW, 32'h0, 32'hffff_ffff, "CMD_ARG2"});
    regs.push_back('{CMD_PUSH, ACC_WO, 32'h0, 0, "CMD_PUSH"});
    regs.push_back('{CPL0, ACC_RO, 32'h0, 0, "CPL0"});
    regs.push_back('{CPL1, ACC_RO, 32'h0, 0, "CPL1"});
    regs.push_back('{CPL_POP, ACC_WO, 32'h0, 0, "CPL_POP"});
    regs.push_back('{MON_SEL, ACC_RW, 32'h0, 32'h000f_017f, "MON_SEL"});
    regs.push_back('{MON_DATA, ACC_RO, 32'h0, 0, "MON_DATA"});
    regs.push_back('{CPL2, ACC_RO, 32'h0, 0, "CPL2"});
    regs.push_back('{TRK_SEL, ACC_RW, 32'h0, 32'h000f_1f07, "TRK_SEL"});
    regs.push_back('{TRK_DATA, ACC_RO, 32'h0, 0, "TRK_DATA"});
    for (int w = 0; w < 8; w++) begin
      regs.push_back('{ADV_MASK + 16'(4 * w), ACC_RW, 32'hffff_ffff, 32'hffff_ffff, "ADV_MASK"});
    end
  end

  // ==========================================================================
  // APB master
  // ==========================================================================

  int last_waits;

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit err);
    int waits;
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= wdata;
    @(posedge clk);
    penable <= 1'b1;
    waits = 0;
    do begin
      @(posedge clk);
      if (!pready) waits++;
      check(waits < 50, "no pready");
    end while (!pready && waits < 50);
    rdata = prdata;
    err = pslverr;
    last_waits = waits;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic wr(logic [15:0] addr, logic [31:0] data, bit exp_err = 0);
    logic [31:0] r;
    bit          e;
    apb(1'b1, addr, data, r, e);
    check(e == exp_err, $sformatf("write %h: pslverr %0d, expected %0d", addr, e, exp_err));
  endtask

  task automatic rd(logic [15:0] addr, output logic [31:0] data, input bit exp_err = 0);
    bit e;
    apb(1'b0, addr, 0, data, e);
    check(e == exp_err, $sformatf("read %h: pslverr %0d, expected %0d", addr, e, exp_err));
  endtask

  task automatic rd_check(logic [15:0] addr, logic [31:0] expected, string what = "");
    logic [31:0] v;
    rd(addr, v);
    check(v == expected, $sformatf("%s read %h = %h, expected %h", what, addr, v, expected));
  endtask

  // ==========================================================================
  // Fault sources
  // ==========================================================================

  typedef struct {
    int         src;
    tsp_fault_t rec;
  } inj_t;

  inj_t inj_q[$];

  function automatic tsp_fault_t make_rec(tsp_fault_e kind, int unit, logic [3:0] core,
                                          logic [3:0] part, logic [49:0] line);
    tsp_fault_t r;
    r.kind    = kind;
    r.unit    = 5'(unit);
    r.from_io = (unit == 16);
    r.core    = core;
    r.part    = part;
    r.line    = line;
    return r;
  endfunction

  // one record per source at a time, held until taken
  always @(posedge clk) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (sf_valid[s] && sf_ready[s]) sf_valid[s] <= 1'b0;
    end
    if (ttf_valid && ttf_ready) ttf_valid <= 1'b0;
    if (iof_valid && iof_ready) iof_valid <= 1'b0;
    if (inj_q.size() > 0) begin
      inj_t i;
      bit   busy;
      i = inj_q[0];
      if (i.src < 16) busy = sf_valid[i.src] && !sf_ready[i.src];
      else if (i.src == 16) busy = ttf_valid && !ttf_ready;
      else busy = iof_valid && !iof_ready;
      if (!busy) begin
        void'(inj_q.pop_front());
        if (i.src < 16) begin
          sf_valid[i.src] <= 1'b1;
          sf[i.src]       <= i.rec;
        end else if (i.src == 16) begin
          ttf_valid <= 1'b1;
          ttf       <= i.rec;
        end else begin
          iof_valid <= 1'b1;
          iof       <= i.rec;
        end
      end
    end
  end

  task automatic inject(int src, tsp_fault_t rec);
    inj_t i;
    i.src = src;
    i.rec = rec;
    inj_q.push_back(i);
  endtask

  task automatic settle();
    while (inj_q.size() > 0 || sf_valid != 0 || ttf_valid || iof_valid) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  function automatic logic [31:0] rec_word0(tsp_fault_t r);
    return {1'b1, 3'd0, 4'(r.kind), 3'd0, r.unit, 4'd0, r.core, 4'd0, r.part};
  endfunction

  // ==========================================================================
  // Translation table and monitor responders
  // ==========================================================================

  logic            [7:0] tt_entry      [logic [35:0]];
  bit                    tt_perm       [logic [35:0]];
  bit                    tt_hold = 0;
  int                    tt_cmds = 0;
  int                    snapshots = 0;
  longint unsigned       snap_cycles   [$];
  bit                    mon_live = 0;

  bit                    tt_moving     [logic [35:0]];
  bit                    tt_damaged    [logic [35:0]];

  typedef struct {
    longint unsigned due;
    bit              present;
    bit              moving;
    bit              err;
    logic [7:0]      color;
  } tt_ans_t;
  tt_ans_t tt_ans_q[$];

  function automatic logic [31:0] mon_value(int s, tsp_mon_addr_t a);
    return {8'(s), 8'(a.kind), 8'(a.snapshot), 8'(a.index)} ^ 32'h1357_0000;
  endfunction

  always @(posedge clk) begin
    tt_rsp_valid <= 1'b0;
    if (tt_valid && tt_ready) begin
      tt_ans_t a;
      tt_cmds++;
      a.due = cycle + longint'($urandom_range(1, 3));
      a.present = tt_entry.exists(tt_page);
      a.color = a.present ? tt_entry[tt_page] : tt_page[7:0];
      a.moving = a.present && tt_moving.exists(tt_page);
      a.err = tt_damaged.exists(tt_page);
      if (tt_permit && a.present && !a.err) tt_perm[tt_page] = tt_permitted;
      tt_ans_q.push_back(a);
    end
    if (tt_ans_q.size() > 0 && tt_ans_q[0].due <= cycle) begin
      tt_ans_t a;
      a = tt_ans_q.pop_front();
      tt_rsp_valid   <= 1'b1;
      tt_rsp_present <= a.present;
      tt_rsp_moving  <= a.moving;
      tt_rsp_err     <= a.err;
      tt_rsp_color   <= a.color;
    end
    tt_ready <= !tt_hold && ($urandom_range(0, 3) != 0);
    if (snapshot) begin
      snapshots++;
      snap_cycles.push_back(cycle);
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      mon_data[s] <= (mon_valid[s] && mon_live) ?
          mon_value(s, mon_addr) : (mon_live ? 32'hdead_beef : 32'h0);
    end
  end

  // ==========================================================================
  // Tracker, usage and migration engine responders
  // ==========================================================================

  // The tracker answers two cycles after a lookup from its table, keyed by
  // slice and page name.
  tsp_trk_counts_t trk_table           [int][tsp_page_t];
  int              trk_lookups = 0;
  int              trk_last_slice = -1;
  tsp_page_t       trk_last_page;
  bit              trk_live = 0;

  function automatic logic [31:0] trk_value(int s, tsp_trk_addr_t a);
    return {8'(s), 8'(a.entry), 8'(a.word), 8'h5c} ^ 32'h2468_0000;
  endfunction

  always @(posedge clk) begin
    logic [NUM_SLICES-1:0] hit_next;
    trk_lookup_rsp_valid <= '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (trk_lookup_valid[s]) begin
        trk_lookups++;
        trk_last_slice = s;
        trk_last_page  = trk_lookup_page;
        fork
          automatic int        slice = s;
          automatic tsp_page_t page = trk_lookup_page;
          begin
            @(posedge clk);
            trk_lookup_rsp_valid[slice] <= 1'b1;
            trk_lookup_found[slice] <= trk_table.exists(slice) && trk_table[slice].exists(page);
            trk_lookup_counts[slice] <= (trk_table.exists(
                slice
            ) && trk_table[slice].exists(
                page
            )) ? trk_table[slice][page] : '0;
          end
        join_none
      end
      trk_rd_data[s] <= (trk_rd_valid[s] && trk_live) ? trk_value(
          s, trk_rd_addr
      ) : (trk_live ? 32'hdead_beef : 32'h0);
    end
  end

  // The engine takes a MIGRATE when ready and returns the completions queued
  // for it, holding each until it is taken.
  tsp_mig_cmd_t mig_taken          [$];
  tsp_cpl_t     mig_cpl_q          [$];
  int           mig_cpls_taken = 0;

  always @(posedge clk) begin
    if (mig_cmd_valid && mig_cmd_ready) mig_taken.push_back(mig_cmd);
    if (mig_cpl_valid && mig_cpl_ready) begin
      mig_cpls_taken++;
      void'(mig_cpl_q.pop_front());
    end
    if (mig_cpl_q.size() > 0) begin
      mig_cpl_valid <= 1'b1;
      mig_cpl       <= mig_cpl_q[0];
    end else begin
      mig_cpl_valid <= 1'b0;
    end
  end

  task automatic push_cmd(logic [3:0] op, logic [7:0] tag, logic [31:0] a0, logic [31:0] a1,
                          logic [31:0] a2, bit exp_err = 0);
    wr(CMD_ARG0, a0);
    wr(CMD_ARG1, a1);
    wr(CMD_ARG2, a2);
    wr(CMD_PUSH, {16'd0, tag, 4'd0, op}, exp_err);
  endtask

  task automatic expect_cpl(logic [3:0] op, logic [7:0] tag, logic [3:0] status,
                            logic [31:0] result, logic [31:0] result2 = 0);
    logic [31:0] v;
    int          n;
    n = 0;
    do begin
      rd(CPL0, v);
      n++;
    end while (!v[31] && n < 100);
    check(v == {1'b1, 11'd0, status, 4'd0, op, tag}, $sformatf(
          "CPL0 %h, expected op %0d tag %h status %0d", v, op, tag, status));
    rd_check(CPL1, result, "CPL1");
    rd_check(CPL2, result2, "CPL2");
    wr(CPL_POP, 32'h0);
  endtask

  // ==========================================================================
  // Test cases
  // ==========================================================================

  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog expired");
  end

  initial begin : test
    logic       [31:0] v;
    logic       [31:0] words[16] [8];
    tsp_fault_t        recs [ $];
    int                n;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    begin_case("reset values");
    foreach (regs[i]) rd_check(regs[i].addr, regs[i].reset, regs[i].name);
    for (int a = 0; a < 128; a++) rd_check(PART_MASK + 16'(4 * a), 32'hffff_ffff, "PART_MASK");
    check(part_mask == '1, "part_mask_o after reset");
    check(!irq && !snapshot, "irq or snapshot after reset");
    check(token_rate == 32'h2d && token_depth == 32'h10 && adv_weights == 32'h1000_1000,
          "configuration outputs after reset");
    end_case();

    begin_case("access types");
    foreach (regs[i]) begin
      if (regs[i].acc == ACC_RO) begin
        wr(regs[i].addr, 32'ha5a5_a5a5, 1'b1);
        rd_check(regs[i].addr, regs[i].reset, {regs[i].name, " after refused write"});
      end else if (regs[i].acc == ACC_RW) begin
        wr(regs[i].addr, 32'h5a5a_5a5a & regs[i].rw_bits);
        rd_check(regs[i].addr, 32'h5a5a_5a5a & regs[i].rw_bits, regs[i].name);
        wr(regs[i].addr, regs[i].rw_bits);
        rd_check(regs[i].addr, regs[i].rw_bits, regs[i].name);
        wr(regs[i].addr, regs[i].reset);
      end else if (regs[i].acc == ACC_WO) begin
        rd_check(regs[i].addr, 32'h0, regs[i].name);
      end
    end
    foreach (regs[i]) begin
      if (regs[i].acc == ACC_RW) rd_check(regs[i].addr, regs[i].reset, regs[i].name);
    end
    end_case();

    begin_case("unmapped addresses");
    begin
      logic [15:0] holes[$] = '{
          16'h0008,
          16'h000C,
          16'h0028,
          16'h002C,
          16'h0054,
          16'h005C,
          16'h0090,
          16'h00FC,
          16'h0102,
          16'h0120,
          16'h01FC,
          16'h0400,
          16'h8000,
          16'hFFFC
      };
      foreach (holes[i]) begin
        rd(holes[i], v, 1'b1);
        wr(holes[i], 32'hffff_ffff, 1'b1);
      end
    end
    rd_check(EPOCH_LEN, 32'h0);
    check(part_mask == '1, "part_mask_o changed by an unmapped write");
    end_case();

    begin_case("partition masks");
    for (int p = 0; p < 16; p++) begin
      for (int w = 0; w < 8; w++) begin
        words[p][w] = $urandom;
        wr(PART_MASK + 16'(32 * p + 4 * w), words[p][w]);
      end
    end
    for (int p = 0; p < 16; p++) begin
      for (int w = 0; w < 8; w++) begin
        rd_check(PART_MASK + 16'(32 * p + 4 * w), words[p][w], "PART_MASK");
        check(part_mask[p][32*w+:32] == words[p][w], $sformatf("part_mask_o[%0d] word %0d", p, w));
      end
    end
    end_case();

    begin_case("STATUS.INIT_DONE");
    rd_check(STATUS, 32'h0);
    init_done <= 1'b1;
    rd_check(STATUS, 32'h1);
    end_case();

    begin_case("fault records, counters and interrupt causes");
    recs.delete();
    recs.push_back(make_rec(FAULT_PART_VIOL, 3, 4'h7, 4'h2, 50'h3_1234_5678_9abc));
    recs.push_back(make_rec(FAULT_TAG_CE, 5, 4'h0, 4'h0, 50'h0_0000_0000_0001));
    recs.push_back(make_rec(FAULT_TAG_UE, 15, 4'h1, 4'h3, 50'h2_aaaa_5555_0000));
    recs.push_back(make_rec(FAULT_DATA_CE, 0, 4'h2, 4'h4, 50'h1_ffff_ffff_ffff));
    recs.push_back(make_rec(FAULT_DATA_UE, 9, 4'hf, 4'hf, 50'h0_dead_beef_0123));
    recs.push_back(make_rec(FAULT_MEM_RD_ERR, 12, 4'h3, 4'h1, 50'h3_ffff_0000_ffff));
    recs.push_back(make_rec(FAULT_MEM_WR_ERR, 16, 4'h0, 4'h9, 50'h0_0000_1000_0040));
    recs.push_back(make_rec(FAULT_IO_BURST, 16, 4'h0, 4'h5, 50'h1_2345_0000_0000));
    recs.push_back(make_rec(FAULT_TT_CE, 17, 4'h0, 4'h0, 50'h0_0123_4567_8000));
    recs.push_back(make_rec(FAULT_TT_UE, 17, 4'h0, 4'h0, 50'h2_0000_0abc_d000));
    foreach (recs[i]) inject((i == 6 || i >= 8) ? 16 : (i == 7) ? 17 : int'(recs[i].unit), recs[i]);
    settle();
    rd_check(FAULT_COUNT, 32'd10);
    rd_check(STATUS, 32'h9);
    rd_check(CE_COUNT, 32'd3);
    rd_check(UE_COUNT, 32'd3);
    rd_check(VIOL_COUNT, 32'd1);
    rd_check(FAULT_LOST, 32'd0);
    rd_check(IRQ_STATUS, 32'b100_1111);
    check(!irq, "irq with every cause masked");
    foreach (recs[i]) begin
      rd_check(FAULT_REC0, rec_word0(recs[i]), "FAULT_REC0");
      rd_check(FAULT_REC1, recs[i].line[31:0], "FAULT_REC1");
      rd_check(FAULT_REC2, {14'd0, recs[i].line[49:32]}, "FAULT_REC2");
      wr(FAULT_POP, 32'h0);
    end
    rd_check(FAULT_COUNT, 32'd0);
    rd_check(FAULT_REC0, 32'h0, "empty log");
    wr(FAULT_POP, 32'h0);
    rd_check(FAULT_COUNT, 32'd0);
    end_case();

    begin_case("W1C interrupt status and masked irq");
    wr(IRQ_MASK, 32'h30);
    @(posedge clk);
    check(!irq, "irq from a cause that is not set");
    wr(IRQ_MASK, 32'h02);
    @(posedge clk);
    check(irq, "irq with FATAL set and enabled");
    wr(IRQ_STATUS, 32'h02);
    rd_check(IRQ_STATUS, 32'b100_1101);
    @(posedge clk);
    check(!irq, "irq after W1C of FATAL");
    wr(IRQ_STATUS, 32'h0);
    rd_check(IRQ_STATUS, 32'b100_1101, "writing zero");
    wr(IRQ_STATUS, 32'h7f);
    rd_check(IRQ_STATUS, 32'h0);
    wr(IRQ_MASK, 32'h00);
    end_case();

    begin_case("translation-table records raise FATAL and CE");
    wr(IRQ_STATUS, 32'h7f);
    rd(UE_COUNT, v);
    n = int'(v);
    inject(16, make_rec(FAULT_TT_UE, 17, 4'h0, 4'h0, 50'h0_0000_0001_2000));
    settle();
    rd_check(IRQ_STATUS, 32'b000_0010, "TT_UE alone");
    rd_check(UE_COUNT, 32'(n + 1));
    wr(IRQ_STATUS, 32'h7f);
    inject(16, make_rec(FAULT_TT_CE, 17, 4'h0, 4'h0, 50'h0_0000_0001_3000));
    settle();
    rd_check(IRQ_STATUS, 32'b100_0000, "TT_CE alone");
    wr(IRQ_MASK, 32'h42);
    @(posedge clk);
    check(irq, "irq with CE enabled");
    wr(IRQ_STATUS, 32'h40);
    @(posedge clk);
    check(!irq, "irq after W1C of CE");
    wr(IRQ_MASK, 32'h0);
    rd_check(FAULT_COUNT, 32'd2);
    wr(FAULT_POP, 32'h0);
    wr(FAULT_POP, 32'h0);
    wr(IRQ_STATUS, 32'h7f);
    end_case();

    begin_case("log full drops records");
    for (int i = 0; i < 33; i++)
    inject(i % 18, make_rec(FAULT_PART_VIOL, i % 16, 4'(i), 4'(i), 50'(i)));
    settle();
    rd_check(FAULT_COUNT, 32'd32);
    rd_check(FAULT_LOST, 32'd1);
    rd_check(VIOL_COUNT, 32'd34);
    rd_check(IRQ_STATUS, 32'b010_0100);
    wr(FAULT_POP, 32'h0);
    inject(2, make_rec(FAULT_DATA_UE, 2, 4'd0, 4'd0, 50'h77));
    settle();
    rd_check(FAULT_COUNT, 32'd32);
    rd_check(FAULT_LOST, 32'd1);
    for (int i = 0; i < 32; i++) wr(FAULT_POP, 32'h0);
    rd_check(FAULT_COUNT, 32'd0);
    wr(IRQ_STATUS, 32'h7f);
    end_case();

    begin_case("correctable records stop at half full");
    for (int i = 0; i < 15; i++) inject(0, make_rec(FAULT_MEM_RD_ERR, 0, 4'd0, 4'd0, 50'(i)));
    settle();
    inject(1, make_rec(FAULT_DATA_CE, 1, 4'd0, 4'd0, 50'h100));
    settle();
    rd_check(FAULT_COUNT, 32'd16, "CE at 15 is logged");
    rd_check(FAULT_LOST, 32'd1);
    inject(1, make_rec(FAULT_TAG_CE, 1, 4'd0, 4'd0, 50'h101));
    settle();
    rd_check(FAULT_COUNT, 32'd16, "CE at 16 is dropped");
    rd_check(FAULT_LOST, 32'd2);
    rd_check(CE_COUNT, 32'd6);
    rd_check(IRQ_STATUS, 32'b110_1000);
    inject(3, make_rec(FAULT_TAG_UE, 3, 4'd0, 4'd0, 50'h102));
    settle();
    rd_check(FAULT_COUNT, 32'd17, "UE past half full is logged");
    for (int i = 0; i < 17; i++) wr(FAULT_POP, 32'h0);
    wr(IRQ_STATUS, 32'h7f);
    end_case();

    begin_case("every record a slice drops is counted");
    @(posedge clk);
    sf_lost[0]  <= 3'd3;
    sf_lost[5]  <= 3'd6;
    sf_lost[10] <= 3'd1;
    sf_lost[15] <= 3'd7;
    @(posedge clk);
    for (int i = 0; i < NUM_SLICES; i++) sf_lost[i] <= 3'd7;
    @(posedge clk);
    sf_lost <= '0;
    repeat (3) @(posedge clk);
    rd_check(FAULT_LOST, 32'd131);
    rd_check(IRQ_STATUS, 32'b010_0000);
    wr(IRQ_STATUS, 32'h7f);
    end_case();

    begin_case("TT_LOOKUP and TT_PERMIT");
    tt_entry[36'h1_2345_6789] = 8'hc3;
    wr(IRQ_MASK, 32'h10);
    push_cmd(4'd2, 8'h11, 32'h2345_6789, 32'h0, 32'h1);
    expect_cpl(4'd2, 8'h11, 4'd0, 32'h0000_01c3);
    rd_check(IRQ_STATUS, 32'h10);
    check(irq, "irq on CPL");
    wr(IRQ_STATUS, 32'h10);
    push_cmd(4'd2, 8'h12, 32'h0000_0abc, 32'h0, 32'h0);
    expect_cpl(4'd2, 8'h12, 4'd0, 32'h0000_00bc);
    tt_entry[36'h0_0000_1234]  = 8'h5e;
    tt_moving[36'h0_0000_1234] = 1;
    push_cmd(4'd2, 8'h15, 32'h0000_1234, 32'h0, 32'h0);
    expect_cpl(4'd2, 8'h15, 4'd0, 32'h0000_035e);
    push_cmd(4'd5, 8'h13, 32'h2345_6789, 32'h1, 32'h1);
    expect_cpl(4'd5, 8'h13, 4'd0, 32'h0);
    check(tt_perm.exists(36'h1_2345_6789) && tt_perm[36'h1_2345_6789] == 1'b1, "permit bit sent");
    push_cmd(4'd5, 8'h14, 32'h0000_0abc, 32'h1, 32'h0);
    expect_cpl(4'd5, 8'h14, 4'd1, 32'h0);
    // a moving page sets result bit 9, an uncorrectable set gives TT_ERROR
    tt_entry[36'h0_0000_5a5a] = 8'h17;
    tt_moving[36'h0_0000_5a5a] = 1'b1;
    push_cmd(4'd2, 8'h15, 32'h0000_5a5a, 32'h0, 32'h0);
    expect_cpl(4'd2, 8'h15, 4'd0, 32'h0000_0317);
    tt_damaged[36'h0_0000_7777] = 1'b1;
    push_cmd(4'd2, 8'h16, 32'h0000_7777, 32'h0, 32'h0);
    expect_cpl(4'd2, 8'h16, 4'd9, 32'h0);
    push_cmd(4'd5, 8'h17, 32'h0000_7777, 32'h1, 32'h0);
    expect_cpl(4'd5, 8'h17, 4'd9, 32'h0);
    wr(IRQ_MASK, 32'h0);
    wr(IRQ_STATUS, 32'h7f);
    end_case();

    begin_case("SNAPSHOT and bad commands");
    n = snapshots;
    push_cmd(4'd4, 8'h21, 0, 0, 0);
    expect_cpl(4'd4, 8'h21, 4'd0, 32'h0);
    check(snapshots == n + 1, $sformatf("%0d snapshot pulses, expected 1", snapshots - n));
    push_cmd(4'd0, 8'h24, 0, 0, 0);
    push_cmd(4'd6, 8'h25, 0, 0, 0);
    push_cmd(4'd15, 8'h26, 0, 0, 0);
    expect_cpl(4'd0, 8'h24, 4'd3, 32'h0);
    expect_cpl(4'd6, 8'h25, 4'd3, 32'h0);
    expect_cpl(4'd15, 8'h26, 4'd3, 32'h0);
    rd_check(CPL0, 32'h0, "empty completion queue");
    end_case();

    begin_case("command queue full");
    tt_hold = 1;
    for (int i = 0; i < 8; i++) push_cmd(4'd2, 8'(8'h30 + i), 32'(i), 0, 0);
    rd_check(STATUS, 32'h3);
    push_cmd(4'd2, 8'h38, 32'h8, 0, 0, 1'b1);
    tt_hold = 0;
    for (int i = 0; i < 8; i++) expect_cpl(4'd2, 8'(8'h30 + i), 4'd0, 32'(i));
    rd_check(STATUS, 32'h1);
    end_case();

    begin_case("completion queue full holds the next command");
    n = snapshots;
    for (int i = 0; i < 9; i++) push_cmd(4'd4, 8'(8'h40 + i), 0, 0, 0);
    repeat (20) @(posedge clk);
    check(snapshots == n + 8, $sformatf("%0d snapshots with a full completion queue", snapshots - n
          ));
    rd_check(STATUS, 32'h5);
    for (int i = 0; i < 9; i++) expect_cpl(4'd4, 8'(8'h40 + i), 4'd0, 32'h0);
    check(snapshots == n + 9, "last command after a pop");
    end_case();

    begin_case("epoch timer");
    snap_cycles.delete();
    wr(EPOCH_LEN, 32'd10);
    repeat (45) @(posedge clk);
    wr(EPOCH_LEN, 32'd0);
    n = snap_cycles.size();
    check(n >= 3, $sformatf("%0d automatic snapshots in 45 cycles of epoch 10", n));
    for (int i = 1; i < n; i++) begin
      check(snap_cycles[i] - snap_cycles[i-1] == 10, $sformatf(
            "snapshot spacing %0d", snap_cycles[i] - snap_cycles[i-1]));
    end
    snap_cycles.delete();
    repeat (30) @(posedge clk);
    check(snap_cycles.size() == 0, "snapshot with EPOCH_LEN 0");
    end_case();

    begin_case("monitor read window");
    mon_live = 1;
    for (int i = 0; i < 6; i++) begin
      int            s;
      tsp_mon_addr_t a;
      s = $urandom_range(0, 15);
      a.kind = tsp_mon_kind_e'($urandom_range(0, 4));
      a.snapshot = $urandom_range(0, 1);
      a.index = 4'($urandom);
      wr(MON_SEL, {12'd0, 4'(s), 7'd0, a.snapshot, 1'b0, 3'(a.kind), a.index});
      rd_check(MON_DATA, mon_value(s, a), $sformatf("slice %0d", s));
      check(last_waits >= 1, "MON_DATA without wait states");
    end
    mon_live = 0;
    end_case();


    begin_case("MIGRATE waits for the engine and later commands wait behind it");
    mig_cmd_ready <= 1'b0;
    n = snapshots;
    push_cmd(4'd1, 8'h51, 32'hcafe_0123, 32'h0000_0044, 32'h0000_0009);
    push_cmd(4'd4, 8'h52, 0, 0, 0);
    repeat (20) @(posedge clk);
    check(mig_cmd_valid, "MIGRATE offered to the engine");
    check(mig_cmd.tag == 8'h51 && mig_cmd.page == 36'h9_cafe_0123 && mig_cmd.color == 8'h44,
          $sformatf(
          "MIGRATE fields tag %h page %h color %h", mig_cmd.tag, mig_cmd.page, mig_cmd.color));
    check(snapshots == n, "SNAPSHOT ran past a waiting MIGRATE");
    rd_check(CPL0, 32'h0, "no completion while the engine is busy");
    mig_cmd_ready <= 1'b1;
    expect_cpl(4'd4, 8'h52, 4'd0, 32'h0);
    check(mig_taken.size() == 1, $sformatf("%0d MIGRATEs taken", mig_taken.size()));
    mig_cpl_q.push_back('{status: CPL_VICTIM_MOVED, opcode: 4'd1, tag: 8'h51,
                        result2: 32'h0000_7a0c, result: 32'h8765_4321});
    mig_cpl_q.push_back('{status: CPL_OK, opcode: 4'd1, tag: 8'h51, result2: 32'h0,
                        result: 32'h0000_0012});
    expect_cpl(4'd1, 8'h51, 4'd6, 32'h8765_4321, 32'h0000_7a0c);
    expect_cpl(4'd1, 8'h51, 4'd0, 32'h0000_0012);
    rd_check(CPL0, 32'h0, "empty completion queue");
    end_case();

    begin_case("engine completions between in-order completions");
    for (int i = 0; i < 4; i++) push_cmd(4'd1, 8'(8'h60 + i), 32'(i), 32'(8'h80 + i), 0);
    while (mig_taken.size() < 5) @(posedge clk);
    push_cmd(4'd4, 8'h64, 0, 0, 0);
    repeat (5) @(posedge clk);
    mig_cpl_q.push_back('{status: CPL_OK, opcode: 4'd1, tag: 8'h62, result2: 0, result: 32'h2
                        });
    repeat (10) @(posedge clk);
    push_cmd(4'd0, 8'h65, 0, 0, 0);
    repeat (5) @(posedge clk);
    mig_cpl_q.push_back('{status: CPL_BUSY_PAGE, opcode: 4'd1, tag: 8'h60, result2: 0,
                        result: 0});
    repeat (10) @(posedge clk);
    expect_cpl(4'd4, 8'h64, 4'd0, 32'h0);
    expect_cpl(4'd1, 8'h62, 4'd0, 32'h2);
    expect_cpl(4'd0, 8'h65, 4'd3, 32'h0);
    expect_cpl(4'd1, 8'h60, 4'd2, 32'h0);
    for (int i = 1; i < 5; i++) begin
      check(mig_taken[i].tag == 8'(8'h5f + i) && mig_taken[i].color == 8'(8'h7f + i), $sformatf(
            "MIGRATE %0d handed over in order", i));
    end
    end_case();

    begin_case("engine completions wait for room and are never dropped");
    tt_hold = 1;
    for (int i = 0; i < 7; i++) push_cmd(4'd4, 8'(8'h70 + i), 0, 0, 0);
    push_cmd(4'd2, 8'h77, 32'h0000_0abc, 0, 0);
    repeat (10) @(posedge clk);
    mig_cpl_q.push_back('{status: CPL_OK, opcode: 4'd1, tag: 8'h61, result2: 0, result: 32'h1
                        });
    repeat (20) @(posedge clk);
    check(mig_cpl_valid && !mig_cpl_ready,
          "engine completion held while the last entry is reserved");
    n = mig_cpls_taken;
    tt_hold = 0;
    repeat (20) @(posedge clk);
    check(mig_cpls_taken == n, "engine completion taken into a full queue");
    rd_check(STATUS, 32'h5);
    for (int i = 0; i < 7; i++) expect_cpl(4'd4, 8'(8'h70 + i), 4'd0, 32'h0);
    expect_cpl(4'd2, 8'h77, 4'd0, 32'h0000_00bc);
    expect_cpl(4'd1, 8'h61, 4'd0, 32'h1);
    rd_check(CPL0, 32'h0, "empty completion queue");
    mig_cpl_q.push_back('{status: CPL_OK, opcode: 4'd1, tag: 8'h63, result2: 0, result: 32'h3
                        });
    expect_cpl(4'd1, 8'h63, 4'd0, 32'h3);
    check(mig_cpls_taken == n + 2, "every engine completion taken once");
    end_case();

    begin_case("ADVISE plumbing");
    // zero weights make every cost 0, so the lowest candidate color wins
    wr(ADV_WEIGHTS, 32'h0);
    for (int w = 0; w < 8; w++) wr(ADV_MASK + 16'(4 * w), 32'h0);
    push_cmd(4'd3, 8'h81, 32'h0000_1234, 32'h0000_0100, 0);
    expect_cpl(4'd3, 8'h81, 4'd7, 32'h0);
    wr(ADV_MASK + 16'h14, 32'h0001_0040);
    n = trk_lookups;
    push_cmd(4'd3, 8'h82, 32'h89ab_cdef, 32'h0000_0031, 32'h0000_0005);
    expect_cpl(4'd3, 8'h82, 4'd1, 32'h0);
    check(trk_lookups == n + 1 && trk_last_slice == 3, $sformatf(
          "tracker lookup in slice %0d", trk_last_slice));
    check(trk_last_page == 44'hef5_89ab_cd31, $sformatf("tracker lookup of page %h", trk_last_page
          ));
    trk_table[3][44'hef5_89ab_cd31] = '{default: 8'd9};
    push_cmd(4'd3, 8'h83, 32'h89ab_cdef, 32'h0000_0031, 32'h0000_0005);
    expect_cpl(4'd3, 8'h83, 4'd0, 32'h0000_00a6);
    n = trk_lookups;
    push_cmd(4'd3, 8'h84, 32'h0, 32'h0000_5100, 32'h0);
    expect_cpl(4'd3, 8'h84, 4'd0, 32'h0000_00a6);
    check(trk_lookups == n, "core query read the tracker");
    // alpha_B of one weighs the usage alone, which CPL1 returns above the color
    wr(ADV_WEIGHTS, 32'h0000_1000);
    for (int c = 0; c < 16; c++) usage[10][c] = 16'(16'h0100 + 16'h0011 * c);
    wr(ADV_MASK + 16'h14, 32'h0000_0000);
    push_cmd(4'd3, 8'h85, 32'h0, 32'h0000_5100, 32'h0);
    expect_cpl(4'd3, 8'h85, 4'd7, 32'h0);
    wr(ADV_MASK + 16'h14, 32'h0000_0880);
    push_cmd(4'd3, 8'h86, 32'h0, 32'h0000_5100, 32'h0);
    expect_cpl(4'd3, 8'h86, 4'd0, 32'h0001_77a7);
    wr(ADV_WEIGHTS, 32'h1000_1000);
    for (int w = 0; w < 8; w++) wr(ADV_MASK + 16'(4 * w), 32'hffff_ffff);
    end_case();

    begin_case("tracker read window");
    trk_live = 1;
    for (int i = 0; i < 6; i++) begin
      int            s;
      tsp_trk_addr_t a;
      s = $urandom_range(0, 15);
      a.entry = 5'($urandom);
      a.word = 3'($urandom);
      wr(TRK_SEL, {12'd0, 4'(s), 3'd0, a.entry, 5'd0, a.word});
      rd_check(TRK_DATA, trk_value(s, a), $sformatf("slice %0d", s));
      check(last_waits >= 1, "TRK_DATA without wait states");
    end
    trk_live = 0;
    end_case();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "failures");
    $finish;
  end

endmodule
