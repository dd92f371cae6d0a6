// ============================================================================
// tsp_pkg.sv : geometry, names and mesh messages
// ============================================================================

package tsp_pkg;

  // ==========================================================================
  // Geometry
  // ==========================================================================

  localparam int unsigned NUM_CORES        = 16;
  localparam int unsigned NUM_SLICES       = 16;
  localparam int unsigned NUM_MEM_PORTS    = 4;
  localparam int unsigned SLICES_PER_PORT  = NUM_SLICES / NUM_MEM_PORTS;
  localparam int unsigned NUM_WAYS         = 16;
  localparam int unsigned NUM_BANKS        = 4;
  localparam int unsigned NUM_PARTS        = 16;
  localparam int unsigned NUM_COLORS       = 256;
  localparam int unsigned COLORS_PER_SLICE = NUM_COLORS / NUM_SLICES;
  localparam int unsigned LINES_PER_PAGE   = 64;

  // The layout slice keeps 4 of its 16 colors, so two color bits move into the tag.
`ifdef TSP_LAYOUT_SLICE
  localparam int unsigned NUM_SETS         = 256;
`else
  localparam int unsigned NUM_SETS         = 1024;
`endif
  localparam int unsigned ROWS_PER_BANK    = NUM_SETS / NUM_BANKS;

  localparam int unsigned CORE_W           = $clog2(NUM_CORES);
  localparam int unsigned SLICE_W          = $clog2(NUM_SLICES);
  localparam int unsigned PORT_W           = $clog2(NUM_MEM_PORTS);
  localparam int unsigned SLICE_IN_PORT_W  = $clog2(SLICES_PER_PORT);
  localparam int unsigned WAY_W            = $clog2(NUM_WAYS);
  localparam int unsigned BANK_W           = $clog2(NUM_BANKS);
  localparam int unsigned SET_W            = $clog2(NUM_SETS);
  localparam int unsigned ROW_W            = $clog2(ROWS_PER_BANK);
  localparam int unsigned PART_W           = $clog2(NUM_PARTS);
  localparam int unsigned COLOR_W          = $clog2(NUM_COLORS);
  localparam int unsigned LOCAL_COLOR_W    = $clog2(COLORS_PER_SLICE);
  localparam int unsigned LINE_IN_PAGE_W   = $clog2(LINES_PER_PAGE);

  // ==========================================================================
  // Names and physical addresses
  // ==========================================================================

  localparam int unsigned PA_W             = 48;
  localparam int unsigned NAME_W           = 56;
  localparam int unsigned SHADOW_W         = NAME_W - PA_W;
  localparam int unsigned LINE_OFFSET_W    = 6;
  localparam int unsigned PAGE_OFFSET_W    = 12;
  localparam int unsigned LINE_NAME_W      = NAME_W - LINE_OFFSET_W;
  localparam int unsigned PA_LINE_W        = PA_W - LINE_OFFSET_W;
  localparam int unsigned PA_PAGE_W        = PA_W - PAGE_OFFSET_W;
  localparam int unsigned PAGE_NAME_W      = NAME_W - PAGE_OFFSET_W;

  // name bit positions
  localparam int unsigned COLOR_LSB        = 12;
  localparam int unsigned SLICE_LSB        = 16;
  localparam int unsigned PAGE_TAG_LSB     = 20;
  localparam int unsigned SHADOW_LSB       = PA_W;
  localparam int unsigned PAGE_TAG_W       = PA_W - PAGE_TAG_LSB;

  // tag = name bits above the set index and the slice select
  localparam int unsigned SET_COLOR_W      = SET_W - LINE_IN_PAGE_W;
  localparam int unsigned TAG_W            = LINE_NAME_W - SET_W - SLICE_W;

  localparam int unsigned LINE_BITS        = 512;
  localparam int unsigned WORD_BITS        = 64;
  localparam int unsigned WORDS_PER_LINE   = LINE_BITS / WORD_BITS;
  localparam int unsigned LINE_BYTES       = LINE_BITS / 8;

  typedef logic [NAME_W-1:0]          tsp_name_t;
  typedef logic [LINE_NAME_W-1:0]     tsp_line_t;
  typedef logic [PAGE_NAME_W-1:0]     tsp_page_t;
  typedef logic [PA_W-1:0]            tsp_pa_t;
  typedef logic [PA_LINE_W-1:0]       tsp_pa_line_t;
  typedef logic [PA_PAGE_W-1:0]       tsp_pa_page_t;
  typedef logic [COLOR_W-1:0]         tsp_color_t;
  typedef logic [SLICE_W-1:0]         tsp_slice_id_t;
  typedef logic [CORE_W-1:0]          tsp_core_id_t;
  typedef logic [NUM_CORES-1:0]       tsp_core_vec_t;
  typedef logic [PART_W-1:0]          tsp_part_t;
  typedef logic [SET_W-1:0]           tsp_set_t;
  typedef logic [TAG_W-1:0]           tsp_tag_t;
  typedef logic [WAY_W-1:0]           tsp_way_t;
  typedef logic [BANK_W-1:0]          tsp_bank_t;
  typedef logic [ROW_W-1:0]           tsp_row_t;
  typedef logic [LINE_BITS-1:0]       tsp_line_data_t;
  typedef logic [WORDS_PER_LINE-1:0]  tsp_poison_t;
  typedef logic [LINE_BYTES-1:0]      tsp_byte_mask_t;

  // ==========================================================================
  // Name field functions (line names carry name bits [55:6])
  // ==========================================================================

  function automatic tsp_color_t line_color(tsp_line_t line);
    return line[COLOR_LSB-LINE_OFFSET_W +: COLOR_W];
  endfunction

  function automatic tsp_color_t line_shadow(tsp_line_t line);
    return line[SHADOW_LSB-LINE_OFFSET_W +: SHADOW_W];
  endfunction

  function automatic tsp_slice_id_t line_slice(tsp_line_t line);
    return line[SLICE_LSB-LINE_OFFSET_W +: SLICE_W];
  endfunction

  function automatic tsp_set_t line_set(tsp_line_t line);
    return line[0 +: SET_W];
  endfunction

  function automatic tsp_bank_t line_bank(tsp_line_t line);
    return line[0 +: BANK_W];
  endfunction

  function automatic tsp_row_t set_row(tsp_set_t set);
    return set[BANK_W +: ROW_W];
  endfunction

  function automatic logic [LOCAL_COLOR_W-1:0] line_local_color(tsp_line_t line);
    return line[COLOR_LSB-LINE_OFFSET_W +: LOCAL_COLOR_W];
  endfunction

  // The tag holds every name bit outside the set index and the slice select.
  localparam int unsigned SLICE_POS  = SLICE_LSB - LINE_OFFSET_W;
  localparam int unsigned NO_SLICE_W = LINE_NAME_W - SLICE_W;

  typedef logic [NO_SLICE_W-1:0] tsp_no_slice_t;

  function automatic tsp_tag_t line_tag(tsp_line_t line);
    tsp_no_slice_t merged;
    merged = {line[LINE_NAME_W-1:SLICE_POS+SLICE_W], line[SLICE_POS-1:0]};
    return tsp_tag_t'(merged >> SET_W);
  endfunction

  function automatic tsp_line_t tag_set_to_line(tsp_tag_t tag, tsp_slice_id_t slice,
                                                tsp_set_t set);
    tsp_no_slice_t merged;
    merged = {tag, set};
    return {merged[NO_SLICE_W-1:SLICE_POS], slice, merged[SLICE_POS-1:0]};
  endfunction

  // PA = {name[47:20], name[55:48], name[11:0]}
  function automatic tsp_pa_line_t line_to_pa(tsp_line_t line);
    return {line[PAGE_TAG_LSB-LINE_OFFSET_W +: PAGE_TAG_W],
            line[SHADOW_LSB-LINE_OFFSET_W +: SHADOW_W],
            line[0 +: LINE_IN_PAGE_W]};
  endfunction

  function automatic tsp_line_t pa_to_line(tsp_pa_line_t pa_line, tsp_color_t color);
    return {pa_line[COLOR_LSB-LINE_OFFSET_W +: COLOR_W],
            pa_line[PAGE_TAG_LSB-LINE_OFFSET_W +: PAGE_TAG_W],
            color,
            pa_line[0 +: LINE_IN_PAGE_W]};
  endfunction

  function automatic tsp_page_t line_page(tsp_line_t line);
    return line[LINE_IN_PAGE_W +: PAGE_NAME_W];
  endfunction

  // ==========================================================================
  // Mesh transaction identifiers
  // ==========================================================================

  localparam int unsigned TXN_ID_W   = 8;
  localparam int unsigned NUM_MSHR   = 32;
  localparam int unsigned NUM_WBB    = 32;
  localparam int unsigned MSHR_ID_W  = $clog2(NUM_MSHR);
  localparam int unsigned WBB_ID_W   = $clog2(NUM_WBB);
  localparam int unsigned NUM_MIG_CTX = 4;
  localparam int unsigned MIG_CTX_W  = $clog2(NUM_MIG_CTX);

  typedef logic [TXN_ID_W-1:0]  tsp_txn_id_t;
  typedef logic [MSHR_ID_W-1:0] tsp_mshr_id_t;
  typedef logic [WBB_ID_W-1:0]  tsp_wbb_id_t;

  // snoop tag: owner kind and entry
  typedef enum logic [1:0] {
    SNP_OWNER_MSHR   = 2'd0,
    SNP_OWNER_WBB    = 2'd1,
    SNP_OWNER_RENAME = 2'd2
  } tsp_snp_owner_e;

  typedef struct packed {
    tsp_snp_owner_e       owner;
    logic [MSHR_ID_W-1:0] entry;
  } tsp_snp_tag_t;

  // ==========================================================================
  // Mesh REQ channel (core to slice)
  // ==========================================================================

  typedef enum logic [2:0] {
    REQ_RD_SHARED  = 3'd0,
    REQ_RD_UNIQUE  = 3'd1,
    REQ_UPGRADE    = 3'd2,
    REQ_WRITEBACK  = 3'd3,
    REQ_EVICT      = 3'd4,
    REQ_RENAME_ACK = 3'd5,
    REQ_TT_LOOKUP  = 3'd6
  } tsp_req_op_e;

  // TtLookup carries the PA line address in line[PA_LINE_W-1:0].
  typedef struct packed {
    tsp_req_op_e    op;
    tsp_core_id_t   src;
    tsp_txn_id_t    txn_id;
    tsp_part_t      part;
    tsp_line_t      line;
    tsp_snp_tag_t   snp_tag;
    tsp_poison_t    poison;
    tsp_line_data_t data;
  } tsp_req_msg_t;

  // ==========================================================================
  // Mesh SRSP channel (core to slice)
  // ==========================================================================

  // A rename answer carries no data and has has_data low.
  typedef enum logic {
    SRSP_SNOOP  = 1'b0,
    SRSP_RENAME = 1'b1
  } tsp_srsp_kind_e;

  typedef struct packed {
    tsp_srsp_kind_e kind;
    tsp_core_id_t   src;
    tsp_snp_tag_t   snp_tag;
    logic           has_data;
    tsp_poison_t    poison;
    tsp_line_data_t data;
  } tsp_srsp_msg_t;

  // ==========================================================================
  // Mesh DN channel (slice to cores)
  // ==========================================================================

  typedef enum logic [2:0] {
    DN_DATA       = 3'd0,
    DN_ACK        = 3'd1,
    DN_ERROR      = 3'd2,
    DN_RETRY      = 3'd3,
    DN_TT_RESP    = 3'd4,
    DN_SNP_INV    = 3'd5,
    DN_SNP_SHR    = 3'd6,
    DN_SNP_RENAME = 3'd7
  } tsp_dn_op_e;

  typedef enum logic [1:0] {
    GRANT_I = 2'd0,
    GRANT_S = 2'd1,
    GRANT_E = 2'd2,
    GRANT_M = 2'd3
  } tsp_grant_e;

  // Responses set one target bit, snoops one or more.
  typedef struct packed {
    tsp_dn_op_e     op;
    tsp_core_vec_t  target;
    tsp_txn_id_t    txn_id;
    tsp_snp_tag_t   snp_tag;
    tsp_grant_e     grant;
    tsp_line_t      line;
    tsp_color_t     color;
    tsp_poison_t    poison;
    tsp_line_data_t data;
  } tsp_dn_msg_t;

  function automatic tsp_core_vec_t core_onehot(tsp_core_id_t core);
    tsp_core_vec_t vec;
    vec       = '0;
    vec[core] = 1'b1;
    return vec;
  endfunction

  function automatic logic req_is_checked(tsp_req_op_e op);
    return op inside {REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_UPGRADE};
  endfunction

  function automatic logic dn_is_snoop(tsp_dn_op_e op);
    return op inside {DN_SNP_INV, DN_SNP_SHR, DN_SNP_RENAME};
  endfunction

  // ==========================================================================
  // Tag array entry (one way)
  // ==========================================================================

  typedef logic [1:0] tsp_rrpv_t;

  localparam tsp_rrpv_t RRPV_INSERT = 2'd2;
  localparam tsp_rrpv_t RRPV_HIT    = 2'd0;
  localparam tsp_rrpv_t RRPV_EVICT  = 2'd3;

  typedef struct packed {
    logic          valid;
    logic          dirty;
    logic          busy;
    tsp_tag_t      tag;
    tsp_core_vec_t sharers;
    logic          owner_valid;
    tsp_core_id_t  owner;
    tsp_rrpv_t     rrpv;
    logic          touched;
    tsp_part_t     part;
  } tsp_tag_entry_t;

  localparam int unsigned TAG_ENTRY_W = $bits(tsp_tag_entry_t);

  typedef tsp_tag_entry_t [NUM_WAYS-1:0] tsp_tag_row_t;

  // ==========================================================================
  // SECDED widths
  // ==========================================================================

  localparam int unsigned DATA_CHECK_W = 8;
  localparam int unsigned DATA_CODE_W  = WORD_BITS + DATA_CHECK_W;

  function automatic int unsigned secded_check_bits(int unsigned data_bits);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_bits + r + 1) r++;
    return r + 1;
  endfunction

  localparam int unsigned TAG_CHECK_W   = secded_check_bits(TAG_ENTRY_W);
  localparam int unsigned TAG_CODE_W    = TAG_ENTRY_W + TAG_CHECK_W;
  localparam int unsigned TAG_ROW_BITS  = NUM_WAYS * TAG_CODE_W;
  localparam int unsigned DATA_ROW_BITS = WORDS_PER_LINE * DATA_CODE_W;

  // ==========================================================================
  // SECDED code
  // ==========================================================================

  // The code tables are returned as flat vectors sized for the widest word.
  localparam int unsigned SECDED_MAX_DATA_W  = 256;
  localparam int unsigned SECDED_MAX_CHECK_W = secded_check_bits(SECDED_MAX_DATA_W);

  typedef logic [SECDED_MAX_DATA_W*SECDED_MAX_CHECK_W-1:0] secded_matrix_t;

  // Data columns are the odd-weight values of weight 3 and up, in increasing weight and value.
  function automatic int unsigned secded_column(int unsigned check_w, int unsigned index);
    int unsigned found;
    int unsigned ones;
    found = 0;
    for (int unsigned weight = 3; weight <= check_w; weight += 2) begin
      for (int unsigned value = 0; value < (1 << check_w); value++) begin
        ones = 0;
        for (int unsigned bit_index = 0; bit_index < check_w; bit_index++) begin
          ones += (value >> bit_index) & 1;
        end
        if (ones == weight) begin
          if (found == index) return value;
          found++;
        end
      end
    end
    return 0;
  endfunction

  // Data part of the parity-check matrix. By columns, column i is at [i*check_w +: check_w],
  // as in a packed [data_w][check_w] array. By rows, the mask of check bit j is at
  // [j*data_w +: data_w], as in a packed [check_w][data_w] array.
  function automatic secded_matrix_t secded_matrix(int unsigned data_w, int unsigned check_w,
                                                   bit by_rows);
    secded_matrix_t matrix;
    int unsigned    column;
    matrix = '0;
    for (int unsigned i = 0; i < data_w; i++) begin
      column = secded_column(check_w, i);
      for (int unsigned j = 0; j < check_w; j++) begin
        if (by_rows) begin
          matrix[j*data_w+i] = column[j];
        end else begin
          matrix[i*check_w+j] = column[j];
        end
      end
    end
    return matrix;
  endfunction

  // ==========================================================================
  // RAM macros
  // ==========================================================================

  // smaller arrays stay in flops
  localparam int unsigned RAM_MACRO_MIN_BITS = 4096;

  // one-port SRAMs first, then register files with one read and one write port
  typedef enum int unsigned {
    RAM_64X256,
    RAM_256X256,
    RAM_128X64,
    RAM_256X32,
    RAM_2048X39,
    RF_32X46,
    RF_64X64,
    RF_128X64
  } ram_macro_e;

  function automatic int unsigned ram_macro_depth(ram_macro_e kind);
    case (kind)
      RAM_64X256:  return 64;
      RAM_256X256: return 256;
      RAM_128X64:  return 128;
      RAM_256X32:  return 256;
      RAM_2048X39: return 2048;
      RF_32X46:    return 32;
      RF_64X64:    return 64;
      default:     return 128;
    endcase
  endfunction

  function automatic int unsigned ram_macro_width(ram_macro_e kind);
    case (kind)
      RAM_64X256:  return 256;
      RAM_256X256: return 256;
      RAM_128X64:  return 64;
      RAM_256X32:  return 32;
      RAM_2048X39: return 39;
      RF_32X46:    return 46;
      default:     return 64;
    endcase
  endfunction

  // placement area in um^2, with the 2 um halo on every side
  function automatic longint unsigned ram_macro_area(ram_macro_e kind);
    case (kind)
      RAM_64X256:  return 1892;
      RAM_256X256: return 3278;
      RAM_128X64:  return 530;
      RAM_256X32:  return 569;
      RAM_2048X39: return 4151;
      RF_32X46:    return 210;
      RF_64X64:    return 396;
      default:     return 465;
    endcase
  endfunction

  function automatic int unsigned ram_tiles(int unsigned size, int unsigned tile);
    return (size + tile - 1) / tile;
  endfunction

  // Each instance is charged its area plus a fixed 500 um^2 for straps and pin access, which
  // keeps deep arrays from splintering into many small macros. The cheapest of the kinds from
  // first to last wins, the first listed on a tie.
  localparam longint unsigned RAM_INSTANCE_COST = 500;

  function automatic ram_macro_e ram_pick_macro(int unsigned depth, int unsigned width,
                                                ram_macro_e first, ram_macro_e last);
    ram_macro_e      best;
    longint unsigned best_cost;
    longint unsigned cost;
    best      = first;
    best_cost = 0;
    for (int unsigned k = first; k <= last; k++) begin
      cost = longint'(ram_tiles(depth, ram_macro_depth(ram_macro_e'(k)))) *
          longint'(ram_tiles(width, ram_macro_width(ram_macro_e'(k)))) *
          (ram_macro_area(ram_macro_e'(k)) + RAM_INSTANCE_COST);
      if (k == first || cost < best_cost) begin
        best      = ram_macro_e'(k);
        best_cost = cost;
      end
    end
    return best;
  endfunction

  // ==========================================================================
  // Memory side (slice to memory master)
  // ==========================================================================

  localparam int unsigned MEM_ID_W = SLICE_IN_PORT_W + MSHR_ID_W;

  typedef struct packed {
    tsp_mshr_id_t id;
    tsp_line_t    line;
  } tsp_mem_rd_req_t;

  typedef struct packed {
    tsp_mshr_id_t   id;
    logic           err;
    tsp_poison_t    poison;
    tsp_line_data_t data;
  } tsp_mem_rd_rsp_t;

  typedef struct packed {
    tsp_wbb_id_t    id;
    tsp_line_t      line;
    tsp_poison_t    poison;
    tsp_line_data_t data;
  } tsp_mem_wr_req_t;

  typedef struct packed {
    tsp_wbb_id_t id;
    logic        err;
  } tsp_mem_wr_rsp_t;

  // ==========================================================================
  // I/O bridge to slice
  // ==========================================================================

  localparam int unsigned IO_TAG_W = 6;
  typedef logic [IO_TAG_W-1:0] tsp_io_tag_t;

  typedef struct packed {
    logic           write;
    tsp_io_tag_t    tag;
    tsp_part_t      part;
    tsp_line_t      line;
    tsp_byte_mask_t strb;
    tsp_line_data_t data;
  } tsp_io_req_t;

  typedef enum logic [1:0] {
    IO_RSP_OKAY   = 2'd0,
    IO_RSP_DENIED = 2'd1,
    IO_RSP_MEMERR = 2'd2,
    IO_RSP_RETRY  = 2'd3
  } tsp_io_status_e;

  typedef struct packed {
    tsp_io_tag_t    tag;
    tsp_io_status_e status;
    tsp_poison_t    poison;
    tsp_line_data_t data;
  } tsp_io_rsp_t;

  // ==========================================================================
  // Translation table lookups
  // ==========================================================================

  typedef enum logic [1:0] {
    TT_SRC_CORE   = 2'd0,
    TT_SRC_IO     = 2'd1,
    TT_SRC_CTRL   = 2'd2,
    TT_SRC_ENGINE = 2'd3
  } tsp_tt_src_e;

  // A core lookup names the core and its transaction for the DN answer.
  typedef struct packed {
    tsp_pa_page_t page;
    tsp_core_id_t core;
    tsp_txn_id_t  txn_id;
  } tsp_tt_lookup_t;

  // err: the lookup met an uncorrectable entry, answered with Error
  typedef struct packed {
    tsp_core_id_t core;
    tsp_txn_id_t  txn_id;
    logic         retry;
    logic         err;
    tsp_color_t   color;
  } tsp_tt_answer_t;

  // engine port: insert, recolor, free, mark moving
  typedef enum logic [1:0] {
    TT_UPD_SET_MOVING   = 2'd0,
    TT_UPD_COMMIT       = 2'd1,
    TT_UPD_CLEAR_MOVING = 2'd2,
    TT_UPD_PICK_VICTIM  = 2'd3
  } tsp_tt_upd_op_e;

  typedef struct packed {
    tsp_tt_upd_op_e op;
    tsp_pa_page_t   page;
    tsp_color_t     color;
  } tsp_tt_update_t;

  // SET_MOVING answers with the page's current color, or busy when it is already moving.
  // err: the set holds an uncorrectable entry and nothing was changed.
  typedef struct packed {
    logic         ok;
    logic         busy;
    logic         err;
    tsp_color_t   color;
    logic         victim_valid;
    tsp_pa_page_t victim_page;
    tsp_color_t   victim_color;
  } tsp_tt_update_rsp_t;

  // ==========================================================================
  // Migration class (engine to slice, slice to engine)
  // ==========================================================================

  // 3'd1 is not used.
  typedef enum logic [2:0] {
    MIG_FILTER_SET   = 3'd0,
    MIG_DRAIN_POLL   = 3'd2,
    MIG_LINE_TAKE    = 3'd3,
    MIG_LINE_INSTALL = 3'd4,
    MIG_RENAME       = 3'd5,
    MIG_RELEASE      = 3'd6,
    MIG_FORWARD      = 3'd7
  } tsp_mig_op_e;

  typedef struct packed {
    logic          valid;
    logic          dirty;
    tsp_core_vec_t sharers;
    logic          owner_valid;
    tsp_core_id_t  owner;
    tsp_rrpv_t     rrpv;
    tsp_part_t     part;
  } tsp_mig_line_state_t;

  // a held core request on its way from S to D
  typedef struct packed {
    tsp_req_op_e  req_op;
    tsp_core_id_t src;
    tsp_txn_id_t  txn_id;
  } tsp_mig_req_t;

  typedef logic [LINE_IN_PAGE_W-1:0] tsp_line_index_t;

  // page: the page's name in the receiving slice (old name in S, new name in D)
  typedef struct packed {
    tsp_mig_op_e          op;
    logic [MIG_CTX_W-1:0] ctx;
    logic                 role_dest;
    tsp_page_t            page;
    tsp_color_t           new_color;
    tsp_line_index_t      line_index;
    tsp_mig_line_state_t  state;
    tsp_mig_req_t         req;
    tsp_poison_t          poison;
    tsp_line_data_t       data;
  } tsp_mig_op_t;

  typedef struct packed {
    tsp_mig_op_e          op;
    logic [MIG_CTX_W-1:0] ctx;
    logic                 done;
    tsp_line_index_t      line_index;
    tsp_mig_line_state_t  state;
    tsp_mig_req_t         req;
    tsp_poison_t          poison;
    tsp_line_data_t       data;
  } tsp_mig_rsp_t;

  // a held request on its way from S to D, named by D's filter entry
  typedef struct packed {
    logic [MIG_CTX_W-1:0] ctx;
    tsp_line_index_t      line_index;
    tsp_mig_req_t         req;
    tsp_part_t            part;
    tsp_poison_t          poison;
    tsp_line_data_t       data;
  } tsp_mig_fwd_t;

  // ==========================================================================
  // Fault records
  // ==========================================================================

  typedef enum logic [3:0] {
    FAULT_PART_VIOL  = 4'd0,
    FAULT_TAG_CE     = 4'd1,
    FAULT_TAG_UE     = 4'd2,
    FAULT_DATA_CE    = 4'd3,
    FAULT_DATA_UE    = 4'd4,
    FAULT_MEM_RD_ERR = 4'd5,
    FAULT_MEM_WR_ERR = 4'd6,
    FAULT_IO_BURST   = 4'd7,
    FAULT_TT_CE      = 4'd8,
    FAULT_TT_UE      = 4'd9
  } tsp_fault_e;

  localparam int unsigned FAULT_SRC_IO = NUM_SLICES;
  localparam int unsigned FAULT_SRC_TT = NUM_SLICES + 1;

  typedef struct packed {
    tsp_fault_e    kind;
    logic [SLICE_W:0] unit;
    logic          from_io;
    tsp_core_id_t  core;
    tsp_part_t     part;
    tsp_line_t     line;
  } tsp_fault_t;

  function automatic logic fault_is_correctable(tsp_fault_e kind);
    return kind inside {FAULT_TAG_CE, FAULT_DATA_CE, FAULT_TT_CE};
  endfunction

  function automatic logic fault_is_fatal(tsp_fault_e kind);
    return kind inside {FAULT_TAG_UE, FAULT_TT_UE};
  endfunction

  // ==========================================================================
  // Color and partition monitors
  // ==========================================================================

  localparam int unsigned EPOCH_CNT_W = 32;
  localparam int unsigned OCC_CNT_W   = 16;

  typedef enum logic [2:0] {
    MON_HITS      = 3'd0,
    MON_MISSES    = 3'd1,
    MON_USAGE     = 3'd2,
    MON_OCC_COLOR = 3'd3,
    MON_OCC_PART  = 3'd4
  } tsp_mon_kind_e;

  typedef struct packed {
    tsp_mon_kind_e             kind;
    logic                      snapshot;
    logic [LOCAL_COLOR_W-1:0]  index;
  } tsp_mon_addr_t;

  // ==========================================================================
  // Memory AXI4 and I/O AXI4 widths
  // ==========================================================================

  localparam int unsigned AXI_DATA_W    = 512;
  localparam int unsigned AXI_STRB_W    = AXI_DATA_W / 8;
  localparam int unsigned MEM_AXI_ID_W  = MEM_ID_W;
  localparam int unsigned MEM_AXI_USER_W = WORDS_PER_LINE;
  localparam int unsigned IO_AXI_ID_W   = 8;
  localparam int unsigned IO_AXI_USER_W = PART_W;

  // ==========================================================================
  // APB
  // ==========================================================================

  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

endpackage
