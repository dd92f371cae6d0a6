// ============================================================================
// tsp_tb_common.svh : testbench types, log and check counters
// ============================================================================

typedef longint unsigned u64_t;

// ============================================================================
// Check counters
// ============================================================================

class tsp_log;
  static int unsigned passed;
  static int unsigned failed;
  static int unsigned max_msgs = 40;
  static int unsigned shown;
  static longint      cycle;
  static string       first_fail;
  static bit          trace_moves;

  static function void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (first_fail == "") first_fail = what;
      if (shown < max_msgs) $display("[%0d] CHECK FAILED: %s", cycle, what);
      else if (shown == max_msgs) $display("[%0d] further failures not shown", cycle);
      shown++;
    end
  endfunction

  static function void fail(string what);
    check(1'b0, what);
  endfunction

  static function void info(string what);
    $display("[%0d] %s", cycle, what);
  endfunction

  // page move events, printed with +MIG_TRACE
  static function void trace(string what);
    if (trace_moves) $display("[%0d] trace: %s", cycle, what);
  endfunction
endclass

// ============================================================================
// Names, addresses and values
// ============================================================================

// PA line address (PA[47:6]) as a 64-bit key
function automatic u64_t pa_key(tsp_pa_line_t pa);
  return u64_t'(pa);
endfunction

function automatic tsp_pa_line_t key_pa(u64_t key);
  return tsp_pa_line_t'(key);
endfunction

function automatic tsp_color_t pa_color(tsp_pa_line_t pa);
  return pa[COLOR_LSB-LINE_OFFSET_W +: COLOR_W];
endfunction

function automatic u64_t pa_page(tsp_pa_line_t pa);
  return u64_t'(pa >> LINE_IN_PAGE_W);
endfunction

// line of page (color c, slice-local page tag t, line l) as a PA
function automatic tsp_pa_line_t make_pa(int unsigned page_tag, int unsigned color, int unsigned line);
  tsp_pa_line_t pa;
  pa = '0;
  pa[PAGE_TAG_LSB-LINE_OFFSET_W +: PAGE_TAG_W] = PAGE_TAG_W'(page_tag);
  pa[COLOR_LSB-LINE_OFFSET_W +: COLOR_W]       = COLOR_W'(color);
  pa[0 +: LINE_IN_PAGE_W]                      = LINE_IN_PAGE_W'(line);
  return pa;
endfunction

// Initial memory contents: every word names its line and position.
function automatic tsp_line_data_t initial_line(tsp_pa_line_t pa);
  tsp_line_data_t data;
  for (int w = 0; w < WORDS_PER_LINE; w++)
    data[w*WORD_BITS +: WORD_BITS] = {4'hC, 4'(w), 56'(pa)};
  return data;
endfunction

function automatic tsp_line_data_t merge_bytes(tsp_line_data_t old_data, tsp_line_data_t new_data,
                                               tsp_byte_mask_t strb);
  tsp_line_data_t result;
  result = old_data;
  for (int b = 0; b < LINE_BYTES; b++)
    if (strb[b]) result[b*8 +: 8] = new_data[b*8 +: 8];
  return result;
endfunction

// A poisoned word stays poisoned unless every byte of it is written.
function automatic tsp_poison_t merge_poison(tsp_poison_t old_poison, tsp_byte_mask_t strb);
  tsp_poison_t result;
  result = old_poison;
  for (int w = 0; w < WORDS_PER_LINE; w++)
    if (&strb[w*8 +: 8]) result[w] = 1'b0;
  return result;
endfunction

// equal on every word that is not poisoned, and equal poison
function automatic bit line_equal(tsp_line_data_t a, tsp_poison_t pa_bits, tsp_line_data_t b,
                                  tsp_poison_t pb_bits);
  if (pa_bits != pb_bits) return 1'b0;
  for (int w = 0; w < WORDS_PER_LINE; w++)
    if (!pa_bits[w] && a[w*WORD_BITS +: WORD_BITS] != b[w*WORD_BITS +: WORD_BITS]) return 1'b0;
  return 1'b1;
endfunction

// mesh position distance
function automatic int unsigned mesh_hops(int unsigned core, int unsigned slice);
  int dx;
  int dy;
  dx = int'(core % 4) - int'(slice % 4);
  dy = int'(core / 4) - int'(slice / 4);
  return int'((dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy));
endfunction

function automatic string req_op_name(tsp_req_op_e op);
  return op.name();
endfunction

// ============================================================================
// Records shared by the agents, the model and the scoreboard
// ============================================================================

typedef struct {
  int unsigned   slice;
  tsp_req_msg_t  msg;
} tsp_req_item_t;

typedef struct {
  int unsigned   slice;
  tsp_srsp_msg_t msg;
} tsp_srsp_item_t;

// expected outcome of one request at its lookup
typedef enum int { EXP_DATA_E, EXP_DATA_S, EXP_ACK, EXP_ERROR, EXP_ANY } tsp_exp_kind_e;

typedef struct {
  bit            valid;
  tsp_exp_kind_e kind;
  bit            hit;
  bit            snooped;      // a snoop of another core precedes the response
  bit            exact;
  longint        accept_cycle;
  tsp_req_op_e   op;
  int unsigned   slice;
  tsp_pa_line_t  pa;
} tsp_expect_t;

// expected snoop at a slice's DN port
typedef struct {
  tsp_dn_op_e    op;
  tsp_line_t     line;
  tsp_core_vec_t targets;
  bit            victim;       // back-invalidation of a victim in the writeback buffer
  longint        alloc_id;     // allocation of the line that the snoop was sent for
  longint        cycle;
} tsp_exp_snoop_t;

// fault record as software reads it
typedef struct {
  tsp_fault_e  kind;
  int unsigned unit;
  int unsigned core;
  int unsigned part;
  tsp_line_t   line;
  bit          check_core;
  bit          check_line;
} tsp_exp_fault_t;
