// ============================================================================
// tsp_mesh.svh : 4x4 mesh between core agents and slice ports
// ============================================================================

typedef struct {
  tsp_req_msg_t msg;
  longint       at;
} tsp_req_flight_t;

typedef struct {
  tsp_srsp_msg_t msg;
  longint        at;
} tsp_srsp_flight_t;

typedef struct {
  tsp_dn_msg_t msg;
  longint      at;
} tsp_dn_flight_t;

class tsp_mesh;
  virtual tsp_tb_if  vif;
  tsp_l1_agent       cores[NUM_CORES];

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  int unsigned hop_latency = 1;
  int unsigned jitter;
  int unsigned req_bp_pct;
  int unsigned dn_bp_pct;
  int unsigned dn_bp_slice_mask = '1;
  // DN stalls in bursts: in a cycle without one, a stall of dn_stall_min to
  // dn_stall_max cycles starts with a chance of dn_stall_permille per mille
  int unsigned dn_stall_permille;
  int unsigned dn_stall_min = 8;
  int unsigned dn_stall_max = 60;
  // a held path delivers nothing until released, keeping its order
  bit          dn_hold[NUM_CORES][NUM_SLICES];
  bit          req_hold[NUM_SLICES][NUM_CORES];
  bit          srsp_hold[NUM_SLICES][NUM_CORES];
  // a held DN port keeps its ready low
  bit          dn_port_hold[NUM_SLICES];

  // --------------------------------------------------------------------------
  // In flight, in order per (core, slice, channel)
  // --------------------------------------------------------------------------
  tsp_req_flight_t  req_q[NUM_SLICES][NUM_CORES][$];
  tsp_srsp_flight_t srsp_q[NUM_SLICES][NUM_CORES][$];
  tsp_dn_flight_t   dn_q[NUM_CORES][NUM_SLICES][$];
  longint           last_req_at[NUM_SLICES][NUM_CORES];
  longint           last_srsp_at[NUM_SLICES][NUM_CORES];
  longint           last_dn_at[NUM_CORES][NUM_SLICES];

  // port state
  bit               req_valid[NUM_SLICES];
  int unsigned      req_core[NUM_SLICES];
  int unsigned      req_rr[NUM_SLICES];
  bit               srsp_valid[NUM_SLICES];
  int unsigned      srsp_core[NUM_SLICES];
  int unsigned      srsp_rr[NUM_SLICES];
  bit               dn_ready[NUM_SLICES];

  // sampled at the clock edge
  bit               req_fire[NUM_SLICES];
  bit               srsp_fire[NUM_SLICES];
  bit               dn_fire[NUM_SLICES];
  bit               dn_valid_s[NUM_SLICES];
  bit               srsp_ready_s[NUM_SLICES];
  bit               req_ready_s[NUM_SLICES];
  tsp_dn_msg_t      dn_msg[NUM_SLICES];

  // first cycle each DN message was offered, for latency
  bit               dn_waiting[NUM_SLICES];
  longint           dn_first[NUM_SLICES];
  int unsigned      dn_stall_left[NUM_SLICES];

  // statistics
  longint unsigned  req_accepted[NUM_SLICES];
  longint unsigned  req_offered[NUM_SLICES];
  longint unsigned  dn_stalls[NUM_SLICES];
  longint unsigned  dn_waits[NUM_SLICES];

  function new(virtual tsp_tb_if vif);
    this.vif = vif;
  endfunction

  function void reset();
    foreach (req_q[s, c]) begin
      req_q[s][c].delete();
      srsp_q[s][c].delete();
      dn_q[c][s].delete();
      last_req_at[s][c] = 0;
      last_srsp_at[s][c] = 0;
      last_dn_at[c][s] = 0;
      dn_hold[c][s] = 1'b0;
      req_hold[s][c] = 1'b0;
      srsp_hold[s][c] = 1'b0;
    end
    foreach (req_valid[s]) begin
      req_valid[s] = 1'b0;
      srsp_valid[s] = 1'b0;
      dn_waiting[s] = 1'b0;
      dn_stall_left[s] = 0;
      dn_port_hold[s] = 1'b0;
      req_fire[s] = 1'b0;
      srsp_fire[s] = 1'b0;
      dn_fire[s] = 1'b0;
    end
  endfunction

  function int unsigned latency(int unsigned core, int unsigned slice);
    return mesh_hops(core, slice) * hop_latency + 1 + (jitter != 0 ? $urandom_range(jitter) : 0);
  endfunction

  function bit idle();
    foreach (req_q[s, c]) if (req_q[s][c].size() != 0 || srsp_q[s][c].size() != 0 || dn_q[c][s].size() != 0) return 1'b0;
    foreach (req_valid[s]) if (req_valid[s] || srsp_valid[s]) return 1'b0;
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Clock edge
  // --------------------------------------------------------------------------
  function void sample();
    for (int s = 0; s < NUM_SLICES; s++) begin
      // a DN message not taken stays offered, unchanged, until it is taken
      if (vif.rst_n !== 1'b1) dn_waiting[s] = 1'b0;
      else if (dn_waiting[s]) begin
        tsp_dn_msg_t now;
        now = vif.mesh_dn[s];
        dn_waits[s]++;
        if (vif.mesh_dn_valid[s] !== 1'b1) begin
          tsp_log::fail($sformatf("slice %0d: DN %s for cores %h withdrawn while waiting for ready", s,
                                  dn_msg[s].op.name(), dn_msg[s].target));
          dn_waiting[s] = 1'b0;
        end else if (now !== dn_msg[s])
          tsp_log::fail($sformatf("slice %0d: DN %s for cores %h txn %0d tag %0d line %h changed to %s for cores %h txn %0d tag %0d line %h%s while waiting for ready",
                                  s, dn_msg[s].op.name(), dn_msg[s].target, dn_msg[s].txn_id, dn_msg[s].snp_tag,
                                  dn_msg[s].line, now.op.name(), now.target, now.txn_id, now.snp_tag, now.line,
                                  now.data !== dn_msg[s].data ? ", with other data" : ""));
      end
      req_fire[s] = vif.mesh_req_valid[s] && vif.mesh_req_ready[s];
      srsp_fire[s] = vif.mesh_srsp_valid[s] && vif.mesh_srsp_ready[s];
      dn_valid_s[s] = vif.mesh_dn_valid[s];
      dn_fire[s] = vif.mesh_dn_valid[s] && vif.mesh_dn_ready[s];
      srsp_ready_s[s] = vif.mesh_srsp_ready[s];
      req_ready_s[s] = vif.mesh_req_ready[s];
      if (vif.mesh_dn_valid[s]) begin
        dn_msg[s] = vif.mesh_dn[s];
        if (!dn_waiting[s]) begin
          dn_waiting[s] = 1'b1;
          // in the numbering of the falling edge that processes this clock edge
          dn_first[s] = tsp_log::cycle + 1;
        end
      end
      if (dn_fire[s]) dn_waiting[s] = 1'b0;
      if (req_valid[s]) req_offered[s]++;
    end
  endfunction

  // pops what the edge transferred; returns accepted messages through the queues
  function tsp_req_msg_t pop_req(int unsigned s);
    tsp_req_flight_t f;
    f = req_q[s][req_core[s]].pop_front();
    req_valid[s] = 1'b0;
    req_accepted[s]++;
    return f.msg;
  endfunction

  function tsp_srsp_msg_t pop_srsp(int unsigned s);
    tsp_srsp_flight_t f;
    f = srsp_q[s][srsp_core[s]].pop_front();
    srsp_valid[s] = 1'b0;
    return f.msg;
  endfunction

  function void carry_dn(int unsigned s, tsp_dn_msg_t msg);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (msg.target[c]) begin
        tsp_dn_flight_t f;
        f.msg = msg;
        f.at = tsp_log::cycle + latency(c, s);
        if (f.at < last_dn_at[c][s]) f.at = last_dn_at[c][s];
        last_dn_at[c][s] = f.at;
        dn_q[c][s].push_back(f);
      end
    end
  endfunction

  function void deliver();
    for (int c = 0; c < NUM_CORES; c++)
      for (int s = 0; s < NUM_SLICES; s++)
        while (!dn_hold[c][s] && dn_q[c][s].size() > 0 && dn_q[c][s][0].at <= tsp_log::cycle) begin
          tsp_dn_flight_t f;
          f = dn_q[c][s].pop_front();
          cores[c].receive(s, f.msg);
        end
  endfunction

  function void collect();
    for (int c = 0; c < NUM_CORES; c++) begin
      while (cores[c].req_out.size() > 0) begin
        tsp_req_item_t item;
        tsp_req_flight_t f;
        item = cores[c].req_out.pop_front();
        f.msg = item.msg;
        f.at = tsp_log::cycle + latency(c, item.slice);
        if (f.at < last_req_at[item.slice][c]) f.at = last_req_at[item.slice][c];
        last_req_at[item.slice][c] = f.at;
        req_q[item.slice][c].push_back(f);
      end
      while (cores[c].srsp_out.size() > 0) begin
        tsp_srsp_item_t item;
        tsp_srsp_flight_t f;
        item = cores[c].srsp_out.pop_front();
        f.msg = item.msg;
        f.at = tsp_log::cycle + latency(c, item.slice);
        if (f.at < last_srsp_at[item.slice][c]) f.at = last_srsp_at[item.slice][c];
        last_srsp_at[item.slice][c] = f.at;
        srsp_q[item.slice][c].push_back(f);
      end
    end
  endfunction

  function void drive();
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (!req_valid[s] && !(req_bp_pct != 0 && $urandom_range(99) < req_bp_pct)) begin
        for (int i = 0; i < NUM_CORES; i++) begin
          int unsigned c;
          c = (req_rr[s] + i) % NUM_CORES;
          if (!req_hold[s][c] && req_q[s][c].size() > 0 && req_q[s][c][0].at <= tsp_log::cycle) begin
            req_valid[s] = 1'b1;
            req_core[s] = c;
            req_rr[s] = (c + 1) % NUM_CORES;
            break;
          end
        end
      end
      if (!srsp_valid[s]) begin
        for (int i = 0; i < NUM_CORES; i++) begin
          int unsigned c;
          c = (srsp_rr[s] + i) % NUM_CORES;
          if (!srsp_hold[s][c] && srsp_q[s][c].size() > 0 && srsp_q[s][c][0].at <= tsp_log::cycle) begin
            srsp_valid[s] = 1'b1;
            srsp_core[s] = c;
            srsp_rr[s] = (c + 1) % NUM_CORES;
            break;
          end
        end
      end
      if (dn_stall_left[s] != 0) dn_stall_left[s]--;
      else if (dn_stall_permille != 0 && dn_bp_slice_mask[s] && $urandom_range(999) < dn_stall_permille) begin
        dn_stall_left[s] = $urandom_range(dn_stall_max, dn_stall_min);
        dn_stalls[s]++;
      end
      dn_ready[s] = !dn_port_hold[s] && dn_stall_left[s] == 0 && !(dn_bp_pct != 0 && dn_bp_slice_mask[s] && $urandom_range(99) < dn_bp_pct);
      vif.mesh_req_valid[s] = req_valid[s];
      if (req_valid[s]) vif.mesh_req[s] = req_q[s][req_core[s]][0].msg;
      vif.mesh_srsp_valid[s] = srsp_valid[s];
      if (srsp_valid[s]) vif.mesh_srsp[s] = srsp_q[s][srsp_core[s]][0].msg;
      vif.mesh_dn_ready[s] = dn_ready[s];
    end
  endfunction

  function void drive_idle();
    vif.mesh_req_valid = '0;
    vif.mesh_srsp_valid = '0;
    vif.mesh_dn_ready = '0;
    vif.mesh_req = '0;
    vif.mesh_srsp = '0;
  endfunction
endclass
