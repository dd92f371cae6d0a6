// ============================================================================
// tsp_io_pkg.sv : I/O bridge burst and slot types
// ============================================================================

package tsp_io_pkg;

  import tsp_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned IO_BURST_DEPTH = 8;
  localparam int unsigned IO_RD_SLOTS = 16;
  localparam int unsigned IO_WR_SLOTS = 16;
  localparam int unsigned IO_TT_OUTSTANDING = 4;
  localparam int unsigned IO_RETRY_GAP = 16;

  localparam int unsigned IO_BURST_IDX_W = $clog2(IO_BURST_DEPTH);
  localparam int unsigned IO_SLOT_W = $clog2(IO_RD_SLOTS);
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_RESP_W = 2;

  localparam logic [AXI_SIZE_W-1:0] AXI_SIZE_LINE = 3'd6;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_SLVERR = 2'b10;

  typedef logic [IO_BURST_IDX_W-1:0] tsp_io_burst_idx_t;
  typedef logic [IO_SLOT_W-1:0] tsp_io_slot_t;
  typedef logic [LINE_IN_PAGE_W-1:0] tsp_io_line_idx_t;

  // ==========================================================================
  // Burst table entry
  // ==========================================================================

  // bad: unsupported size, burst type, alignment or page crossing
  typedef struct packed {
    logic [IO_AXI_ID_W-1:0] id;
    tsp_pa_page_t           page;
    tsp_io_line_idx_t       first;
    logic [AXI_LEN_W-1:0]   len;
    tsp_part_t              part;
    logic                   bad;
  } tsp_io_burst_t;

  // ==========================================================================
  // Burst checks
  // ==========================================================================

  function automatic logic burst_bad(logic [PAGE_OFFSET_W-1:0] addr, logic [AXI_LEN_W-1:0] len,
                                     logic [AXI_SIZE_W-1:0] size, logic [AXI_BURST_W-1:0] burst);
    logic [AXI_LEN_W:0] end_line;
    end_line = (AXI_LEN_W + 1)'(addr[PAGE_OFFSET_W-1:LINE_OFFSET_W]) + (AXI_LEN_W + 1)'(len);
    return (size != AXI_SIZE_LINE) || (burst != AXI_BURST_INCR) ||
           (addr[LINE_OFFSET_W-1:0] != '0) || (end_line >= (AXI_LEN_W + 1)'(LINES_PER_PAGE));
  endfunction

  function automatic tsp_io_burst_t make_burst(logic [IO_AXI_ID_W-1:0] id, tsp_pa_line_t addr,
                                               logic [AXI_LEN_W-1:0] len,
                                               logic [IO_AXI_USER_W-1:0] user, logic bad);
    tsp_io_burst_t burst;
    burst.id    = id;
    burst.page  = addr[PA_LINE_W-1:LINE_IN_PAGE_W];
    burst.first = addr[LINE_IN_PAGE_W-1:0];
    burst.len   = len;
    burst.part  = tsp_part_t'(user);
    burst.bad   = bad;
    return burst;
  endfunction

  function automatic tsp_fault_t burst_fault(tsp_pa_line_t addr, logic [IO_AXI_USER_W-1:0] user);
    tsp_fault_t rec;
    rec.kind    = FAULT_IO_BURST;
    rec.unit    = (SLICE_W + 1)'(FAULT_SRC_IO);
    rec.from_io = 1'b1;
    rec.core    = '0;
    rec.part    = tsp_part_t'(user);
    rec.line    = pa_to_line(addr, addr[COLOR_LSB-LINE_OFFSET_W+:COLOR_W]);
    return rec;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the line bits below the page number are dropped
  function automatic tsp_pa_page_t page_of(tsp_line_t line);
    tsp_pa_line_t pa;
    pa = line_to_pa(line);
    return pa[PA_LINE_W-1:LINE_IN_PAGE_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // a good burst stays in its page, so the line index never wraps
  function automatic tsp_pa_line_t beat_pa(tsp_pa_page_t page, tsp_io_line_idx_t first,
                                           tsp_io_line_idx_t beat);
    tsp_io_line_idx_t line;
    line = first + beat;
    return {page, line};
  endfunction

  typedef enum logic [1:0] {
    LOOKUP_NEED    = 2'd0,
    LOOKUP_PENDING = 2'd1,
    LOOKUP_READY   = 2'd2
  } tsp_io_lookup_e;

  // ==========================================================================
  // Line request slots
  // ==========================================================================

  typedef enum logic [1:0] {
    SLOT_FREE   = 2'd0,
    SLOT_SENT   = 2'd1,
    SLOT_RESEND = 2'd2,
    SLOT_DONE   = 2'd3
  } tsp_io_slot_e;

  // tag = {write, slot}, zero-extended
  function automatic tsp_io_tag_t io_tag(logic write, tsp_io_slot_t slot);
    tsp_io_tag_t tag;
    tag = tsp_io_tag_t'(slot);
    tag[IO_TAG_W-1] = write;
    return tag;
  endfunction

  function automatic logic tag_write(tsp_io_tag_t tag);
    return tag[IO_TAG_W-1];
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // tag bits between the write flag and the slot are zero
  function automatic tsp_io_slot_t tag_slot(tsp_io_tag_t tag);
    return tag[IO_SLOT_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
