-- ============================================================================
-- pipe.m : slice pipeline model, one clock rule per cycle
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================

const
  NUM_SETS      : 2;
  NUM_WAYS      : 2;
  NUM_BANKS     : 1;      -- both sets share one tag bank and one data bank
  NUM_MSHRS     : 2;
  NUM_WBBS      : 2;
  REPLAY_DEPTH  : 2;
  WQ_DEPTH      : 2;      -- tag and data write queue entries per bank
  HOLD_DEPTH    : 1;
  INGRESS_DEPTH : 2;      -- a request and the fence behind it
  REQUEST_ROOM  : 1;      -- a request enters only while fewer are queued
  NUM_REQS      : 3;      -- requests the mesh sends in one run
  WRITEBACKS    : true;   -- the mesh also sends WriteBack
  B1_REQUESTS   : false;  -- the mesh also requests B1 in the install set

  -- stages after issue (issue itself is stage A)
  T1            : 0;
  T2            : 1;
  T3            : 2;
  D1            : 3;
  D2            : 4;
  E             : 5;
  NUM_STAGES    : 6;

  -- arbitration classes
  COMPLETION    : 0;
  REQUEST       : 1;
  MIGRATION     : 2;

-- ============================================================================
-- Types
-- ============================================================================

type
  set_t       : 0..NUM_SETS-1;
  way_t       : 0..NUM_WAYS-1;
  bank_t      : 0..NUM_BANKS-1;
  stage_t     : 0..NUM_STAGES-1;
  class_t     : 0..2;
  mshr_id_t   : 0..NUM_MSHRS-1;
  wbb_id_t    : 0..NUM_WBBS-1;
  req_id_t    : scalarset(NUM_REQS);

  -- P_OLD and P_NEW are the two names of one line of the moving page. The
  -- move goes between two colors of this slice, so the slice is both source
  -- and destination.
  line_t      : enum { P_OLD, A0, B0, P_NEW, A1, B1 };
  target_t    : enum { TO_PAGE, TO_A0, TO_B0, TO_B1 };

  kind_t      : enum { RD, RU, WB, FILL, SNOOP_DONE, MOVE_OUT, INSTALL, RELEASED };
  req_state_t : enum { R_UNSENT, R_INGRESS, R_ACTIVE, R_HELD, R_RETRY, R_DONE };
  wait_t      : enum { W_NONE, W_MSHR, W_WBB };
  mshr_state_t: enum { M_MEMORY, M_SNOOP, M_READY, M_ISSUED };
  phase_t     : enum { PH_IDLE, PH_HOLD, PH_MOVE, PH_INSTALL, PH_COMMIT, PH_RELEASE, PH_DONE };

  way_state_t : record
    valid  : boolean;
    line   : line_t;
    dirty  : boolean;     -- dirty or shared, so eviction needs the WBB
    busy   : boolean;     -- owned by an MSHR
    owner  : mshr_id_t;
  end;

  row_t : array [way_t] of way_state_t;

  request_t : record
    state  : req_state_t;
    kind   : kind_t;      -- RD, RU or WB
    line   : line_t;
  end;

  -- request ops (RD, RU, WB, RELEASED) use req, completion ops use mshr
  op_t : record
    valid      : boolean;
    kind       : kind_t;
    set        : set_t;
    req        : req_id_t;
    mshr       : mshr_id_t;
    data_read  : boolean;   -- D1 reads the data bank
    data_write : boolean;   -- E queues a data write
    respond    : boolean;   -- E answers the request
    wbb        : wbb_id_t;  -- victim data captured in D1
    done       : boolean;   -- engine op succeeded
    row        : row_t;     -- read at T1, decided at T3, queued at D1
    tag_write  : boolean;   -- D1 queues the row
  end;

  replay_t : record
    valid  : boolean;
    req    : req_id_t;
    wait   : wait_t;
    mshr   : mshr_id_t;
    wbb    : wbb_id_t;
    issued : boolean;       -- in the pipeline, keeps its place
  end;

  mshr_t : record
    active : boolean;
    state  : mshr_state_t;
    fill   : boolean;       -- memory fill, else snoop of a hit
    line   : line_t;
    way    : way_t;
    req    : req_id_t;
  end;

  wbb_t : record
    active   : boolean;
    line     : line_t;
    captured : boolean;     -- victim data read
  end;

  -- a fence is a RenameAck, which names no request
  ingress_entry_t : record
    fence  : boolean;
    req    : req_id_t;
  end;

  write_queue_t : record
    count : 0..WQ_DEPTH;
    set   : array [0..WQ_DEPTH-1] of set_t;
  end;

  tag_queue_t : record
    count : 0..WQ_DEPTH;
    entry : array [0..WQ_DEPTH-1] of record set: set_t; row: row_t; end;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  tag_ram    : array [set_t] of row_t;
  tag_queue  : array [bank_t] of tag_queue_t;   -- oldest first
  data_queue : array [bank_t] of write_queue_t;
  pipe       : array [stage_t] of op_t;

  -- The row of the last tag write to each set. Only the checks read it, so
  -- a read that misses a queued row is caught.
  last_row   : array [set_t] of row_t;

  request    : array [req_id_t] of request_t;
  ingress    : record count: 0..INGRESS_DEPTH; entry: array [0..INGRESS_DEPTH-1] of ingress_entry_t; end;
  replay     : array [0..REPLAY_DEPTH-1] of replay_t;   -- oldest first
  hold       : record count: 0..HOLD_DEPTH; entry: array [0..HOLD_DEPTH-1] of req_id_t; end;
  hold_write : record valid: boolean; req: req_id_t; end;   -- held grant, into the hold buffer next cycle

  mshr       : array [mshr_id_t] of mshr_t;
  wbb        : array [wbb_id_t] of wbb_t;
  completion : record count: 0..NUM_MSHRS; entry: array [0..NUM_MSHRS-1] of mshr_id_t; end;

  last_grant : class_t;
  phase      : phase_t;
  engine_op  : kind_t;      -- MOVE_OUT or INSTALL waiting to issue, else undefined
  carried    : boolean;     -- engine holds the moved line
  carried_dirty : boolean;
  renamed    : boolean;     -- the core renamed and answered on SRSP
  fence_counted : boolean;
  retiring   : boolean;     -- old-name entry after RELEASE
  releasing  : boolean;     -- new-name entry issuing its list
  release_left : 0..HOLD_DEPTH;
  finished   : boolean;

-- ============================================================================
-- Helpers
-- ============================================================================

function set_of(l: line_t): set_t;
begin
  if l = P_OLD | l = A0 | l = B0 then return 0; else return 1; end;
end;

function bank_of(s: set_t): bank_t;
begin
  return s % NUM_BANKS;
end;

function is_page(l: line_t): boolean;
begin
  return l = P_OLD | l = P_NEW;
end;

-- both entries hold requests of the page
function holding(): boolean;
begin
  return phase = PH_HOLD | phase = PH_MOVE | phase = PH_INSTALL | phase = PH_COMMIT;
end;

function filter_active(): boolean;
begin
  return holding() | retiring | releasing;
end;

function is_request_op(k: kind_t): boolean;
begin
  return k = RD | k = RU | k = WB | k = RELEASED;
end;

-- line an op works on
function op_line(o: op_t): line_t;
begin
  if is_request_op(o.kind) then
    return request[o.req].line;
  elsif o.kind = FILL | o.kind = SNOOP_DONE then
    return mshr[o.mshr].line;
  elsif o.kind = MOVE_OUT then
    return P_OLD;
  else
    return P_NEW;
  end;
end;

function has_replay_entry(r: req_id_t): boolean;
begin
  return exists i: 0..REPLAY_DEPTH-1 do replay[i].valid & replay[i].req = r end;
end;

function replay_slot(r: req_id_t): 0..REPLAY_DEPTH-1;
begin
  for i: 0..REPLAY_DEPTH-1 do
    if replay[i].valid & replay[i].req = r then
      return i;
    end;
  end;
  error "no replay entry";
end;

function replay_count(): 0..REPLAY_DEPTH;
var n: 0..REPLAY_DEPTH;
begin
  n := 0;
  for i: 0..REPLAY_DEPTH-1 do
    if replay[i].valid then n := n + 1; end;
  end;
  return n;
end;

-- an entry may issue once woken and oldest of its set
function replay_ready(i: 0..REPLAY_DEPTH-1): boolean;
begin
  if !replay[i].valid | replay[i].issued | replay[i].wait != W_NONE then
    return false;
  end;
  for j: 0..REPLAY_DEPTH-1 do
    if j < i & replay[j].valid then
      if set_of(request[replay[j].req].line) = set_of(request[replay[i].req].line) then
        return false;
      end;
    end;
  end;
  return true;
end;

function free_mshrs(): 0..NUM_MSHRS;
var n: 0..NUM_MSHRS;
begin
  n := 0;
  for m: mshr_id_t do
    if !mshr[m].active then n := n + 1; end;
  end;
  return n;
end;

function free_wbbs(): 0..NUM_WBBS;
var n: 0..NUM_WBBS;
begin
  n := 0;
  for w: wbb_id_t do
    if !wbb[w].active then n := n + 1; end;
  end;
  return n;
end;

function queue_has(q: write_queue_t; s: set_t): boolean;
begin
  return exists i: 0..WQ_DEPTH-1 do i < q.count & q.set[i] = s end;
end;

procedure queue_push(var q: write_queue_t; s: set_t);
begin
  assert q.count < WQ_DEPTH "write queue overflow";
  q.set[q.count] := s;
  q.count := q.count + 1;
end;

procedure queue_pop(var q: write_queue_t);
var i: 0..WQ_DEPTH;
begin
  i := 1;
  while i < q.count do
    q.set[i - 1] := q.set[i];
    i := i + 1;
  end;
  undefine q.set[q.count - 1];
  q.count := q.count - 1;
end;

-- the newest queued row of the set, else the SRAM row
function tag_row(s: set_t): row_t;
var row: row_t;
begin
  row := tag_ram[s];
  alias q: tag_queue[bank_of(s)] do
    for i: 0..WQ_DEPTH-1 do
      if i < q.count then
        if q.entry[i].set = s then
          row := q.entry[i].row;
        end;
      end;
    end;
  end;
  return row;
end;

procedure tag_push(s: set_t; row: row_t);
begin
  alias q: tag_queue[bank_of(s)] do
    assert q.count < WQ_DEPTH "write queue overflow";
    q.entry[q.count].set := s;
    q.entry[q.count].row := row;
    q.count := q.count + 1;
  end;
  last_row[s] := row;
end;

-- the queue head reaches the SRAM
procedure tag_drain(var q: tag_queue_t);
var i: 0..WQ_DEPTH;
begin
  tag_ram[q.entry[0].set] := q.entry[0].row;
  i := 1;
  while i < q.count do
    q.entry[i - 1] := q.entry[i];
    i := i + 1;
  end;
  undefine q.entry[q.count - 1];
  q.count := q.count - 1;
end;

-- fields of an invalid way, and the owner of a way that is not busy, are
-- undefined and not compared
function same_row(x: row_t; y: row_t): boolean;
begin
  for w: way_t do
    if x[w].valid != y[w].valid then
      return false;
    end;
    if x[w].valid then
      if x[w].line != y[w].line | x[w].dirty != y[w].dirty | x[w].busy != y[w].busy then
        return false;
      end;
      if x[w].busy then
        if x[w].owner != y[w].owner then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

-- an answered request keeps no kind or line, so that its history is not state
procedure finish(r: req_id_t);
begin
  undefine request[r];
  request[r].state := R_DONE;
end;

procedure clear_op(var o: op_t);
begin
  undefine o;
  o.valid := false;
end;

procedure clear_way(var w: way_state_t);
begin
  undefine w;
  w.valid := false;
end;

-- ============================================================================
-- Replay queue
-- ============================================================================

procedure replay_wait(r: req_id_t; w: wait_t; m: mshr_id_t; b: wbb_id_t);
var i: 0..REPLAY_DEPTH-1;
begin
  if has_replay_entry(r) then
    i := replay_slot(r);
  else
    i := replay_count();
    assert i < REPLAY_DEPTH "replay queue overflow";
    replay[i].valid := true;
    replay[i].req := r;
  end;
  replay[i].issued := false;
  replay[i].wait := w;
  undefine replay[i].mshr;
  undefine replay[i].wbb;
  if w = W_MSHR then replay[i].mshr := m; end;
  if w = W_WBB then replay[i].wbb := b; end;
end;

procedure replay_remove(r: req_id_t);
var i: 0..REPLAY_DEPTH;
begin
  if has_replay_entry(r) then
    i := replay_slot(r) + 1;
    while i < REPLAY_DEPTH do
      replay[i - 1] := replay[i];
      i := i + 1;
    end;
    undefine replay[REPLAY_DEPTH - 1];
    replay[REPLAY_DEPTH - 1].valid := false;
  end;
end;

procedure wake_mshr(m: mshr_id_t);
begin
  for i: 0..REPLAY_DEPTH-1 do
    if replay[i].valid & replay[i].wait = W_MSHR then
      if replay[i].mshr = m then
        replay[i].wait := W_NONE;
        undefine replay[i].mshr;
      end;
    end;
  end;
end;

procedure wake_wbb(b: wbb_id_t);
begin
  for i: 0..REPLAY_DEPTH-1 do
    if replay[i].valid & replay[i].wait = W_WBB then
      if replay[i].wbb = b then
        replay[i].wait := W_NONE;
        undefine replay[i].wbb;
      end;
    end;
  end;
end;

-- ============================================================================
-- Allocation checks
-- ============================================================================

-- a line of the page may be allocated only where the move allows it
procedure check_allocation(l: line_t);
begin
  if l = P_OLD then
    assert phase = PH_IDLE | phase = PH_HOLD "old name allocated after HOLD drained";
  elsif l = P_NEW then
    assert phase = PH_RELEASE | phase = PH_DONE "new name allocated before RELEASE";
  end;
end;

function excluded(row: row_t; w: way_t): boolean;
begin
  return filter_active() & row[w].valid & is_page(row[w].line);
end;

-- SRRIP with every way at RRPV 3: the first way the filter does not exclude,
-- busy or not
function victim_way(row: row_t): way_t;
begin
  for w: way_t do
    if !excluded(row, w) then
      return w;
    end;
  end;
  error "every way excluded";
end;

-- ============================================================================
-- Stage T3: tag decision
-- ============================================================================

procedure decide_request(var o: op_t);
var r: req_id_t;
    l: line_t;
    s: set_t;
    older: boolean;
    hit: boolean;
    w: way_t;
    v: way_t;
    m: mshr_id_t;
    b: wbb_id_t;
    in_wbb: boolean;
begin
  r := o.req;
  l := request[r].line;
  s := set_of(l);

  -- set order: wait behind any older request of the set
  older := false;
  for i: 0..REPLAY_DEPTH-1 do
    if replay[i].valid & replay[i].req != r then
      if set_of(request[replay[i].req].line) = s then
        if !has_replay_entry(r) then
          older := true;
        elsif i < replay_slot(r) then
          older := true;
        end;
      end;
    end;
  end;
  if older then
    replay_wait(r, W_NONE, 0, 0);
    o.data_write := false;
    return;
  end;

  -- tag compare, busy ways count as hits
  hit := false;
  for k: way_t do
    if o.row[k].valid then
      if o.row[k].line = l then
        hit := true;
        w := k;
      end;
    end;
  end;

  if hit then
    if o.row[w].busy then
      replay_wait(r, W_MSHR, o.row[w].owner, 0);
      o.data_write := false;
      return;
    end;
    replay_remove(r);
    o.tag_write := true;
    if request[r].kind = RD then
      o.data_read := true;
      o.respond := true;
    elsif request[r].kind = RU then
      -- hit that must snoop the L1s
      m := 0;
      for k: mshr_id_t do
        if !mshr[k].active then m := k; end;
      end;
      assert !mshr[m].active "no MSHR despite the credit";
      mshr[m].active := true;
      mshr[m].state := M_SNOOP;
      mshr[m].fill := false;
      mshr[m].line := l;
      mshr[m].way := w;
      mshr[m].req := r;
      o.row[w].busy := true;
      o.row[w].owner := m;
    else
      o.row[w].dirty := true;
      o.respond := true;
    end;
    return;
  end;

  -- miss on a line whose writeback is still in flight
  in_wbb := false;
  for k: wbb_id_t do
    if wbb[k].active then
      if wbb[k].line = l then
        in_wbb := true;
        b := k;
      end;
    end;
  end;
  if in_wbb then
    replay_wait(r, W_WBB, 0, b);
    o.data_write := false;
    return;
  end;

  -- writeback miss: acknowledged and dropped
  if request[r].kind = WB then
    replay_remove(r);
    o.data_write := false;
    o.respond := true;
    return;
  end;

  v := victim_way(o.row);
  if o.row[v].valid & o.row[v].busy then
    replay_wait(r, W_MSHR, o.row[v].owner, 0);
    return;
  end;

  replay_remove(r);
  check_allocation(l);
  if o.row[v].valid & o.row[v].dirty then
    b := 0;
    for k: wbb_id_t do
      if !wbb[k].active then b := k; end;
    end;
    assert !wbb[b].active "no WBB entry despite the credit";
    wbb[b].active := true;
    wbb[b].line := o.row[v].line;
    wbb[b].captured := false;
    o.wbb := b;
    o.data_read := true;
  end;
  m := 0;
  for k: mshr_id_t do
    if !mshr[k].active then m := k; end;
  end;
  assert !mshr[m].active "no MSHR despite the credit";
  mshr[m].active := true;
  mshr[m].state := M_MEMORY;
  mshr[m].fill := true;
  mshr[m].line := l;
  mshr[m].way := v;
  mshr[m].req := r;
  o.row[v].valid := true;
  o.row[v].line := l;
  o.row[v].dirty := false;
  o.row[v].busy := true;
  o.row[v].owner := m;
  o.tag_write := true;
end;

procedure decide_completion(var o: op_t);
var w: way_t;
begin
  w := mshr[o.mshr].way;
  assert o.row[w].valid & o.row[w].busy & o.row[w].owner = o.mshr "MSHR lost its way";
  o.row[w].busy := false;
  undefine o.row[w].owner;
  if !mshr[o.mshr].fill then
    o.row[w].dirty := true;
    o.data_read := true;
  end;
  o.tag_write := true;
end;

procedure decide_move_out(var o: op_t);
var found: boolean;
begin
  found := false;
  for k: way_t do
    if o.row[k].valid then
      if o.row[k].line = P_OLD then
        assert !o.row[k].busy "moved line still busy";
        found := true;
        carried_dirty := o.row[k].dirty;
        clear_way(o.row[k]);
      end;
    end;
  end;
  o.done := found;
  if found then
    o.data_read := true;
    o.tag_write := true;
  end;
end;

procedure decide_install(var o: op_t);
var v: way_t;
    b: wbb_id_t;
begin
  v := victim_way(o.row);
  assert !exists k: way_t do o.row[k].valid & o.row[k].line = P_NEW end
         "second copy of the moved line";
  if o.row[v].valid & o.row[v].busy then
    -- busy victim: the engine issues the install again
    o.done := false;
    o.data_write := false;
    return;
  end;
  if o.row[v].valid & o.row[v].dirty then
    b := 0;
    for k: wbb_id_t do
      if !wbb[k].active then b := k; end;
    end;
    assert !wbb[b].active "no WBB entry despite the credit";
    wbb[b].active := true;
    wbb[b].line := o.row[v].line;
    wbb[b].captured := false;
    o.wbb := b;
    o.data_read := true;
  end;
  o.row[v].valid := true;
  o.row[v].line := P_NEW;
  o.row[v].dirty := carried_dirty;
  o.row[v].busy := false;
  undefine o.row[v].owner;
  o.done := true;
  o.tag_write := true;
end;

-- ============================================================================
-- Stage A: arbitration and issue
-- ============================================================================

-- A set is busy for an op entering T1 next cycle while an op to it is in T1,
-- and until every data write to it has left the data queue. The younger op
-- gets the older one's row from the queue at T1, or from the bypass in T1
-- and T2 when the older one queues it then.
function set_busy(s: set_t): boolean;
begin
  return (pipe[T1].valid & pipe[T1].set = s)
         | (exists st: T2..D2 do pipe[st].valid & pipe[st].set = s & pipe[st].data_write end)
         | queue_has(data_queue[bank_of(s)], s);
end;

-- Every op in T1 to T3 may still queue a row at its D1, and the queue drains
-- in each cycle without a read of its bank. The check follows the queue to
-- the D1 of an op issued now, as if no later op read the bank, and refuses
-- the op if a read or a write on the way meets a full queue.
function tag_room(b: bank_t): boolean;
var level: 0..WQ_DEPTH;
    write: boolean;
    st: stage_t;
begin
  level := tag_queue[b].count;

  -- new op's T1 read, then the rows of the ops in flight, T3 first
  for c: 0..T3 do
    st := T3 - c;
    write := pipe[st].valid & bank_of(pipe[st].set) = b;
    if (c = 0 | write) & level = WQ_DEPTH then
      return false;
    end;
    if c != 0 & level > 0 then
      level := level - 1;
    end;
    if write then
      level := level + 1;
    end;
  end;

  -- new op's row
  return level < WQ_DEPTH;
end;

-- room for the row write and the data write of an op issued now
function write_credit(s: set_t; writes_data: boolean): boolean;
var data_writers: 0..NUM_STAGES;
    b: bank_t;
begin
  b := bank_of(s);
  data_writers := 0;
  for st: T1..D2 do
    if pipe[st].valid then
      if bank_of(pipe[st].set) = b & pipe[st].data_write then
        data_writers := data_writers + 1;
      end;
    end;
  end;
  return tag_room(b)
         & (!writes_data | data_queue[b].count + data_writers + 1 <= WQ_DEPTH);
end;

-- MSHR, WBB and replay slot for every undecided request op, and this one
function request_credit(r: req_id_t): boolean;
var undecided: 0..NUM_STAGES;
    installs: 0..NUM_STAGES;
    need_slot: 0..NUM_STAGES;
begin
  undecided := 0;
  installs := 0;
  need_slot := 0;
  for st: T1..T2 do
    if pipe[st].valid then
      if is_request_op(pipe[st].kind) then
        undecided := undecided + 1;
        if !has_replay_entry(pipe[st].req) then need_slot := need_slot + 1; end;
      elsif pipe[st].kind = INSTALL then
        installs := installs + 1;
      end;
    end;
  end;
  if !has_replay_entry(r) then need_slot := need_slot + 1; end;
  return free_mshrs() >= undecided + 1
         & free_wbbs() >= undecided + installs + 1
         & REPLAY_DEPTH - replay_count() >= need_slot;
end;

function install_credit(): boolean;
var claims: 0..NUM_STAGES;
begin
  claims := 0;
  for st: T1..T2 do
    if pipe[st].valid then
      if is_request_op(pipe[st].kind) | pipe[st].kind = INSTALL then
        claims := claims + 1;
      end;
    end;
  end;
  return free_wbbs() >= claims + 1;
end;

function oldest_ready_replay(): 0..REPLAY_DEPTH;
begin
  for i: 0..REPLAY_DEPTH-1 do
    if replay_ready(i) then return i; end;
  end;
  return REPLAY_DEPTH;
end;

-- request class head: the oldest woken replay, else the ingress head
function request_head(): req_id_t;
var i: 0..REPLAY_DEPTH;
begin
  i := oldest_ready_replay();
  if i < REPLAY_DEPTH then
    return replay[i].req;
  end;
  return ingress.entry[0].req;
end;

-- a fence at the head of the request class
function fence_head(): boolean;
begin
  return oldest_ready_replay() = REPLAY_DEPTH & ingress.count > 0 & ingress.entry[0].fence;
end;

function request_pending(): boolean;
begin
  return oldest_ready_replay() < REPLAY_DEPTH | ingress.count > 0;
end;

function request_op(r: req_id_t; k: kind_t): op_t;
var o: op_t;
begin
  undefine o;
  o.valid := true;
  o.kind := k;
  o.req := r;
  o.set := set_of(request[r].line);
  o.data_read := false;
  o.data_write := (request[r].kind = WB);
  o.tag_write := false;
  o.respond := false;
  return o;
end;

-- The filter takes page requests at issue. From RELEASE on it takes only new
-- requests, because a replay of a released request must not be held again,
-- and answers them with Retry while the entry of their name is retiring or
-- releasing.
function diverted(r: req_id_t; from_replay: boolean): boolean;
begin
  if !is_page(request[r].line) then
    return false;
  elsif holding() then
    return true;
  elsif from_replay then
    return false;
  elsif request[r].line = P_OLD then
    return retiring;
  else
    return releasing;
  end;
end;

-- A diverted request is held only while the entries hold. The room counts a
-- held grant still in the write register.
function hold_open(r: req_id_t): boolean;
begin
  return holding() & hold.count + (hold_write.valid ? 1 : 0) < HOLD_DEPTH;
end;

-- can the head of class c issue this cycle (the filter diverts page requests)
function can_issue(c: class_t): boolean;
var r: req_id_t;
begin
  if c = COMPLETION then
    if completion.count = 0 then return false; end;
    return !set_busy(set_of(mshr[completion.entry[0]].line))
           & write_credit(set_of(mshr[completion.entry[0]].line), true);
  elsif c = REQUEST then
    if !request_pending() then return false; end;
    if fence_head() then return true; end;
    r := request_head();
    if diverted(r, oldest_ready_replay() < REPLAY_DEPTH) then
      return true;
    end;
    return !set_busy(set_of(request[r].line))
           & write_credit(set_of(request[r].line), request[r].kind = WB)
           & request_credit(r);
  else
    if !isundefined(engine_op) then
      if engine_op = MOVE_OUT then
        return !set_busy(0) & write_credit(0, false);
      else
        return !set_busy(1) & write_credit(1, true) & install_credit();
      end;
    elsif releasing & hold.count > 0 then
      r := hold.entry[0];
      return !set_busy(set_of(request[r].line))
             & write_credit(set_of(request[r].line), request[r].kind = WB)
             & request_credit(r);
    end;
    return false;
  end;
end;

procedure push_ingress(r: req_id_t);
begin
  request[r].state := R_INGRESS;
  ingress.entry[ingress.count].fence := false;
  ingress.entry[ingress.count].req := r;
  ingress.count := ingress.count + 1;
end;

procedure push_fence();
begin
  ingress.entry[ingress.count].fence := true;
  undefine ingress.entry[ingress.count].req;
  ingress.count := ingress.count + 1;
end;

procedure take_ingress();
var i: 0..INGRESS_DEPTH;
begin
  i := 1;
  while i < ingress.count do
    ingress.entry[i - 1] := ingress.entry[i];
    i := i + 1;
  end;
  undefine ingress.entry[ingress.count - 1];
  ingress.count := ingress.count - 1;
end;

procedure take_hold();
var i: 0..HOLD_DEPTH;
begin
  i := 1;
  while i < hold.count do
    hold.entry[i - 1] := hold.entry[i];
    i := i + 1;
  end;
  undefine hold.entry[hold.count - 1];
  hold.count := hold.count - 1;
end;

procedure take_completion();
var i: 0..NUM_MSHRS;
begin
  i := 1;
  while i < completion.count do
    completion.entry[i - 1] := completion.entry[i];
    i := i + 1;
  end;
  undefine completion.entry[completion.count - 1];
  completion.count := completion.count - 1;
end;

-- Grant class c and return the op for T1 (invalid when the filter took it)
-- and a held request for the write register.
procedure issue(c: class_t; var o: op_t; var held: req_id_t);
var r: req_id_t;
    m: mshr_id_t;
    from_replay: boolean;
begin
  clear_op(o);
  if c = COMPLETION then
    m := completion.entry[0];
    take_completion();
    mshr[m].state := M_ISSUED;
    o.valid := true;
    if mshr[m].fill then o.kind := FILL; else o.kind := SNOOP_DONE; end;
    o.mshr := m;
    o.set := set_of(mshr[m].line);
    o.data_read := false;
    o.data_write := true;
    o.tag_write := false;
    o.respond := true;

  elsif c = REQUEST & fence_head() then
    -- the fence is counted at the filter check and takes no pipeline pass
    take_ingress();
    assert holding() | retiring "RenameAck outside COMMIT and the retiring entry";
    assert !fence_counted "second RenameAck";
    fence_counted := true;

  elsif c = REQUEST then
    from_replay := oldest_ready_replay() < REPLAY_DEPTH;
    r := request_head();
    if !from_replay then
      take_ingress();
      request[r].state := R_ACTIVE;
    end;
    if diverted(r, from_replay) then
      -- page filter: hold, or Retry
      replay_remove(r);
      if hold_open(r) then
        held := r;
        request[r].state := R_HELD;
      else
        request[r].state := R_RETRY;
      end;
    else
      assert request[r].line != P_OLD | phase = PH_IDLE "old-name request passed the filter";
      if from_replay then
        replay[replay_slot(r)].issued := true;
      end;
      o := request_op(r, request[r].kind);
    end;

  else
    if !isundefined(engine_op) then
      o.valid := true;
      o.kind := engine_op;
      if engine_op = MOVE_OUT then o.set := 0; else o.set := 1; end;
      o.data_read := false;
      o.data_write := (engine_op = INSTALL);
      o.tag_write := false;
      o.respond := false;
      undefine engine_op;
    else
      assert release_left > 0 "D issues more than its list at RELEASE";
      release_left := release_left - 1;
      r := hold.entry[0];
      take_hold();
      request[r].state := R_ACTIVE;
      o := request_op(r, RELEASED);
    end;
  end;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate
begin
  undefine tag_ram;
  -- both sets full, the page line dirty in set 0 and the install victim dirty in set 1
  tag_ram[0][0].valid := true;  tag_ram[0][0].line := A0;    tag_ram[0][0].dirty := true;  tag_ram[0][0].busy := false;
  tag_ram[0][1].valid := true;  tag_ram[0][1].line := P_OLD; tag_ram[0][1].dirty := true;  tag_ram[0][1].busy := false;
  tag_ram[1][0].valid := true;  tag_ram[1][0].line := A1;    tag_ram[1][0].dirty := true;  tag_ram[1][0].busy := false;
  tag_ram[1][1].valid := true;  tag_ram[1][1].line := B1;    tag_ram[1][1].dirty := false; tag_ram[1][1].busy := false;
  last_row := tag_ram;

  undefine pipe;
  for st: stage_t do
    pipe[st].valid := false;
  end;
  undefine tag_queue;
  undefine data_queue;
  for b: bank_t do
    tag_queue[b].count := 0;
    data_queue[b].count := 0;
  end;

  undefine request;
  for r: req_id_t do
    request[r].state := R_UNSENT;
  end;
  undefine ingress;
  ingress.count := 0;
  undefine replay;
  for i: 0..REPLAY_DEPTH-1 do
    replay[i].valid := false;
  end;
  undefine hold;
  hold.count := 0;
  undefine hold_write;
  hold_write.valid := false;

  undefine mshr;
  for m: mshr_id_t do
    mshr[m].active := false;
  end;
  undefine wbb;
  for b: wbb_id_t do
    wbb[b].active := false;
  end;
  undefine completion;
  completion.count := 0;

  last_grant := MIGRATION;
  phase := PH_IDLE;
  undefine engine_op;
  undefine carried;
  undefine carried_dirty;
  renamed := false;
  fence_counted := false;
  retiring := false;
  releasing := false;
  release_left := 0;
  finished := false;
end;

-- ============================================================================
-- Clock
-- ============================================================================

rule "clock"
  true
==>
var o: op_t;
    held: req_id_t;
    tag_read: array [bank_t] of boolean;
    data_read: array [bank_t] of boolean;
    grant: 0..3;
    c: class_t;
begin
  -- SRAM reads this cycle
  for b: bank_t do
    tag_read[b] := false;
    data_read[b] := false;
  end;
  if pipe[T1].valid then
    alias x: pipe[T1] do
      x.row := tag_row(x.set);
      assert tag_queue[bank_of(x.set)].count < WQ_DEPTH "tag read of a bank with a full write queue";
      tag_read[bank_of(x.set)] := true;
    end;
  end;
  if pipe[D1].valid then
    alias x: pipe[D1] do
      if x.data_read then
        assert !queue_has(data_queue[bank_of(x.set)], x.set) "data read of a row with a queued write";
        assert data_queue[bank_of(x.set)].count < WQ_DEPTH "data read of a bank with a full write queue";
        data_read[bank_of(x.set)] := true;
      end;
      if !isundefined(x.wbb) then
        wbb[x.wbb].captured := true;
      end;
    end;
  end;

  -- write queues drain when their bank is not read
  for b: bank_t do
    if !tag_read[b] & tag_queue[b].count > 0 then
      tag_drain(tag_queue[b]);
    end;
    if !data_read[b] & data_queue[b].count > 0 then
      queue_pop(data_queue[b]);
    end;
  end;

  -- D1: row write queued
  if pipe[D1].valid then
    alias x: pipe[D1] do
      if x.tag_write then
        tag_push(x.set, x.row);

        -- bypass to reads of the set in T1 and T2
        for st: T1..T2 do
          if pipe[st].valid then
            if pipe[st].set = x.set then
              pipe[st].row := x.row;
            end;
          end;
        end;
      end;
      undefine x.row;
      undefine x.tag_write;
    end;
  end;

  -- E: responses, data writes, MSHR retirement, engine steps
  if pipe[E].valid then
    alias x: pipe[E] do
      if x.data_write then
        queue_push(data_queue[bank_of(x.set)], x.set);
      end;
      if x.kind = FILL | x.kind = SNOOP_DONE then
        finish(mshr[x.mshr].req);
        undefine mshr[x.mshr];
        mshr[x.mshr].active := false;
        wake_mshr(x.mshr);
      elsif is_request_op(x.kind) then
        if x.respond then
          finish(x.req);
        end;
      elsif x.kind = MOVE_OUT then
        carried := x.done;
        if x.done then
          phase := PH_INSTALL;
          engine_op := INSTALL;
        else
          phase := PH_COMMIT;
        end;
      else
        if x.done then
          phase := PH_COMMIT;
          carried := false;
          undefine carried_dirty;
        else
          engine_op := INSTALL;
        end;
      end;
    end;
  end;

  -- T3: tag decision
  if pipe[T3].valid then
    alias x: pipe[T3] do
      assert same_row(x.row, last_row[x.set]) "tag decision on a stale row";
      if is_request_op(x.kind) then
        decide_request(x);
      elsif x.kind = FILL | x.kind = SNOOP_DONE then
        decide_completion(x);
      elsif x.kind = MOVE_OUT then
        decide_move_out(x);
      else
        decide_install(x);
      end;
    end;
  end;

  -- A: round robin from the class after the last grant
  grant := 3;
  for i: 1..3 do
    c := (last_grant + i) % 3;
    if grant = 3 & can_issue(c) then
      grant := c;
    end;
  end;
  clear_op(o);
  undefine held;
  if grant != 3 then
    last_grant := grant;
    issue(grant, o, held);
  end;

  -- hold buffer write from the register
  if hold_write.valid then
    assert hold.count < HOLD_DEPTH "hold buffer overflow";
    hold.entry[hold.count] := hold_write.req;
    hold.count := hold.count + 1;
  end;
  undefine hold_write;
  hold_write.valid := false;
  if !isundefined(held) then
    hold_write.valid := true;
    hold_write.req := held;
  end;

  -- advance
  for st: 0..NUM_STAGES-2 do
    pipe[NUM_STAGES - 1 - st] := pipe[NUM_STAGES - 2 - st];
  end;
  pipe[T1] := o;
end;

-- ============================================================================
-- Environment: mesh, memory, snoops, writeback buffer
-- ============================================================================

ruleset r: req_id_t; t: target_t; k: kind_t do

  rule "mesh sends a request"
    request[r].state = R_UNSENT & ingress.count < REQUEST_ROOM
    & (k = RD | k = RU | (WRITEBACKS & k = WB))
    & (t != TO_B1 | B1_REQUESTS)
  ==>
  begin
    request[r].kind := k;
    switch t
    case TO_PAGE:
      if renamed then
        request[r].line := P_NEW;
      else
        request[r].line := P_OLD;
      end;
    case TO_A0: request[r].line := A0;
    case TO_B0: request[r].line := B0;
    case TO_B1: request[r].line := B1;
    end;
    push_ingress(r);
  end;

end;

ruleset r: req_id_t do

  rule "mesh sends a retried request again"
    request[r].state = R_RETRY & ingress.count < REQUEST_ROOM
  ==>
  begin
    if request[r].line = P_OLD & renamed then
      request[r].line := P_NEW;
    end;
    push_ingress(r);
  end;

end;


ruleset m: mshr_id_t do

  rule "memory returns a fill"
    mshr[m].active & mshr[m].state = M_MEMORY
  ==>
  begin
    mshr[m].state := M_READY;
    completion.entry[completion.count] := m;
    completion.count := completion.count + 1;
  end;

  rule "snoop responses complete"
    mshr[m].active & mshr[m].state = M_SNOOP
  ==>
  begin
    mshr[m].state := M_READY;
    completion.entry[completion.count] := m;
    completion.count := completion.count + 1;
  end;

end;

-- back-invalidation and memory write done, no pipeline pass
ruleset b: wbb_id_t do

  rule "writeback buffer entry retires"
    wbb[b].active & wbb[b].captured
  ==>
  begin
    undefine wbb[b];
    wbb[b].active := false;
    wake_wbb(b);
  end;

end;

-- ============================================================================
-- Environment: migration engine
-- ============================================================================

rule "engine: HOLD"
  phase = PH_IDLE
==>
begin
  phase := PH_HOLD;
end;

rule "engine: source drained, MOVE"
  phase = PH_HOLD
  & !exists st: stage_t do pipe[st].valid & is_page(op_line(pipe[st])) end
  & !exists m: mshr_id_t do mshr[m].active & is_page(mshr[m].line) end
  & !exists b: wbb_id_t do wbb[b].active & is_page(wbb[b].line) end
  & !exists i: 0..REPLAY_DEPTH-1 do replay[i].valid & is_page(request[replay[i].req].line) end
==>
begin
  phase := PH_MOVE;
  engine_op := MOVE_OUT;
end;

-- The core renames its requests, answers on SRSP and sends its fence behind
-- every earlier request, and RELEASE follows in the same step. S's list is
-- forwarded under the new name, and D takes the list as it is now. A request
-- granted as held in the last cycle is still in the write register outside
-- the list, so RELEASE waits a cycle for it.
rule "engine: rename and RELEASE"
  phase = PH_COMMIT & ingress.count < INGRESS_DEPTH
  & !hold_write.valid
==>
begin
  renamed := true;
  for r: req_id_t do
    if request[r].state = R_RETRY & request[r].line = P_OLD then
      request[r].line := P_NEW;
    end;
  end;
  push_fence();

  phase := PH_RELEASE;
  undefine carried;
  for r: req_id_t do
    if request[r].state = R_HELD & request[r].line = P_OLD then
      request[r].line := P_NEW;
    end;
  end;
  retiring := true;
  releasing := true;
  release_left := hold.count;
end;

-- an entry ends only with its list empty, because nothing clears a list
rule "engine: release ends"
  releasing & release_left = 0
==>
begin
  assert hold.count = 0 "filter entry ends with held requests";
  releasing := false;
  if !retiring then
    phase := PH_DONE;
  end;
end;

rule "engine: retiring entry ends"
  retiring & fence_counted
==>
begin
  retiring := false;
  if !releasing then
    phase := PH_DONE;
  end;
end;

-- ============================================================================
-- Invariants
-- ============================================================================

-- An op of a set issues only once the one before it has left T1, and only
-- while no data write to the set is in flight.
invariant "set hazard"
  forall i: stage_t do
    forall j: stage_t do
      i < j & pipe[i].valid & pipe[j].valid & pipe[i].set = pipe[j].set
      -> j >= i + 2 & !pipe[j].data_write
    end
  end;

invariant "no line twice in a set"
  forall s: set_t do
    !(last_row[s][0].valid & last_row[s][1].valid & last_row[s][0].line = last_row[s][1].line)
  end;

invariant "one name per line"
  !((exists w: way_t do last_row[0][w].valid & last_row[0][w].line = P_OLD end)
    & ((exists w: way_t do last_row[1][w].valid & last_row[1][w].line = P_NEW end)
       | (!isundefined(carried) & carried)));

invariant "no old-name request behind a counted fence"
  fence_counted
  -> forall r: req_id_t do
       (request[r].state = R_INGRESS | request[r].state = R_ACTIVE)
       -> request[r].line != P_OLD
     end;

-- software may take the old color away once the move has completed
invariant "no old-name request after completion"
  phase = PH_DONE
  -> !retiring
     & (forall i: 0..INGRESS_DEPTH-1 do i < ingress.count -> !ingress.entry[i].fence end)
     & forall r: req_id_t do
         (request[r].state = R_INGRESS | request[r].state = R_ACTIVE | request[r].state = R_HELD)
         -> request[r].line != P_OLD
       end;

invariant "D's list is bounded at RELEASE"
  releasing -> hold.count <= release_left;

-- nothing that reads or ends a list acts while a held grant is outside it
invariant "held grant in the write register only while holding"
  hold_write.valid -> holding();

invariant "busy ways belong to active MSHRs"
  forall s: set_t do
    forall w: way_t do
      last_row[s][w].valid & last_row[s][w].busy
      -> mshr[last_row[s][w].owner].active & mshr[last_row[s][w].owner].way = w
         & set_of(mshr[last_row[s][w].owner].line) = s
    end
  end;

-- ============================================================================
-- End of run
-- ============================================================================

function quiet(): boolean;
begin
  return phase = PH_DONE
         & (forall r: req_id_t do request[r].state = R_DONE end)
         & (forall st: stage_t do !pipe[st].valid end)
         & (forall m: mshr_id_t do !mshr[m].active end)
         & (forall b: wbb_id_t do !wbb[b].active end)
         & (forall b: bank_t do tag_queue[b].count = 0 & data_queue[b].count = 0 end);
end;

-- The end state toggles a flag so that the deadlock check does not take a
-- finished run for a stuck one.
rule "run ends"
  quiet()
==>
begin
  finished := !finished;
end;
