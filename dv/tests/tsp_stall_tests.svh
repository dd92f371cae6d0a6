// ============================================================================
// tsp_stall_tests.svh : top-level tests of DN backpressure
// ============================================================================

  // ==========================================================================
  // dn_stall: random traffic on one slice with DN stalled in bursts
  // ==========================================================================
  class test_dn_stall extends tsp_test;
    localparam int unsigned Slice      = 6;
    localparam int unsigned LocalColor = 3;
    localparam int unsigned Pages      = 20;
    localparam int unsigned Lines      = 8;
    int unsigned cycles = 12000;

    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task body();
      tsp_pa_line_t pool[$];
      longint unsigned stalls;
      longint unsigned waits;
      void'($value$plusargs("CYCLES=%d", cycles));

      // 20 pages of one color, so that each of the 8 sets overflows its 16 ways
      for (int t = 1; t <= Pages; t++)
        for (int l = 0; l < Lines; l++) pool.push_back(line_at(Slice, LocalColor, t, l));
      env.mesh.hop_latency = 1;
      env.mesh.jitter = 2;
      env.mesh.dn_stall_permille = 40;
      env.mesh.dn_stall_min = 8;
      env.mesh.dn_stall_max = 60;
      env.mem.jitter = 10;
      foreach (env.cores[c]) begin
        env.cores[c].pool = pool;
        env.cores[c].rate_pct = 60;
        env.cores[c].store_pct = 40;
        env.cores[c].capacity = 16;
        env.cores[c].evict_permille = 30;
        env.cores[c].max_outstanding = 6;
      end

      // traffic in four parts, with the invariants checked at each quiet point
      for (int part = 0; part < 4; part++) begin
        foreach (env.cores[c]) env.cores[c].random_on = 1'b1;
        env.wait_cycles(cycles / 4);
        foreach (env.cores[c]) env.cores[c].random_on = 1'b0;
        env.wait_quiet();
        if (part < 3) invariants();
      end

      stalls = 0;
      waits = 0;
      foreach (env.mesh.dn_stalls[s]) begin
        stalls += env.mesh.dn_stalls[s];
        waits += env.mesh.dn_waits[s];
      end
      tsp_log::info($sformatf("MEASURED dn_stall: slice %0d took %0d requests, its DN stalled %0d times, DN messages waited %0d cycles for ready; all slices %0d stalls, %0d cycles waited",
                              Slice, env.mesh.req_accepted[Slice], env.mesh.dn_stalls[Slice], env.mesh.dn_waits[Slice],
                              stalls, waits));
      tsp_log::check(env.mesh.dn_waits[Slice] > 0, $sformatf("slice %0d: no DN message met a stall", Slice));
      tsp_log::info($sformatf("slice %0d: %0d side messages entered egress at the last slot above the reserve beside a response while DN was stopped",
                              Slice, env.vif.egress_edge_writes[Slice]));
      tsp_log::check(env.vif.egress_edge_writes[Slice] > 0,
                     $sformatf("slice %0d: no side message entered egress at the last slot above the reserve while DN was stopped",
                               Slice));
      begin
        int unsigned colors[$];
        colors.push_back(LocalColor);
        check_counters(Slice, colors);
      end
    endtask
  endclass

  function automatic tsp_test create_stall_test(string name, tsp_env env);
    case (name)
      "dn_stall": begin test_dn_stall t = new(env); return t; end
      default:    return null;
    endcase
  endfunction
