-- ============================================================================
-- msg.m : mesh protocol and page migration message model
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================

const
  NUM_LINES     : 1;      -- lines of the moving page
  NUM_AGES      : 2;      -- data age: 0 is the last value stored, older ages saturate
  QUEUE_DEPTH   : 4;      -- messages per (sender, receiver, channel)
  HOLD_DEPTH    : 1;      -- hold buffer entries per slice
  LLC_EVICTION  : true;   -- slices may evict lines of the page (capacity)
  TLB_REFILL    : true;   -- a core may drop its TLB entry and look it up again
  REFILL_CORE   : 1;      -- the core that does, at the destination's position
  IO_READS      : false;  -- the I/O bridge also reads
  IO_WINDOW     : 1;      -- I/O writes in flight per line (1 = wait for the final response)

  SRC           : 0;      -- slice of the old name
  DST           : 1;      -- slice of the new name
  IO            : 2;      -- agent number of the I/O bridge

-- ============================================================================
-- Types
-- ============================================================================

type
  line_t     : 0..NUM_LINES-1;
  core_t     : 0..1;
  agent_t    : 0..2;
  slice_t    : 0..1;
  value_t    : 0..NUM_AGES-1;
  seq_t      : 0..1;
  slot_t     : 0..IO_WINDOW-1;
  core_set_t : array [core_t] of boolean;

  name_t     : enum { OLD_NAME, NEW_NAME };
  l1_state_t : enum { L1_I, L1_S, L1_E, L1_M };
  grant_t    : enum { GRANT_S, GRANT_E };
  lookup_t   : enum { LOOKUP_IDLE, LOOKUP_SENT, LOOKUP_RENAMED };
  phase_t    : enum { PH_IDLE, PH_HOLD, PH_MOVE, PH_COMMIT, PH_RELEASE, PH_DONE };

  op_t : enum {
    -- REQ
    RD_SHARED, RD_UNIQUE, UPGRADE, WRITE_BACK, EVICT, RENAME_ACK, TT_LOOKUP,
    IO_READ, IO_WRITE,
    -- DN responses
    DATA, ACK, RETRY, TT_RESP,
    -- DN snoops
    SNP_INV, SNP_SHR, SNP_RENAME,
    -- SRSP
    SNP_RESP, RENAME_RSP
  };

  -- fields that an op does not use stay undefined
  msg_t : record
    op     : op_t;
    line   : line_t;
    name   : name_t;
    data   : value_t;
    grant  : grant_t;
    dirty  : boolean;    -- snoop response carries data
    tt     : boolean;    -- Retry answers a TtLookup
    seq    : seq_t;      -- I/O write program order
  end;

  queue_t : record
    count  : 0..QUEUE_DEPTH;
    entry  : array [0..QUEUE_DEPTH-1] of msg_t;
  end;

  held_t : record
    src    : agent_t;
    msg    : msg_t;
  end;

  hold_queue_t : record
    count  : 0..HOLD_DEPTH;
    entry  : array [0..HOLD_DEPTH-1] of held_t;
  end;

  -- core
  l1_line_t : record
    state  : l1_state_t;
    data   : value_t;
    name   : name_t;
  end;

  core_req_t : record
    active : boolean;
    op     : op_t;
    name   : name_t;
    sent   : boolean;    -- false after Retry until sent again
    data   : value_t;    -- writeback buffer
  end;

  core_state_t : record
    l1        : array [line_t] of l1_line_t;
    req       : array [line_t] of core_req_t;
    tlb_valid : boolean;
    tlb_name  : name_t;
    lookup    : lookup_t;
  end;

  -- I/O bridge
  io_req_t : record
    active : boolean;
    op     : op_t;
    sent   : boolean;
    seq    : seq_t;
  end;

  io_state_t : record
    req         : array [line_t] of array [slot_t] of io_req_t;
    next_seq    : array [line_t] of seq_t;
    rename_due  : boolean;
  end;

  -- slice
  dir_t : record
    valid  : boolean;
    dirty  : boolean;
    data   : value_t;
    sharer : array [core_t] of boolean;
    owned  : boolean;
    owner  : core_t;
  end;

  mshr_t : record
    active    : boolean;
    requester : agent_t;
    op        : op_t;
    wait      : array [core_t] of boolean;
    snooped   : boolean;   -- dirty data came back
    data      : value_t;
    seq       : seq_t;
  end;

  wbb_t : record
    active : boolean;
    wait   : array [core_t] of boolean;
    dirty  : boolean;
    data   : value_t;
  end;

  slice_state_t : record
    dir        : array [line_t] of dir_t;
    mshr       : array [line_t] of mshr_t;
    wbb        : array [line_t] of wbb_t;
    filter     : boolean;    -- entry holds requests of the page
    retiring   : boolean;    -- S entry after RELEASE, answers Retry
    releasing  : boolean;    -- D entry issuing its list, answers Retry
    hold       : hold_queue_t;
    rename_rsp : array [core_t] of boolean;   -- SRSP answers, end of COMMIT
    fence      : array [core_t] of boolean;   -- RenameAcks, end of retiring
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  req_ch     : array [agent_t] of array [slice_t] of queue_t;
  dn_ch      : array [slice_t] of array [agent_t] of queue_t;
  srsp_ch    : array [core_t] of array [slice_t] of queue_t;

  core       : array [core_t] of core_state_t;
  io         : io_state_t;
  slice      : array [slice_t] of slice_state_t;
  forward    : hold_queue_t;   -- held requests on their way from S to D
  release_left : 0..2*HOLD_DEPTH;   -- requests in D's list when it took RELEASE
  io_renamed : boolean;         -- I/O bridge acknowledged the rename

  phase      : phase_t;
  move_line  : 0..NUM_LINES;
  tt_name    : name_t;
  tt_moving  : boolean;

  memory     : array [line_t] of value_t;
  land_seq   : array [line_t] of seq_t;     -- next I/O write expected to land
  finished   : boolean;

-- ============================================================================
-- Helpers
-- ============================================================================

function home(n: name_t): slice_t;
begin
  if n = OLD_NAME then return SRC; else return DST; end;
end;

function slice_name(s: slice_t): name_t;
begin
  if s = SRC then return OLD_NAME; else return NEW_NAME; end;
end;

-- slice at the core's own mesh position, which forwards its TtLookup
function position(c: core_t): slice_t;
begin
  if c = 0 then return SRC; else return DST; end;
end;

function older(v: value_t): value_t;
begin
  if v = NUM_AGES - 1 then return v; else return v + 1; end;
end;

procedure push(var q: queue_t; m: msg_t);
begin
  assert q.count < QUEUE_DEPTH "channel overflow";
  q.entry[q.count] := m;
  q.count := q.count + 1;
end;

procedure remove(var q: queue_t; at: 0..QUEUE_DEPTH-1);
var i: 0..QUEUE_DEPTH;
begin
  i := at + 1;
  while i < q.count do
    q.entry[i - 1] := q.entry[i];
    i := i + 1;
  end;
  undefine q.entry[q.count - 1];
  q.count := q.count - 1;
end;

procedure pop(var q: queue_t);
begin
  remove(q, 0);
end;

procedure hold_push(var q: hold_queue_t; src: agent_t; m: msg_t);
begin
  assert q.count < HOLD_DEPTH "hold buffer overflow";
  q.entry[q.count].src := src;
  q.entry[q.count].msg := m;
  q.count := q.count + 1;
end;

procedure hold_pop(var q: hold_queue_t);
var i: 0..HOLD_DEPTH;
begin
  i := 1;
  while i < q.count do
    q.entry[i - 1] := q.entry[i];
    i := i + 1;
  end;
  undefine q.entry[q.count - 1];
  q.count := q.count - 1;
end;

function is_line_request(op: op_t): boolean;
begin
  return op = RD_SHARED | op = RD_UNIQUE | op = UPGRADE | op = WRITE_BACK
       | op = EVICT | op = IO_READ | op = IO_WRITE;
end;

-- a filter entry of the page in any state
function has_entry(s: slice_t): boolean;
begin
  return slice[s].filter | slice[s].retiring | slice[s].releasing;
end;

function line_busy(s: slice_t; l: line_t): boolean;
begin
  return slice[s].mshr[l].active | slice[s].wbb[l].active;
end;

-- messages
procedure send_data(s: slice_t; dst: agent_t; l: line_t; g: grant_t; v: value_t);
var m: msg_t;
begin
  undefine m;
  m.op := DATA;
  m.line := l;
  m.data := v;
  if dst != IO then
    m.grant := g;
  end;
  push(dn_ch[s][dst], m);
end;

procedure send_ack(s: slice_t; dst: agent_t; l: line_t);
var m: msg_t;
begin
  undefine m;
  m.op := ACK;
  m.line := l;
  push(dn_ch[s][dst], m);
end;

-- I/O write responses carry the write's sequence bit
procedure send_io_ack(s: slice_t; l: line_t; seq: seq_t);
var m: msg_t;
begin
  undefine m;
  m.op := ACK;
  m.line := l;
  m.seq := seq;
  push(dn_ch[s][IO], m);
end;

procedure send_retry(s: slice_t; dst: agent_t; req: msg_t);
var m: msg_t;
begin
  undefine m;
  m.op := RETRY;
  m.line := req.line;
  m.tt := false;
  if req.op = IO_WRITE then
    m.seq := req.seq;
  end;
  push(dn_ch[s][dst], m);
end;

procedure send_snoop(s: slice_t; c: core_t; l: line_t; op: op_t);
var m: msg_t;
begin
  undefine m;
  m.op := op;
  m.line := l;
  m.name := slice_name(s);
  push(dn_ch[s][c], m);
end;

procedure send_request(a: agent_t; s: slice_t; op: op_t; l: line_t; n: name_t);
var m: msg_t;
begin
  undefine m;
  m.op := op;
  m.line := l;
  m.name := n;
  push(req_ch[a][s], m);
end;

-- ============================================================================
-- Data ages
-- ============================================================================

-- A store makes every other copy of the line one write older. The protocol
-- never branches on data, so ages stand in for values without loss.

procedure age_msg(var m: msg_t; l: line_t);
begin
  if !isundefined(m.data) then
    if m.line = l then
      m.data := older(m.data);
    end;
  end;
end;

procedure age_queue(var q: queue_t; l: line_t);
begin
  for i: 0..QUEUE_DEPTH-1 do
    age_msg(q.entry[i], l);
  end;
end;

procedure age_hold(var q: hold_queue_t; l: line_t);
begin
  for i: 0..HOLD_DEPTH-1 do
    age_msg(q.entry[i].msg, l);
  end;
end;

procedure age_line(l: line_t);
begin
  memory[l] := older(memory[l]);
  for c: core_t do
    if core[c].l1[l].state != L1_I then
      core[c].l1[l].data := older(core[c].l1[l].data);
    end;
    if core[c].req[l].active & core[c].req[l].op = WRITE_BACK then
      core[c].req[l].data := older(core[c].req[l].data);
    end;
  end;
  for s: slice_t do
    if slice[s].dir[l].valid then
      slice[s].dir[l].data := older(slice[s].dir[l].data);
    end;
    if slice[s].mshr[l].active & slice[s].mshr[l].snooped then
      slice[s].mshr[l].data := older(slice[s].mshr[l].data);
    end;
    if slice[s].wbb[l].active then
      slice[s].wbb[l].data := older(slice[s].wbb[l].data);
    end;
    age_hold(slice[s].hold, l);
  end;
  age_hold(forward, l);
  for a: agent_t do
    for s: slice_t do
      age_queue(req_ch[a][s], l);
      age_queue(dn_ch[s][a], l);
    end;
  end;
  for c: core_t do
    for s: slice_t do
      age_queue(srsp_ch[c][s], l);
    end;
  end;
end;

-- ============================================================================
-- Slice: directory decisions
-- ============================================================================

procedure clear_dir(var d: dir_t);
begin
  undefine d;
  d.valid := false;
end;

procedure clear_mshr(var m: mshr_t);
begin
  undefine m;
  m.active := false;
end;

procedure clear_wbb(var w: wbb_t);
begin
  undefine w;
  w.active := false;
end;

-- the slice that answers a line of the page may do so only in these phases
procedure check_response_phase(s: slice_t);
begin
  if s = SRC then
    assert phase = PH_IDLE | phase = PH_HOLD "old slice answers a held page";
  else
    assert phase = PH_RELEASE | phase = PH_DONE "new slice answers before release";
  end;
end;

procedure grant_unique(s: slice_t; l: line_t; c: core_t);
begin
  alias d: slice[s].dir[l] do
    for k: core_t do
      d.sharer[k] := (k = c);
    end;
    d.owned := true;
    d.owner := c;
    send_data(s, c, l, GRANT_E, d.data);
  end;
end;

procedure land_io_write(s: slice_t; l: line_t; seq: seq_t);
begin
  assert seq = land_seq[l] "I/O writes to one line landed out of order";
  land_seq[l] := 1 - land_seq[l];
  age_line(l);
  alias d: slice[s].dir[l] do
    d.data := 0;
    d.dirty := true;
    for k: core_t do
      d.sharer[k] := false;
    end;
    d.owned := false;
    undefine d.owner;
  end;
end;

procedure start_mshr(s: slice_t; l: line_t; src: agent_t; op: op_t; snoop: op_t;
                     targets: core_set_t; seq: seq_t);
begin
  alias x: slice[s].mshr[l] do
    x.active := true;
    x.requester := src;
    x.op := op;
    x.snooped := false;
    undefine x.data;
    if op = IO_WRITE then
      x.seq := seq;
    else
      undefine x.seq;
    end;
    for k: core_t do
      x.wait[k] := targets[k];
      if targets[k] then
        send_snoop(s, k, l, snoop);
      end;
    end;
  end;
end;

procedure serve(s: slice_t; src: agent_t; m: msg_t);
var l: line_t;
    targets: core_set_t;
    any: boolean;
    others: boolean;
begin
  l := m.line;
  assert home(m.name) = s "request reached the slice of the other name";
  assert !line_busy(s, l) "request served on a busy line";
  check_response_phase(s);

  alias d: slice[s].dir[l] do

    -- writeback and evict
    if m.op = WRITE_BACK | m.op = EVICT then
      if d.valid then
        if d.owned & d.owner = src then
          if m.op = WRITE_BACK then
            d.data := m.data;
            d.dirty := true;
          end;
          d.owned := false;
          undefine d.owner;
          d.sharer[src] := false;
        end;
      end;
      send_ack(s, src, l);
      return;
    end;

    -- miss fills from memory
    if !d.valid then
      d.valid := true;
      d.dirty := false;
      d.data := memory[l];
      for k: core_t do
        d.sharer[k] := false;
      end;
      d.owned := false;
      undefine d.owner;
    end;

    switch m.op

    case RD_SHARED:
      if d.owned then
        assert d.owner != src "RdShared from the owner";
        for k: core_t do
          targets[k] := (k = d.owner);
        end;
        start_mshr(s, l, src, RD_SHARED, SNP_SHR, targets, 0);
      else
        others := exists k: core_t do k != src & d.sharer[k] end;
        d.sharer[src] := true;
        if others then
          send_data(s, src, l, GRANT_S, d.data);
        else
          d.owned := true;
          d.owner := src;
          send_data(s, src, l, GRANT_E, d.data);
        end;
      end;

    case RD_UNIQUE, UPGRADE:
      assert !(d.owned & d.owner = src) "RdUnique or Upgrade from the owner";
      any := false;
      for k: core_t do
        targets[k] := (k != src & d.sharer[k]);
        any := any | targets[k];
      end;
      if m.op = UPGRADE & d.sharer[src] then
        assert !d.owned "owner beside a sharer";
        if any then
          start_mshr(s, l, src, UPGRADE, SNP_INV, targets, 0);
        else
          d.owned := true;
          d.owner := src;
          send_ack(s, src, l);
        end;
      else
        -- lost Upgrade is served as RdUnique
        if any then
          start_mshr(s, l, src, RD_UNIQUE, SNP_INV, targets, 0);
        else
          grant_unique(s, l, src);
        end;
      end;

    case IO_READ:
      if d.owned then
        for k: core_t do
          targets[k] := (k = d.owner);
        end;
        start_mshr(s, l, src, IO_READ, SNP_SHR, targets, 0);
      else
        assert d.data = 0 "I/O read returned a stale value";
        send_data(s, IO, l, GRANT_S, d.data);
      end;

    case IO_WRITE:
      any := false;
      for k: core_t do
        targets[k] := d.sharer[k];
        any := any | targets[k];
      end;
      if any then
        start_mshr(s, l, src, IO_WRITE, SNP_INV, targets, m.seq);
      else
        land_io_write(s, l, m.seq);
        send_io_ack(s, l, m.seq);
      end;

    else
      error "unexpected request op";
    end;
  end;
end;

procedure complete_mshr(s: slice_t; l: line_t);
var src: agent_t;
begin
  check_response_phase(s);
  alias x: slice[s].mshr[l] do
  alias d: slice[s].dir[l] do
    src := x.requester;
    if x.snooped then
      d.data := x.data;
      d.dirty := true;
    end;

    switch x.op
    case RD_SHARED:
      -- the owner keeps an S copy
      d.owned := false;
      undefine d.owner;
      d.sharer[src] := true;
      send_data(s, src, l, GRANT_S, d.data);
    case RD_UNIQUE:
      grant_unique(s, l, src);
    case UPGRADE:
      for k: core_t do
        d.sharer[k] := (k = src);
      end;
      d.owned := true;
      d.owner := src;
      send_ack(s, src, l);
    case IO_READ:
      d.owned := false;
      undefine d.owner;
      assert d.data = 0 "I/O read returned a stale value";
      send_data(s, IO, l, GRANT_S, d.data);
    case IO_WRITE:
      land_io_write(s, l, x.seq);
      send_io_ack(s, l, x.seq);
    else
      error "unexpected MSHR op";
    end;

    clear_mshr(x);
  end;
  end;
end;

procedure complete_wbb(s: slice_t; l: line_t);
begin
  alias w: slice[s].wbb[l] do
    if w.dirty then
      memory[l] := w.data;
    end;
    clear_wbb(w);
  end;
end;

-- A request for the page met a filter entry. I/O requests are never held,
-- and an entry that is retiring or releasing holds nothing new.
procedure filter_request(s: slice_t; src: agent_t; m: msg_t);
begin
  if slice[s].filter & src != IO & slice[s].hold.count < HOLD_DEPTH then
    hold_push(slice[s].hold, src, m);
  else
    send_retry(s, src, m);
  end;
end;

-- an entry ends only with its list empty, because nothing clears a list
procedure end_entry(s: slice_t);
begin
  assert slice[s].hold.count = 0 "filter entry ends with held requests";
  slice[s].filter := false;
  slice[s].retiring := false;
  slice[s].releasing := false;
end;

-- ============================================================================
-- Core: rename
-- ============================================================================

procedure rename_core(c: core_t);
begin
  alias k: core[c] do
    for l: line_t do
      if k.l1[l].state != L1_I then
        assert k.l1[l].name = OLD_NAME "L1 line renamed twice";
        k.l1[l].name := NEW_NAME;
      end;
      if k.req[l].active then
        k.req[l].name := NEW_NAME;
      end;
    end;
    if k.tlb_valid then
      k.tlb_name := NEW_NAME;
    end;
    if k.lookup = LOOKUP_SENT then
      k.lookup := LOOKUP_RENAMED;
    end;
  end;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate
begin
  undefine req_ch;
  undefine dn_ch;
  undefine srsp_ch;
  for a: agent_t do
    for s: slice_t do
      req_ch[a][s].count := 0;
      dn_ch[s][a].count := 0;
    end;
  end;
  for c: core_t do
    for s: slice_t do
      srsp_ch[c][s].count := 0;
    end;
  end;

  undefine core;
  for c: core_t do
    for l: line_t do
      core[c].l1[l].state := L1_I;
      core[c].req[l].active := false;
    end;
    core[c].tlb_valid := true;
    core[c].tlb_name := OLD_NAME;
    core[c].lookup := LOOKUP_IDLE;
  end;

  undefine io;
  for l: line_t do
    for t: slot_t do
      io.req[l][t].active := false;
    end;
    io.next_seq[l] := 0;
  end;
  io.rename_due := false;

  undefine slice;
  for s: slice_t do
    for l: line_t do
      slice[s].dir[l].valid := false;
      slice[s].mshr[l].active := false;
      slice[s].wbb[l].active := false;
    end;
    slice[s].filter := false;
    slice[s].retiring := false;
    slice[s].releasing := false;
    slice[s].hold.count := 0;
    for c: core_t do
      slice[s].rename_rsp[c] := false;
      slice[s].fence[c] := false;
    end;
  end;
  undefine forward;
  forward.count := 0;
  release_left := 0;
  io_renamed := false;

  phase := PH_IDLE;
  undefine move_line;
  tt_name := OLD_NAME;
  tt_moving := false;

  for l: line_t do
    memory[l] := 0;
    land_seq[l] := 0;
  end;
  finished := false;
end;

-- ============================================================================
-- Core rules
-- ============================================================================

ruleset c: core_t; l: line_t do

  rule "core store"
    core[c].tlb_valid
    & (core[c].l1[l].state = L1_E | core[c].l1[l].state = L1_M)
  ==>
  begin
    assert core[c].tlb_name = core[c].l1[l].name "TLB and L1 disagree on the name";
    age_line(l);
    core[c].l1[l].data := 0;
    core[c].l1[l].state := L1_M;
  end;

  rule "core read miss"
    phase != PH_DONE & core[c].tlb_valid & core[c].l1[l].state = L1_I & !core[c].req[l].active
  ==>
  begin
    alias r: core[c].req[l] do
      r.active := true;
      r.op := RD_SHARED;
      r.name := core[c].tlb_name;
      r.sent := true;
      send_request(c, home(r.name), RD_SHARED, l, r.name);
    end;
  end;

  rule "core write miss or upgrade"
    phase != PH_DONE & core[c].tlb_valid
    & (core[c].l1[l].state = L1_I | core[c].l1[l].state = L1_S)
    & !core[c].req[l].active
  ==>
  begin
    alias r: core[c].req[l] do
      r.active := true;
      if core[c].l1[l].state = L1_S then
        assert core[c].tlb_name = core[c].l1[l].name "TLB and L1 disagree on the name";
        r.op := UPGRADE;
      else
        r.op := RD_UNIQUE;
      end;
      r.name := core[c].tlb_name;
      r.sent := true;
      send_request(c, home(r.name), r.op, l, r.name);
    end;
  end;

  rule "core evicts"
    core[c].l1[l].state != L1_I & !core[c].req[l].active
    & (phase != PH_DONE | core[c].l1[l].state = L1_S)
  ==>
  var m: msg_t;
  begin
    alias x: core[c].l1[l] do
    alias r: core[c].req[l] do
      if x.state = L1_E | x.state = L1_M then
        r.active := true;
        r.name := x.name;
        r.sent := true;
        if x.state = L1_M then
          r.op := WRITE_BACK;
          r.data := x.data;
        else
          r.op := EVICT;
        end;
        undefine m;
        m.op := r.op;
        m.line := l;
        m.name := r.name;
        if r.op = WRITE_BACK then
          m.data := r.data;
        end;
        push(req_ch[c][home(r.name)], m);
      end;
      undefine x;
      x.state := L1_I;
    end;
    end;
  end;

  rule "core sends a retried request again"
    core[c].req[l].active & !core[c].req[l].sent
  ==>
  var m: msg_t;
  begin
    alias r: core[c].req[l] do
      r.sent := true;
      undefine m;
      m.op := r.op;
      m.line := l;
      m.name := r.name;
      if r.op = WRITE_BACK then
        m.data := r.data;
      end;
      push(req_ch[c][home(r.name)], m);
    end;
  end;

end;

ruleset c: core_t do

  rule "core drops its TLB entry"
    TLB_REFILL & c = REFILL_CORE & phase != PH_DONE & core[c].tlb_valid & core[c].lookup = LOOKUP_IDLE
  ==>
  begin
    core[c].tlb_valid := false;
    undefine core[c].tlb_name;
  end;

  rule "core sends TtLookup"
    !core[c].tlb_valid & core[c].lookup = LOOKUP_IDLE
  ==>
  var m: msg_t;
  begin
    core[c].lookup := LOOKUP_SENT;
    undefine m;
    m.op := TT_LOOKUP;
    push(req_ch[c][position(c)], m);
  end;

end;

-- DN: responses and snoops of one slice in order
ruleset c: core_t; s: slice_t do

  rule "core takes DN"
    dn_ch[s][c].count > 0
  ==>
  var m: msg_t;
      rsp: msg_t;
      l: line_t;
      found: boolean;
  begin
    m := dn_ch[s][c].entry[0];
    pop(dn_ch[s][c]);

    if m.op = TT_RESP then
      assert core[c].lookup != LOOKUP_IDLE "TtResp without a lookup";
      core[c].tlb_valid := true;
      if core[c].lookup = LOOKUP_RENAMED then
        core[c].tlb_name := NEW_NAME;
      else
        core[c].tlb_name := m.name;
      end;
      core[c].lookup := LOOKUP_IDLE;

    elsif m.op = RETRY & m.tt then
      assert core[c].lookup != LOOKUP_IDLE "TtLookup Retry without a lookup";
      core[c].lookup := LOOKUP_IDLE;

    elsif m.op = SNP_RENAME then
      -- rename answer on SRSP, then the fence on REQ behind earlier requests
      assert s = SRC & phase = PH_COMMIT "SnpRename outside COMMIT";
      rename_core(c);
      undefine rsp;
      rsp.op := RENAME_RSP;
      push(srsp_ch[c][SRC], rsp);
      undefine rsp;
      rsp.op := RENAME_ACK;
      push(req_ch[c][SRC], rsp);

    else
      l := m.line;
      alias x: core[c].l1[l] do
      alias r: core[c].req[l] do

        switch m.op

        case DATA:
          assert r.active & r.sent "Data without a request";
          assert r.op = RD_SHARED | r.op = RD_UNIQUE | r.op = UPGRADE "Data for a writeback";
          assert x.state = L1_I "Data for a line the core still holds";
          assert r.op = RD_SHARED | m.grant = GRANT_E "RdUnique granted S";
          x.data := m.data;
          x.name := r.name;
          if m.grant = GRANT_E then
            x.state := L1_E;
          else
            x.state := L1_S;
          end;
          undefine r;
          r.active := false;

        case ACK:
          assert r.active & r.sent "Ack without a request";
          assert r.op = UPGRADE | r.op = WRITE_BACK | r.op = EVICT "Ack for a read";
          if r.op = UPGRADE then
            assert x.state = L1_S "Upgrade acknowledged after the copy was lost";
            x.state := L1_E;
          end;
          undefine r;
          r.active := false;

        case RETRY:
          assert r.active & r.sent "Retry without a request";
          r.sent := false;

        case SNP_INV, SNP_SHR:
          undefine rsp;
          rsp.op := SNP_RESP;
          rsp.line := l;
          rsp.name := m.name;
          rsp.dirty := false;
          found := false;
          if x.state != L1_I then
            assert x.name = m.name "snoop under a name the core does not hold";
            found := true;
            if x.state = L1_M then
              rsp.dirty := true;
              rsp.data := x.data;
            end;
            if m.op = SNP_INV then
              undefine x;
              x.state := L1_I;
            else
              assert x.state != L1_S "SnpShr to a core in S";
              x.state := L1_S;
            end;
          elsif r.active & r.op = WRITE_BACK then
            -- writeback buffer answers with its data and keeps it
            assert r.name = m.name "snoop under a name the core does not hold";
            found := true;
            rsp.dirty := true;
            rsp.data := r.data;
          elsif r.active & r.op = EVICT then
            found := true;
          end;
          if m.op = SNP_SHR then
            assert found "SnpShr to a core that holds nothing";
          end;
          push(srsp_ch[c][s], rsp);

        else
          error "unexpected DN message at a core";
        end;
      end;
      end;
    end;
  end;

end;

-- ============================================================================
-- I/O bridge rules
-- ============================================================================

ruleset l: line_t; t: slot_t; o: op_t do

  rule "I/O bridge sends a request"
    (o = IO_WRITE | (IO_READS & o = IO_READ)) & phase != PH_DONE
    & !io.req[l][t].active & !tt_moving
    & (forall u: slot_t do !io.req[l][u].active end | o = IO_WRITE)
    & forall u: slot_t do !io.req[l][u].active | io.req[l][u].op = IO_WRITE end
  ==>
  var m: msg_t;
  begin
    alias r: io.req[l][t] do
      r.active := true;
      r.op := o;
      r.sent := true;
      undefine m;
      m.op := o;
      m.line := l;
      m.name := tt_name;
      if o = IO_WRITE then
        r.seq := io.next_seq[l];
        m.seq := r.seq;
        io.next_seq[l] := 1 - io.next_seq[l];
      else
        undefine r.seq;
      end;
      push(req_ch[IO][home(tt_name)], m);
    end;
  end;

end;

ruleset l: line_t; t: slot_t do

  -- a retried request is looked up again, and waits while the page is moving
  rule "I/O bridge sends a retried request again"
    io.req[l][t].active & !io.req[l][t].sent & !tt_moving
  ==>
  var m: msg_t;
  begin
    alias r: io.req[l][t] do
      r.sent := true;
      undefine m;
      m.op := r.op;
      m.line := l;
      m.name := tt_name;
      if r.op = IO_WRITE then
        m.seq := r.seq;
      end;
      push(req_ch[IO][home(tt_name)], m);
    end;
  end;

end;

-- the rename notice is answered once no request sent to S lacks its response
rule "I/O bridge acknowledges the rename"
  io.rename_due
  & forall l: line_t do forall t: slot_t do !(io.req[l][t].active & io.req[l][t].sent) end end
==>
begin
  io.rename_due := false;
  io_renamed := true;
end;

-- responses are matched by kind, and by sequence bit for writes
ruleset s: slice_t do

  rule "I/O bridge takes a response"
    dn_ch[s][IO].count > 0
  ==>
  var m: msg_t;
      found: boolean;
  begin
    m := dn_ch[s][IO].entry[0];
    pop(dn_ch[s][IO]);
    found := false;
    for t: slot_t do
      alias r: io.req[m.line][t] do
        if !found & r.active & r.sent then
          if r.op = IO_READ then
            if m.op = DATA | m.op = RETRY then
              assert isundefined(m.seq) "read response with a write sequence";
              found := true;
            end;
          elsif (m.op = ACK | m.op = RETRY) & !isundefined(m.seq) then
            found := (m.seq = r.seq);
          end;
          if found then
            if m.op = RETRY then
              r.sent := false;
            else
              undefine r;
              r.active := false;
            end;
          end;
        end;
      end;
    end;
    assert found "I/O response without a request";

    -- The sequence bits restart at 0 on an idle line, so states that differ
    -- only in their parity are not searched twice.
    if forall t: slot_t do !io.req[m.line][t].active end then
      assert io.next_seq[m.line] = land_seq[m.line] "I/O write acknowledged before it landed";
      io.next_seq[m.line] := 0;
      land_seq[m.line] := 0;
    end;
  end;

end;

-- ============================================================================
-- Slice rules
-- ============================================================================

-- The channel head stands for the request-class filter check, which sees REQ
-- messages in arrival order.
function at_filter_check(i: 0..QUEUE_DEPTH-1): boolean;
begin
  return i = 0;
end;

-- a fence takes no pipeline pass and is counted apart from the rename answer
ruleset c: core_t; i: 0..QUEUE_DEPTH-1 do

  rule "S counts a fence"
    i < req_ch[c][SRC].count & req_ch[c][SRC].entry[i].op = RENAME_ACK
    & at_filter_check(i)
  ==>
  begin
    remove(req_ch[c][SRC], i);
    assert phase = PH_COMMIT | (phase = PH_RELEASE & slice[SRC].retiring)
           "RenameAck outside COMMIT and the retiring entry";
    assert !slice[SRC].fence[c] "second RenameAck";
    slice[SRC].fence[c] := true;
  end;

end;

ruleset a: agent_t; s: slice_t do

  rule "slice takes REQ"
    req_ch[a][s].count > 0
    & req_ch[a][s].entry[0].op != RENAME_ACK
    & (!is_line_request(req_ch[a][s].entry[0].op)
       | has_entry(s)
       | !line_busy(s, req_ch[a][s].entry[0].line))
  ==>
  var m: msg_t;
      rsp: msg_t;
  begin
    m := req_ch[a][s].entry[0];
    pop(req_ch[a][s]);

    switch m.op

    case TT_LOOKUP:
      assert a != IO & position(a) = s "TtLookup at a far slice";
      undefine rsp;
      if tt_moving then
        rsp.op := RETRY;
        rsp.tt := true;
      else
        rsp.op := TT_RESP;
        rsp.name := tt_name;
      end;
      push(dn_ch[s][a], rsp);

    else
      assert is_line_request(m.op) "unexpected REQ op";
      assert home(m.name) = s "request reached the slice of the other name";
      if m.name = OLD_NAME then
        assert phase = PH_IDLE | has_entry(SRC) "old name after the retiring entry ended";
        assert a != IO | !io_renamed "I/O request to S after its rename answer";
      else
        assert phase = PH_COMMIT | phase = PH_RELEASE | phase = PH_DONE
               "new name used before commit";
      end;
      if has_entry(s) then
        filter_request(s, a, m);
      else
        serve(s, a, m);
      end;
    end;
  end;

end;

ruleset c: core_t; s: slice_t do

  rule "slice takes SRSP"
    srsp_ch[c][s].count > 0
  ==>
  var m: msg_t;
      l: line_t;
  begin
    m := srsp_ch[c][s].entry[0];
    pop(srsp_ch[c][s]);

    if m.op = RENAME_RSP then
      assert s = SRC & phase = PH_COMMIT "rename answer outside COMMIT";
      assert !slice[s].rename_rsp[c] "second rename answer";
      slice[s].rename_rsp[c] := true;
      return;
    end;

    l := m.line;
    assert m.name = slice_name(s) "snoop response under the other name";

    if slice[s].mshr[l].active & slice[s].mshr[l].wait[c] then
      alias x: slice[s].mshr[l] do
        x.wait[c] := false;
        if m.dirty then
          x.snooped := true;
          x.data := m.data;
        end;
        if forall k: core_t do !x.wait[k] end then
          complete_mshr(s, l);
        end;
      end;

    elsif slice[s].wbb[l].active & slice[s].wbb[l].wait[c] then
      alias w: slice[s].wbb[l] do
        w.wait[c] := false;
        if m.dirty then
          w.dirty := true;
          w.data := m.data;
        end;
        if forall k: core_t do !w.wait[k] end then
          complete_wbb(s, l);
        end;
      end;

    else
      error "unexpected snoop response";
    end;
  end;

end;

-- capacity eviction with back-invalidation through the writeback buffer
ruleset s: slice_t; l: line_t do

  rule "slice evicts a line"
    LLC_EVICTION & s = SRC
    & slice[s].dir[l].valid & !line_busy(s, l) & !has_entry(s)
  ==>
  var any: boolean;
  begin
    alias d: slice[s].dir[l] do
    alias w: slice[s].wbb[l] do
      any := exists k: core_t do d.sharer[k] end;
      if any then
        w.active := true;
        w.dirty := d.dirty;
        w.data := d.data;
        for k: core_t do
          w.wait[k] := d.sharer[k];
          if d.sharer[k] then
            send_snoop(s, k, l, SNP_INV);
          end;
        end;
      elsif d.dirty then
        memory[l] := d.data;
      end;
      clear_dir(d);
    end;
    end;
  end;

end;

-- ============================================================================
-- Migration engine and translation table
-- ============================================================================

rule "engine: HOLD"
  phase = PH_IDLE
==>
begin
  phase := PH_HOLD;
  tt_moving := true;
  slice[SRC].filter := true;
  slice[DST].filter := true;
end;

rule "engine: S drained, MOVE"
  phase = PH_HOLD
  & forall l: line_t do !line_busy(SRC, l) end
==>
begin
  phase := PH_MOVE;
  move_line := 0;
end;

rule "engine: move a line"
  phase = PH_MOVE & move_line < NUM_LINES
==>
begin
  alias source: slice[SRC].dir[move_line] do
  alias target: slice[DST].dir[move_line] do
    assert !target.valid & !line_busy(DST, move_line) "destination already holds the line";
    assert !slice[SRC].mshr[move_line].active "source line in a transaction during MOVE";
    target := source;
    clear_dir(source);
  end;
  end;
  move_line := move_line + 1;
end;

rule "engine: COMMIT"
  phase = PH_MOVE & move_line = NUM_LINES
==>
var m: msg_t;
begin
  phase := PH_COMMIT;
  undefine move_line;
  tt_name := NEW_NAME;
  for c: core_t do
    undefine m;
    m.op := SNP_RENAME;
    push(dn_ch[SRC][c], m);
  end;
  io.rename_due := true;
end;

rule "engine: RELEASE"
  phase = PH_COMMIT
  & forall c: core_t do slice[SRC].rename_rsp[c] end
  & io_renamed
==>
begin
  phase := PH_RELEASE;

  -- S forwards its list and its entry retires
  forward := slice[SRC].hold;
  for i: 0..HOLD_DEPTH-1 do
    if i < forward.count then
      forward.entry[i].msg.name := NEW_NAME;
    end;
  end;
  undefine slice[SRC].hold;
  slice[SRC].hold.count := 0;
  slice[SRC].filter := false;
  slice[SRC].retiring := true;
  for c: core_t do
    slice[SRC].rename_rsp[c] := false;
  end;

  -- D issues exactly the requests in its list now, S's first
  slice[DST].filter := false;
  slice[DST].releasing := true;
  release_left := forward.count + slice[DST].hold.count;
end;

rule "D issues a forwarded request"
  phase = PH_RELEASE & forward.count > 0
  & !line_busy(DST, forward.entry[0].msg.line)
==>
var h: held_t;
begin
  assert release_left > 0 "D issues more than its list at RELEASE";
  release_left := release_left - 1;
  h := forward.entry[0];
  hold_pop(forward);
  serve(DST, h.src, h.msg);
end;

rule "D issues its own held request"
  phase = PH_RELEASE & forward.count = 0 & slice[DST].hold.count > 0
  & !line_busy(DST, slice[DST].hold.entry[0].msg.line)
==>
var h: held_t;
begin
  assert release_left > 0 "D issues more than its list at RELEASE";
  release_left := release_left - 1;
  h := slice[DST].hold.entry[0];
  hold_pop(slice[DST].hold);
  serve(DST, h.src, h.msg);
end;

-- the page is no longer moving once D has issued its list
rule "engine: release ends in D"
  phase = PH_RELEASE & slice[DST].releasing & forward.count = 0 & release_left = 0
==>
begin
  end_entry(DST);
  tt_moving := false;
  if !slice[SRC].retiring then
    phase := PH_DONE;
  end;
end;

-- the move completes only when the retiring entry ends
rule "engine: retiring entry ends"
  phase = PH_RELEASE & slice[SRC].retiring
  & forall c: core_t do slice[SRC].fence[c] end
==>
begin
  end_entry(SRC);
  for c: core_t do
    slice[SRC].fence[c] := false;
  end;
  if !slice[DST].releasing then
    phase := PH_DONE;
  end;
end;

-- ============================================================================
-- Invariants
-- ============================================================================

invariant "single writer"
  forall l: line_t do
    forall c: core_t do
      (core[c].l1[l].state = L1_E | core[c].l1[l].state = L1_M)
      -> forall k: core_t do k = c | core[k].l1[l].state = L1_I end
    end
  end;

invariant "every load returns the last stored value"
  forall l: line_t do
    forall c: core_t do
      core[c].l1[l].state != L1_I -> core[c].l1[l].data = 0
    end
  end;

-- sharers cover the L1 copies and the owner is exact
invariant "directory covers the L1s"
  forall l: line_t do
    forall c: core_t do
      core[c].l1[l].state != L1_I
      -> exists s: slice_t do
           (slice[s].dir[l].valid & slice[s].dir[l].sharer[c]
            & ((core[c].l1[l].state != L1_E & core[c].l1[l].state != L1_M)
               | (slice[s].dir[l].owned & slice[s].dir[l].owner = c)))
           | (slice[s].wbb[l].active & slice[s].wbb[l].wait[c])
         end
    end
  end;

invariant "one name per line in the LLC"
  forall l: line_t do
    !((slice[SRC].dir[l].valid | slice[SRC].wbb[l].active)
      & (slice[DST].dir[l].valid | slice[DST].wbb[l].active))
  end;

invariant "no new name before COMMIT"
  (phase = PH_IDLE | phase = PH_HOLD | phase = PH_MOVE)
  -> forall c: core_t do
       (core[c].tlb_valid -> core[c].tlb_name = OLD_NAME)
       & forall l: line_t do
           (core[c].l1[l].state != L1_I -> core[c].l1[l].name = OLD_NAME)
           & (core[c].req[l].active -> core[c].req[l].name = OLD_NAME)
         end
     end;

-- Old-name requests of the cores may still be on REQ to S while its entry
-- retires, and none after that.
invariant "no old name after RELEASE"
  (phase = PH_RELEASE | phase = PH_DONE)
  -> (forall c: core_t do
        (core[c].tlb_valid -> core[c].tlb_name = NEW_NAME)
        & forall l: line_t do
            (core[c].l1[l].state != L1_I -> core[c].l1[l].name = NEW_NAME)
            & (core[c].req[l].active -> core[c].req[l].name = NEW_NAME)
          end
      end)
     & (forall i: 0..QUEUE_DEPTH-1 do
          i < req_ch[IO][SRC].count -> !is_line_request(req_ch[IO][SRC].entry[i].op)
        end)
     & (!slice[SRC].retiring
        -> forall a: agent_t do
             forall i: 0..QUEUE_DEPTH-1 do
               i < req_ch[a][SRC].count -> req_ch[a][SRC].entry[i].op = TT_LOOKUP
             end
           end)
     & (forall c: core_t do srsp_ch[c][SRC].count = 0 end)
     & slice[SRC].hold.count = 0
     & (forall l: line_t do
          !slice[SRC].dir[l].valid & !line_busy(SRC, l)
        end);

-- software may take the old color away once the move has completed
invariant "no old-name request after completion"
  phase = PH_DONE
  -> !has_entry(SRC)
     & forall a: agent_t do
         forall i: 0..QUEUE_DEPTH-1 do
           i < req_ch[a][SRC].count -> req_ch[a][SRC].entry[i].op = TT_LOOKUP
         end
       end;

-- the fences of a core are never counted before its old-name requests
invariant "no old-name request behind a counted fence"
  forall c: core_t do
    slice[SRC].fence[c]
    -> forall i: 0..QUEUE_DEPTH-1 do
         i < req_ch[c][SRC].count
         -> (req_ch[c][SRC].entry[i].op = TT_LOOKUP | req_ch[c][SRC].entry[i].op = RENAME_ACK)
       end
  end;

-- D takes no request into its list after RELEASE
invariant "D's list is bounded at RELEASE"
  slice[DST].releasing -> forward.count + slice[DST].hold.count <= release_left;

-- ============================================================================
-- End of run
-- ============================================================================

-- every request answered and the move ended
function quiet(): boolean;
begin
  return phase = PH_DONE
         & !io.rename_due
         & (forall a: agent_t do
              forall s: slice_t do
                req_ch[a][s].count = 0 & dn_ch[s][a].count = 0
              end
            end)
         & (forall c: core_t do
              core[c].lookup = LOOKUP_IDLE
              & (forall s: slice_t do srsp_ch[c][s].count = 0 end)
              & (forall l: line_t do !core[c].req[l].active end)
            end)
         & (forall l: line_t do
              (forall t: slot_t do !io.req[l][t].active end)
              & (forall s: slice_t do !line_busy(s, l) end)
            end);
end;

-- The end state toggles a flag so that the deadlock check does not take a
-- finished run for a stuck one.
rule "run ends"
  quiet()
==>
begin
  finished := !finished;
end;
