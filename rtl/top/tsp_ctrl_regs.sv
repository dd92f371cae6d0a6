// ============================================================================
// tsp_ctrl_regs.sv : APB register file, interrupts, epoch timer
// ============================================================================

`include "tsp_assert.svh"

module tsp_ctrl_regs
  import tsp_pkg::*;
  import tsp_adv_pkg::*;
  import tsp_ctrl_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic init_done_i,

    // APB4
    input  logic          psel_i,
    input  logic          penable_i,
    input  logic          pwrite_i,
    input  tsp_reg_addr_t paddr_i,
    input  tsp_reg_data_t pwdata_i,
    output logic          pready_o,
    output tsp_reg_data_t prdata_o,
    output logic          pslverr_o,
    output logic          irq_o,

    // fault log
    input  logic                            fault_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // unit 16 already marks a record of the I/O port
    input  tsp_fault_t                      fault_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [FAULT_CNT_W-1:0] fault_count_i,
    output logic                            fault_pop_o,
    input  tsp_reg_data_t                   ce_count_i,
    input  tsp_reg_data_t                   ue_count_i,
    input  tsp_reg_data_t                   viol_count_i,
    input  tsp_reg_data_t                   lost_count_i,
    input  tsp_irq_t                        irq_set_i,

    // commands
    output logic     cmd_push_o,
    output tsp_cmd_t cmd_o,
    input  logic     cmd_full_i,
    input  logic     cpl_valid_i,
    input  tsp_cpl_t cpl_i,
    output logic     cpl_pop_o,
    input  logic     cpl_event_i,
    input  logic     cmd_snapshot_i,

    // monitors
    output logic          [NUM_SLICES-1:0]       mon_rd_valid_o,
    output tsp_mon_addr_t                        mon_rd_addr_o,
    input  logic          [NUM_SLICES-1:0][31:0] mon_rd_data_i,

    // tracker windows
    output logic          [NUM_SLICES-1:0] trk_rd_valid_o,
    output tsp_trk_addr_t                  trk_rd_addr_o,
    input  tsp_trk_word_t [NUM_SLICES-1:0] trk_rd_data_i,

    // configuration
    output logic          [ NUM_PARTS-1:0][NUM_COLORS-1:0] part_mask_o,
    output logic                                           snapshot_o,
    output tsp_reg_data_t                                  token_rate_o,
    output tsp_reg_data_t                                  token_depth_o,
    output tsp_reg_data_t                                  adv_weights_o,
    output logic          [NUM_COLORS-1:0]                 adv_mask_o
);

  localparam int unsigned MASK_WORDS = NUM_COLORS / APB_DATA_W;
  localparam int unsigned MASK_WORD_W = $clog2(MASK_WORDS);

  typedef enum logic [1:0] {
    STEP_START = 2'd0,
    STEP_MON   = 2'd1,
    STEP_TRK   = 2'd2,
    STEP_DONE  = 2'd3
  } step_e;

  // ==========================================================================
  // Decode
  // ==========================================================================

  logic                   access;
  logic                   is_write;
  logic                   is_read;
  logic                   in_part_mask;
  logic                   in_adv_mask;
  logic                   known;
  logic                   read_only;
  logic                   write_err;
  logic                   do_write;
  logic [     PART_W-1:0] mask_part;
  logic [MASK_WORD_W-1:0] mask_word;

  // Accesses are ignored until the cycle after the block leaves reset, so one set up
  // earlier waits with PREADY low. A write completed while the registers are still
  // held in reset would be lost.
  logic                   port_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_open_q <= 1'b0;
    end else begin
      port_open_q <= 1'b1;
    end
  end

  // ==========================================================================
  // APB input register
  // ==========================================================================

  // The port is taken into registers in the first access cycle and every access
  // completes from them, one cycle later at the earliest. No port input reaches
  // the decode, the register enables or the read multiplexer.
  logic          req_q;
  logic          req_write_q;
  tsp_reg_addr_t req_addr_q;
  tsp_reg_data_t req_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q       <= 1'b0;
      req_write_q <= 1'b0;
      req_addr_q  <= '0;
      req_wdata_q <= '0;
    end else begin
      req_q <= psel_i && penable_i && port_open_q && !pready_o;
      if (psel_i) begin
        req_write_q <= pwrite_i;
        req_addr_q  <= paddr_i;
        req_wdata_q <= pwdata_i;
      end
    end
  end

  assign access = req_q;
  assign in_part_mask = (req_addr_q >= REG_PART_MASK) && (req_addr_q <= REG_PART_MASK_END) &&
                        (req_addr_q[1:0] == 2'b00);
  assign in_adv_mask = (req_addr_q >= REG_ADV_MASK) && (req_addr_q <= REG_ADV_MASK_END) &&
                       (req_addr_q[1:0] == 2'b00);
  assign mask_part = req_addr_q[5+:PART_W];
  assign mask_word = req_addr_q[2+:MASK_WORD_W];

  always_comb begin
    known     = 1'b1;
    read_only = 1'b0;
    unique case (req_addr_q)
      REG_ID, REG_STATUS, REG_CE_COUNT, REG_UE_COUNT, REG_VIOL_COUNT, REG_FAULT_LOST,
      REG_FAULT_REC0, REG_FAULT_REC1, REG_FAULT_REC2, REG_FAULT_COUNT, REG_CPL0, REG_CPL1, REG_CPL2,
      REG_MON_DATA, REG_TRK_DATA:
      read_only = 1'b1;
      REG_IRQ_STATUS, REG_IRQ_MASK, REG_EPOCH_LEN, REG_TOKEN_RATE, REG_TOKEN_DEPTH,
      REG_ADV_WEIGHTS, REG_FAULT_POP, REG_CMD_ARG0, REG_CMD_ARG1, REG_CMD_ARG2, REG_CMD_PUSH,
      REG_CPL_POP, REG_MON_SEL, REG_TRK_SEL:
      read_only = 1'b0;
      default: known = in_part_mask || in_adv_mask;
    endcase
  end

  // a push to a full command queue is refused
  assign write_err = !known || read_only || ((req_addr_q == REG_CMD_PUSH) && cmd_full_i);
  assign is_write  = access && req_write_q;
  assign is_read   = access && !req_write_q;
  assign do_write  = is_write && !write_err;

  // ==========================================================================
  // Registers
  // ==========================================================================

  tsp_irq_t                                                       irq_status_q;
  tsp_irq_t                                                       irq_mask_q;
  tsp_reg_data_t                                                  epoch_len_q;
  tsp_reg_data_t                                                  epoch_last_q;
  tsp_reg_data_t                                                  epoch_count_q;
  tsp_reg_data_t                                                  token_rate_q;
  tsp_reg_data_t                                                  token_depth_q;
  tsp_reg_data_t                                                  adv_weights_q;
  tsp_reg_data_t                                                  arg_q         [3];
  tsp_reg_data_t                                                  mon_sel_q;
  tsp_reg_data_t                                                  trk_sel_q;
  logic          [MASK_WORDS-1:0][APB_DATA_W-1:0]                 adv_mask_q;
  logic          [ NUM_PARTS-1:0][MASK_WORDS-1:0][APB_DATA_W-1:0] part_mask_q;
  logic                                                           epoch_tick;
  logic                                                           snapshot_q;
  tsp_irq_t                                                       irq_clear;
  tsp_irq_t                                                       irq_set;

  assign irq_clear = (do_write && (req_addr_q == REG_IRQ_STATUS)) ? tsp_irq_t'(req_wdata_q[IRQ_W-1:0]) : '0;

  always_comb begin
    irq_set     = irq_set_i;
    irq_set.cpl = cpl_event_i;
  end

  // a new EPOCH_LEN restarts the epoch
  assign epoch_tick = (epoch_len_q != '0) && (epoch_count_q == epoch_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q  <= '0;
      irq_mask_q    <= '0;
      epoch_len_q   <= '0;
      epoch_last_q  <= '0;
      epoch_count_q <= '0;
      token_rate_q  <= TOKEN_RATE_RESET;
      token_depth_q <= TOKEN_DEPTH_RESET;
      adv_weights_q <= ADV_WEIGHTS_RESET;
      arg_q         <= '{default: '0};
      mon_sel_q     <= '0;
      trk_sel_q     <= '0;
      adv_mask_q    <= '1;
      part_mask_q   <= '1;
      snapshot_q    <= 1'b0;
    end else begin
      // set wins over a clear in the same cycle
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      snapshot_q   <= epoch_tick || cmd_snapshot_i;
      if (do_write && (req_addr_q == REG_EPOCH_LEN)) begin
        epoch_count_q <= '0;
      end else if (epoch_tick || (epoch_len_q == '0)) begin
        epoch_count_q <= '0;
      end else begin
        epoch_count_q <= epoch_count_q + 1'b1;
      end
      if (do_write) begin
        unique case (req_addr_q)
          REG_IRQ_MASK:    irq_mask_q <= tsp_irq_t'(req_wdata_q[IRQ_W-1:0]);
          REG_EPOCH_LEN: begin
            epoch_len_q  <= req_wdata_q;
            epoch_last_q <= req_wdata_q - 1'b1;
          end
          REG_TOKEN_RATE:  token_rate_q <= req_wdata_q;
          REG_TOKEN_DEPTH: token_depth_q <= req_wdata_q;
          REG_ADV_WEIGHTS: adv_weights_q <= req_wdata_q;
          REG_CMD_ARG0:    arg_q[0] <= req_wdata_q;
          REG_CMD_ARG1:    arg_q[1] <= req_wdata_q;
          REG_CMD_ARG2:    arg_q[2] <= req_wdata_q;
          REG_MON_SEL:     mon_sel_q <= req_wdata_q & MON_SEL_MASK;
          REG_TRK_SEL:     trk_sel_q <= req_wdata_q & TRK_SEL_MASK;
          default: begin
            if (in_part_mask) begin
              part_mask_q[mask_part][mask_word] <= req_wdata_q;
            end
            if (in_adv_mask) begin
              adv_mask_q[mask_word] <= req_wdata_q;
            end
          end
        endcase
      end
    end
  end

  assign irq_o         = |(irq_status_q & irq_mask_q);
  assign snapshot_o    = snapshot_q;
  assign part_mask_o   = part_mask_q;
  assign token_rate_o  = token_rate_q;
  assign token_depth_o = token_depth_q;
  assign adv_weights_o = adv_weights_q;
  assign adv_mask_o    = adv_mask_q;

  // ==========================================================================
  // Queue strobes
  // ==========================================================================

  assign fault_pop_o   = do_write && (req_addr_q == REG_FAULT_POP) && fault_valid_i;
  assign cpl_pop_o     = do_write && (req_addr_q == REG_CPL_POP) && cpl_valid_i;
  assign cmd_push_o    = do_write && (req_addr_q == REG_CMD_PUSH);
  assign cmd_o.opcode  = req_wdata_q[3:0];
  assign cmd_o.tag     = req_wdata_q[15:8];
  assign cmd_o.arg0    = arg_q[0];
  assign cmd_o.arg1    = arg_q[1];
  assign cmd_o.arg2    = arg_q[2];

  // ==========================================================================
  // Read data
  // ==========================================================================

  tsp_reg_data_t read_word;
  tsp_reg_data_t fault_word0;

  always_comb begin
    fault_word0        = '0;
    fault_word0[31]    = 1'b1;
    fault_word0[27:24] = fault_i.kind;
    fault_word0[20:16] = fault_i.unit;
    fault_word0[11:8]  = fault_i.core;
    fault_word0[3:0]   = fault_i.part;
  end

  always_comb begin
    read_word = '0;
    unique case (req_addr_q)
      REG_ID: read_word = ID_VALUE;
      REG_STATUS: read_word = {28'd0, fault_valid_i, cpl_valid_i, cmd_full_i, init_done_i};
      REG_IRQ_STATUS: read_word = APB_DATA_W'(irq_status_q);
      REG_IRQ_MASK: read_word = APB_DATA_W'(irq_mask_q);
      REG_CE_COUNT: read_word = ce_count_i;
      REG_UE_COUNT: read_word = ue_count_i;
      REG_VIOL_COUNT: read_word = viol_count_i;
      REG_FAULT_LOST: read_word = lost_count_i;
      REG_EPOCH_LEN: read_word = epoch_len_q;
      REG_TOKEN_RATE: read_word = token_rate_q;
      REG_TOKEN_DEPTH: read_word = token_depth_q;
      REG_ADV_WEIGHTS: read_word = adv_weights_q;
      REG_FAULT_REC0: read_word = fault_valid_i ? fault_word0 : '0;
      REG_FAULT_REC1: read_word = fault_valid_i ? fault_i.line[APB_DATA_W-1:0] : '0;
      REG_FAULT_REC2:
      read_word = fault_valid_i ? APB_DATA_W'(fault_i.line[LINE_NAME_W-1:APB_DATA_W]) : '0;
      REG_FAULT_COUNT: read_word = APB_DATA_W'(fault_count_i);
      REG_CMD_ARG0: read_word = arg_q[0];
      REG_CMD_ARG1: read_word = arg_q[1];
      REG_CMD_ARG2: read_word = arg_q[2];
      REG_CPL0: begin
        if (cpl_valid_i) begin
          read_word[31]    = 1'b1;
          read_word[19:16] = cpl_i.status;
          read_word[11:8]  = cpl_i.opcode;
          read_word[7:0]   = cpl_i.tag;
        end
      end
      REG_CPL1: read_word = cpl_valid_i ? cpl_i.result : '0;
      REG_CPL2: read_word = cpl_valid_i ? cpl_i.result2 : '0;
      REG_MON_SEL: read_word = mon_sel_q;
      REG_TRK_SEL: read_word = trk_sel_q;
      default: begin
        if (in_part_mask) begin
          read_word = part_mask_q[mask_part][mask_word];
        end
        if (in_adv_mask) begin
          read_word = adv_mask_q[mask_word];
        end
      end
    endcase
  end

  // ==========================================================================
  // Access steps
  // ==========================================================================

  // A read latches the read multiplexer in the cycle after the input register,
  // so it completes with two wait states. MON_DATA and TRK_DATA take three, for
  // the slice's one-cycle read port.
  step_e         step_q;
  tsp_reg_data_t rdata_q;
  logic          rd_err_q;
  logic          mon_read;
  tsp_slice_id_t mon_slice;
  logic          trk_read;
  tsp_slice_id_t trk_slice;
  logic          rdata_load;
  tsp_reg_data_t rdata_next;

  assign mon_read  = is_read && (req_addr_q == REG_MON_DATA);
  assign mon_slice = mon_sel_q[16+:SLICE_W];
  assign trk_read  = is_read && (req_addr_q == REG_TRK_DATA);
  assign trk_slice = trk_sel_q[16+:SLICE_W];

  // The read data takes one enable and a chain of two-way selects, not arms
  // of the step case, so that synthesis builds no unknown default for it.
  assign rdata_load = (step_q == STEP_START) ? is_read : (step_q != STEP_DONE);
  assign rdata_next = (step_q == STEP_MON) ? mon_rd_data_i[mon_slice] :
                      (step_q == STEP_TRK) ? trk_rd_data_i[trk_slice] : read_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q   <= STEP_START;
      rdata_q  <= '0;
      rd_err_q <= 1'b0;
    end else begin
      if (rdata_load) begin
        rdata_q <= rdata_next;
      end

      unique case (step_q)
        STEP_START: begin
          if (is_read) begin
            step_q   <= mon_read ? STEP_MON : (trk_read ? STEP_TRK : STEP_DONE);
            rd_err_q <= !known;
          end
        end
        STEP_MON, STEP_TRK: step_q <= STEP_DONE;
        default:            step_q <= STEP_START;
      endcase
    end
  end

  always_comb begin
    mon_rd_valid_o            = '0;
    mon_rd_valid_o[mon_slice] = mon_read && (step_q == STEP_START);
  end

  always_comb begin
    trk_rd_valid_o            = '0;
    trk_rd_valid_o[trk_slice] = trk_read && (step_q == STEP_START);
  end

  assign trk_rd_addr_o.entry = trk_sel_q[8+:TRK_ENTRY_W];
  assign trk_rd_addr_o.word = trk_sel_q[0+:TRK_WORD_SEL_W];

  assign mon_rd_addr_o.kind = tsp_mon_kind_e'(mon_sel_q[6:4]);
  assign mon_rd_addr_o.snapshot = mon_sel_q[8];
  assign mon_rd_addr_o.index = mon_sel_q[0+:LOCAL_COLOR_W];

  assign pready_o = is_write || (is_read && (step_q == STEP_DONE));
  assign prdata_o = (is_read && (step_q == STEP_DONE)) ? rdata_q : '0;
  assign pslverr_o = is_write ? write_err : (is_read && (step_q == STEP_DONE) && rd_err_q);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSUME(ApbSetupFirst_M, (psel_i && !penable_i) |=> (psel_i && penable_i))
  `TSP_ASSUME(ApbStable_M, (psel_i && !(penable_i && pready_o)) |=> $stable({pwrite_i, paddr_i,
                                                                             pwdata_i}))
  `TSP_ASSERT(ApbReadyOnlyInAccess_A, pready_o |-> access)
  `TSP_ASSERT(
      ReqMatchesPort_A,
      req_q |-> (psel_i && penable_i && (req_write_q == pwrite_i) && (req_addr_q == paddr_i) && (req_wdata_q == pwdata_i)))
  `TSP_ASSERT(StepOnlyInRead_A, (step_q != STEP_START) |-> is_read)
  `TSP_ASSERT(FaultPopNonEmpty_A, fault_pop_o |-> fault_valid_i)
  `TSP_ASSERT(CmdPushNotFull_A, cmd_push_o |-> !cmd_full_i)
  `TSP_ASSERT_ONEHOT0(MonOneSlice_A, mon_rd_valid_o)
  `TSP_ASSERT_ONEHOT0(TrkOneSlice_A, trk_rd_valid_o)
  `TSP_ASSERT_KNOWN(ApbCtrlKnown_A, {psel_i, penable_i})
  `TSP_ASSERT_KNOWN(PreadyKnown_A, {pready_o, pslverr_o, irq_o})

endmodule
