// ============================================================================
// tb_slice_order.svh : DN order of a response and a later snoop of its line
// ============================================================================

  // ==========================================================================
  // Records
  // ==========================================================================

  // A response and a later snoop of the same line to one core must leave DN
  // in that order. A snoop is later when the request that sent it was looked
  // up after the response's request, which the reference model gives as the
  // REQ acceptance cycle of that request. A snoop that the model does not tie
  // to a request (model off, a set out of exact tracking, a move's own pass)
  // is counted and reported, not checked.

  typedef struct {
    longint accept_cyc;
    longint dn_cyc;
    longint egress_cyc;
  } order_rsp_t;

  order_rsp_t  order_last_rsp  [core_line_t];
  longint      order_rsp_entry [txn_key_t];
  longint      order_snp_entry [tsp_line_t][$];
  int unsigned order_snoops;        // snoops tied to the request that sent them
  int unsigned order_unknown;       // snoops of no known request
  int unsigned order_pairs;         // such snoops behind a response of an older request of the line
  int unsigned order_pairs_tight;   // pairs that entered egress in one cycle
  longint      order_dn_margin;     // smallest gap at DN, in cycles
  longint      order_egress_margin; // smallest gap at egress entry, in cycles
  bit          order_egress_seen;

  function automatic void order_clear();
    order_last_rsp.delete();
    order_rsp_entry.delete();
    order_snp_entry.delete();
    order_snoops        = 0;
    order_unknown       = 0;
    order_pairs         = 0;
    order_pairs_tight   = 0;
    order_dn_margin     = -1;
    order_egress_margin = -1;
    order_egress_seen   = 1'b0;
  endfunction

  // ==========================================================================
  // Egress entry of responses and snoops
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_egress.rsp_valid_i) begin
        order_rsp_entry[txn_key(dut.u_egress.rsp_i.core, dut.u_egress.rsp_i.txn_id)] = cyc;
      end
      if (dut.u_egress.snp_valid_i && dut.u_egress.snp_ready_o &&
          dut.u_egress.snp_i.op != DN_SNP_RENAME) begin
        order_snp_entry[dut.u_egress.snp_i.line].push_back(cyc);
      end
    end
  end

  // ==========================================================================
  // Checks at DN
  // ==========================================================================

  function automatic void order_on_response(tsp_dn_msg_t msg);
    int       core;
    txn_key_t key;
    if (!$onehot(msg.target)) return;
    core = $clog2(msg.target);
    key  = txn_key(core, msg.txn_id);
    if (!txns.exists(key) || txns[key].accept_cyc < 0) return;
    order_last_rsp[cl_key(core, txns[key].line)] =
        '{txns[key].accept_cyc, cyc, order_rsp_entry.exists(key) ? order_rsp_entry[key] : -1};
    if (order_rsp_entry.exists(key)) order_rsp_entry.delete(key);
  endfunction

  // sent_by is the acceptance cycle of the request that sent the snoop, -1 if not known
  function automatic void order_on_snoop(tsp_dn_msg_t msg, longint sent_by);
    longint entry = -1;

    if (order_snp_entry.exists(msg.line) && order_snp_entry[msg.line].size() != 0) begin
      entry = order_snp_entry[msg.line].pop_front();
    end
    if (sent_by < 0) begin
      order_unknown++;
      return;
    end
    order_snoops++;

    for (int c = 0; c < NUM_CORES; c++) begin
      core_line_t lkey;
      if (!msg.target[c]) continue;
      lkey = cl_key(c, msg.line);

      // no request of this core and line accepted before the sender may still wait
      foreach (txns[k]) begin
        if (int'(k[TxnKeyW-1-:CORE_W]) == c && txns[k].line == msg.line && !txns[k].done &&
            txns[k].accept_cyc >= 0 && txns[k].accept_cyc < sent_by) begin
          fail($sformatf("%s of line %h to core %0d for the request accepted at cycle %0d left ahead of the response to core %0d's %s accepted at cycle %0d",
                         msg.op.name(), msg.line, c, sent_by, c, txns[k].op.name(),
                         txns[k].accept_cyc));
        end
      end
      n_pass++;

      // margin behind the response of the older request
      if (order_last_rsp.exists(lkey) && order_last_rsp[lkey].accept_cyc < sent_by) begin
        longint dn_gap = cyc - order_last_rsp[lkey].dn_cyc;
        order_pairs++;
        if (order_dn_margin < 0 || dn_gap < order_dn_margin) order_dn_margin = dn_gap;
        if (entry >= 0 && order_last_rsp[lkey].egress_cyc >= 0) begin
          longint egress_gap = entry - order_last_rsp[lkey].egress_cyc;
          if (egress_gap == 0) order_pairs_tight++;
          if (!order_egress_seen || egress_gap < order_egress_margin) order_egress_margin = egress_gap;
          order_egress_seen = 1'b1;
        end
      end
    end
  endfunction

  function automatic void order_report();
    if (order_pairs == 0) begin
      $display("DN order: %0d snoops checked, %0d of no known request, none behind a response of an older request of their line",
               order_snoops, order_unknown);
      return;
    end
    $display("DN order: %0d snoops checked, %0d of no known request, %0d behind a response of an older request of their line (%0d entered egress in its cycle), smallest margin %0d cycles at DN and %0d at egress entry",
             order_snoops, order_unknown, order_pairs, order_pairs_tight, order_dn_margin,
             order_egress_margin);
  endfunction
