// ============================================================================
// tsp_slice_pkg.sv : types shared between the units of one slice
// ============================================================================

package tsp_slice_pkg;

  import tsp_pkg::*;

  // ==========================================================================
  // Queue sizes
  // ==========================================================================

  // A bank's tag queue drains only in cycles without a read of the bank, and
  // the arbiter counts every op in flight as a writer. Under uniform hits at
  // one issue per cycle a short run of ops mostly to one bank (15 of 19) still
  // fills eight entries, and each refused issue then stays in the ingress FIFO
  // as a cycle of delay for every later read. Twelve entries absorb such runs.
  // The third data entry keeps streaming misses with dirty victims at one
  // issue per cycle.
  localparam int unsigned TAG_WQ_DEPTH = 12;
  localparam int unsigned DATA_WQ_DEPTH = 3;
  localparam int unsigned TAG_WQ_CNT_W = $clog2(TAG_WQ_DEPTH + 1);
  localparam int unsigned DATA_WQ_CNT_W = $clog2(DATA_WQ_DEPTH + 1);

  // ==========================================================================
  // Array read latency
  // ==========================================================================

  // Every macro pin is driven from a flop, which adds one cycle to each array
  // read. The latencies count from the read request to the corrected row.
  localparam int unsigned RAM_PIN_STAGES = 1;
  localparam int unsigned TAG_RD_LATENCY = 2 + RAM_PIN_STAGES;
  localparam int unsigned DATA_RD_LATENCY = 2 + RAM_PIN_STAGES;

  // ==========================================================================
  // Replay queue and ingress
  // ==========================================================================

  localparam int unsigned NUM_REPLAY = 16;
  localparam int unsigned REPLAY_ID_W = $clog2(NUM_REPLAY);

  // A REQ message is accepted only while at most REQ_WAIT_MAX REQ messages
  // wait in ingress, which keeps a read hit inside its 12-cycle budget. The
  // FIFO then holds every accepted message.
  localparam int unsigned REQ_WAIT_MAX = 1;
  localparam int unsigned REQ_FIFO_DEPTH = REQ_WAIT_MAX + 1;
  localparam int unsigned IO_FIFO_DEPTH = 4;
  localparam int unsigned IO_RSP_FIFO_DEPTH = 8;

  // egress slots reserved for pipeline responses
  localparam int unsigned EGRESS_DEPTH = 16;
  localparam int unsigned EGRESS_CREDIT_W = $clog2(EGRESS_DEPTH + 1);

  typedef logic [REPLAY_ID_W-1:0] tsp_replay_id_t;

  // ==========================================================================
  // Pipeline operation
  // ==========================================================================

  typedef enum logic [2:0] {
    OPK_CORE  = 3'd0,  // mesh request (RdShared, RdUnique, Upgrade, WriteBack, Evict)
    OPK_IO_RD = 3'd1,
    OPK_IO_WR = 3'd2,
    OPK_FILL  = 3'd3,  // completion: memory fill or read error
    OPK_SNOOP = 3'd4,  // completion: snoops of a hit are all acknowledged
    OPK_MIG   = 3'd5
  } tsp_op_kind_e;

  // where the op's response goes
  typedef enum logic [1:0] {
    DEST_NONE = 2'd0,
    DEST_CORE = 2'd1,
    DEST_IO   = 2'd2
  } tsp_rsp_dest_e;

  // Migration fields of an op. A released op was issued by a release, so the
  // page filter lets it pass.
  typedef struct packed {
    logic                 released;
    tsp_mig_op_e          op;
    logic [MIG_CTX_W-1:0] ctx;
    tsp_mig_line_state_t  state;
  } tsp_op_mig_t;

  // One op as it travels A..E. Completion ops carry the MSHR entry, its way,
  // the snoop result and the fill or snoop data in the payload fields.
  typedef struct packed {
    tsp_op_kind_e   kind;
    tsp_rsp_dest_e  dest;
    tsp_req_op_e    req_op;
    tsp_core_id_t   src;
    tsp_txn_id_t    txn_id;
    tsp_io_tag_t    io_tag;
    tsp_part_t      part;
    tsp_line_t      line;
    // replay
    logic           replay;
    tsp_replay_id_t replay_id;
    logic           counted;      // hit or miss already reported to the monitor
    logic           err;          // memory read error (fill) or failed fetch (replayed I/O write)
    // completion
    tsp_mshr_id_t   mshr_id;
    tsp_way_t       way;
    logic           snp_inv;      // snoop was SnpInv (else SnpShr)
    tsp_core_vec_t  snp_targets;
    logic           has_data;     // payload holds snoop data
    tsp_op_mig_t    mig;
    // payload
    tsp_byte_mask_t strb;
    tsp_poison_t    poison;
    tsp_line_data_t data;
  } tsp_slice_op_t;

  // ==========================================================================
  // MSHR
  // ==========================================================================

  // T3 allocation. A fill with dest DEST_NONE fetches a line for a partial
  // I/O write, a snoop entry with dest DEST_NONE snoops for a waiting request.
  typedef struct packed {
    logic           snoop;         // 1: snoop of a hit, 0: memory fill
    tsp_line_t      line;
    tsp_way_t       way;
    tsp_rsp_dest_e  dest;
    tsp_core_id_t   src;
    tsp_txn_id_t    txn_id;
    tsp_io_tag_t    io_tag;
    tsp_part_t      part;
    logic           snp_inv;
    tsp_core_vec_t  snp_targets;
    logic           waiter_valid;  // replay slot that waits for this fetch
    tsp_replay_id_t waiter;
    logic           released;      // request issued by a release
  } tsp_mshr_alloc_t;

  // one line of the fill buffer
  typedef struct packed {
    tsp_poison_t    poison;
    tsp_line_data_t data;
  } tsp_fill_word_t;

  // MSHR retirement, for the replay queue
  typedef struct packed {
    tsp_mshr_id_t   id;
    logic           err;           // the fetch failed
    logic           waiter_valid;
    tsp_replay_id_t waiter;
  } tsp_mshr_retire_t;

  // ==========================================================================
  // Writeback buffer
  // ==========================================================================

  typedef struct packed {
    tsp_line_t     line;
    logic          dirty;
    tsp_core_vec_t sharers;
    logic          owner_valid;
    tsp_core_id_t  owner;
    tsp_part_t     part;
  } tsp_wbb_alloc_t;

  // ==========================================================================
  // Snoop engine
  // ==========================================================================

  typedef struct packed {
    tsp_snp_tag_t  tag;
    tsp_dn_op_e    op;
    tsp_core_vec_t targets;
    tsp_line_t     line;
  } tsp_snp_req_t;

  typedef struct packed {
    tsp_mshr_id_t   id;
    logic           has_data;
    tsp_poison_t    poison;
    tsp_line_data_t data;
  } tsp_snp_done_t;

  // ==========================================================================
  // Responses to egress
  // ==========================================================================

  // A unicast response; egress sets target to the one-hot of core.
  typedef struct packed {
    tsp_dn_op_e     op;
    tsp_core_id_t   core;
    tsp_txn_id_t    txn_id;
    tsp_grant_e     grant;
    tsp_line_t      line;
    tsp_poison_t    poison;
    tsp_line_data_t data;
  } tsp_slice_rsp_t;

  // ==========================================================================
  // Color monitor
  // ==========================================================================

  typedef logic [LOCAL_COLOR_W-1:0] tsp_local_color_t;

  typedef struct packed {
    tsp_local_color_t color;
    tsp_part_t        part;
    logic             hit;
    logic             miss;
    logic             first_touch;
    logic             alloc;
    tsp_local_color_t alloc_color;
    tsp_part_t        alloc_part;
    logic             evict;
    tsp_local_color_t evict_color;
    tsp_part_t        evict_part;
  } tsp_mon_evt_t;

  // ==========================================================================
  // Fault sources merged per slice
  // ==========================================================================

  localparam int unsigned FSRC_INGRESS = 0;  // REQ partition violations
  localparam int unsigned FSRC_IO_INGRESS = 1;  // I/O partition violations
  localparam int unsigned FSRC_TAG = 2;
  localparam int unsigned FSRC_DATA = 3;
  localparam int unsigned FSRC_MSHR = 4;
  localparam int unsigned FSRC_WBB = 5;
  localparam int unsigned NUM_FAULT_SRCS = 6;

  // ==========================================================================
  // Replay queue
  // ==========================================================================

  typedef enum logic [1:0] {
    DEP_NONE      = 2'd0,  // waits only for older requests of its set
    DEP_MSHR      = 2'd1,
    DEP_WBB       = 2'd2,
    DEP_WBB_SNOOP = 2'd3   // waits for the back-invalidation of a writeback entry
  } tsp_dep_kind_e;

  typedef struct packed {
    tsp_dep_kind_e        kind;
    logic [MSHR_ID_W-1:0] id;    // MSHR or WBB entry
    logic                 met;   // retired before the op reached the queue
  } tsp_dep_t;

  // ==========================================================================
  // Directory decision
  // ==========================================================================

  typedef enum logic [2:0] {
    ACT_NONE  = 3'd0,
    ACT_WAIT  = 3'd1,  // into the replay queue
    ACT_SNOOP = 3'd2,  // snoop the other copies, then replay
    ACT_DONE  = 3'd3,  // served in this pass
    ACT_ALLOC = 3'd4,  // miss that takes a way
    ACT_ERROR = 3'd5   // Error response, nothing changes
  } tsp_tag_action_e;

  // ==========================================================================
  // Tag stage to data stage
  // ==========================================================================

  typedef enum logic [1:0] {
    DSRC_NONE  = 2'd0,
    DSRC_READ  = 2'd1,  // the row read in D1
    DSRC_OP    = 2'd2,  // the op's payload (fill, snoop data, WriteBack, full I/O write)
    DSRC_MERGE = 2'd3   // payload bytes under strb over the row read in D1
  } tsp_data_src_e;

  // answer of a line move at E
  typedef struct packed {
    logic                rsp_valid;
    logic                done;
    tsp_mig_line_state_t state;
  } tsp_ds_mig_t;

  typedef struct packed {
    tsp_slice_op_t  op;
    tsp_way_t       way;
    logic           data_rd;
    logic           data_wr;
    tsp_data_src_e  wr_src;
    logic           victim_wb;    // the row read goes to the WBB
    tsp_wbb_id_t    wbb_id;
    tsp_tag_t       victim_tag;   // victim's tag and partition, for the record of its read
    tsp_part_t      victim_part;
    logic           rsp_valid;
    tsp_dn_op_e     rsp_op;
    tsp_grant_e     grant;
    tsp_data_src_e  rsp_src;
    tsp_io_status_e io_status;
    tsp_ds_mig_t    mig;
  } tsp_dstage_t;

  // ==========================================================================
  // Page filter and hold buffer
  // ==========================================================================

  localparam int unsigned NUM_FILTER = 2 * NUM_MIG_CTX;  // {ctx, role}
  localparam int unsigned FILTER_ID_W = $clog2(NUM_FILTER);
  localparam int unsigned NUM_HOLD = 32;
  localparam int unsigned HOLD_ID_W = $clog2(NUM_HOLD);
  localparam int unsigned NUM_HOLD_BUF = 8;
  localparam int unsigned HOLD_BUF_ID_W = $clog2(NUM_HOLD_BUF);

  typedef logic [FILTER_ID_W-1:0] tsp_filter_id_t;
  typedef logic [HOLD_ID_W-1:0] tsp_hold_id_t;
  typedef logic [HOLD_BUF_ID_W-1:0] tsp_hold_buf_id_t;

  // a held core request; WriteBack data sits in a line buffer
  typedef struct packed {
    tsp_req_op_e      req_op;
    tsp_core_id_t     src;
    tsp_txn_id_t      txn_id;
    tsp_part_t        part;
    tsp_line_index_t  line_index;
    logic             has_buf;
    tsp_hold_buf_id_t buf_id;
  } tsp_held_t;

endpackage
