# Transept-LLC

Transept-LLC is a 16 MB, 16-slice, 16-way shared last-level cache for a 16-core SoC, written in SystemVerilog.
It keeps an inclusive MESI directory, partitions its capacity by page color (256 colors, 16 partitions), and relocates pages between slices by shadow addressing without copying them in memory.
The target is ASAP7 at 384 MHz on one clock.

```
              16 x mesh port (REQ in, SRSP in, DN out)
     +----------------------------------------------------------+
     | tsp_slice x 16                                           |
     |  ingress -> arbiter -> tag pipe -> data pipe -> egress   |
     |  MSHR, writeback buffer, snoop engine, replay queue,     |
     |  page filter and hold buffer, SRRIP and partition check, |
     |  color monitor, hot-page tracker                         |
     +----+--------------+--------------+-------------+---------+
          | 4 slices     | migration    | TtLookup    | I/O line requests
     +----+---------+  +-+------------+ +-+--------+ +-+----------------+
     | tsp_mem_     |  | tsp_mig_     |-| tsp_tt   |-| tsp_io_bridge    |-- AXI4 slave
     | master x 4   |  | engine       | | 8,192    | +------------------+
     | AXI4 master  |  | 4 contexts   | | entries  | | tsp_ctrl,        |-- APB4, irq
     +--------------+  +--------------+ +----------+ | tsp_advisor      |
                                                     +------------------+
```

## Features

- 16 slices of 1,024 sets x 16 ways with 64-byte lines, one in-order pipeline per slice.
- Inclusive MESI directory with a 16-bit sharer vector and an exact owner, snoops with acknowledgement counting, back-invalidation of evicted lines.
- 32 MSHRs and a 32-entry writeback buffer per slice, a replay queue that keeps each set's requests in order.
- An issue cycle whose checks (page filter, set hazard, credits, hold-buffer room) are taken a cycle ahead from registered state and corrected for what changed at the last edge, with held requests written into the hold buffer from a register.
- A tag read of a set takes the row written to that set during its T1 to T2, or the newest row queued for that set, so an operation holds its set for its tag row only while it is in T1.
- SRRIP replacement whose decisions depend only on the order of a set's requests.
- Partition check of every read and I/O request against a 256-bit color mask per partition.
- SECDED on every tag way and every 64-bit data word, with poison carried through the arrays, the mesh and memory.
- Four AXI4 memory masters that rebuild the physical address from the shadow bits.
- An I/O-coherent AXI4 slave port translated through an 8,192-entry translation table.
- An APB4 register file with fault log, interrupts, counters, command and completion queues.
- Per-color hit, miss, usage and occupancy counters with epoch snapshots.
- Page migration by a four-context engine through HOLD, MOVE, COMMIT and RELEASE, with line moves paced by a token bucket and SnpRename to every core.
- Cores answer SnpRename on SRSP, which ends COMMIT, and fence their old-name requests with a RenameAck on REQ. The old slice keeps a retiring filter entry that answers old-name requests with Retry until every fence is counted, and the move completes only then.
- An in-flight page filter in every slice with a 32-entry hold buffer, Retry when full, and forwarding of held requests from the old slice to the new one at one per cycle. The new slice issues exactly the requests it holds when RELEASE starts and answers later ones with Retry.
- Uncorrectable tag errors keep a way owned by an MSHR reserved until the MSHR retires, and lower the occupancy counters for the line of a lost way.
- SECDED on every translation-table entry, with TT_CE and TT_UE fault records.
- A 32-entry hot-page tracker per slice, and a placement advisor that returns the color of least cost within a candidate mask.

## Repository

| Folder | Content |
| --- | --- |
| `rtl/` | RTL, packages, file lists (`tsp_llc.f`, `tsp_slice.f`), the register header `rtl/include/tsp_llc_regs.h` |
| `dv/` | testbenches: unit benches, the slice testbench, the gate-level slice bench, the top-level testbench with its reference model, mutants |
| `doc/` | interface specification, microarchitecture, design review, protocol models |
| `model/` | Murphi models of the protocol and of the slice pipeline |
| `formal/` | formal proofs |
| `syn/` | timing constraints, layout settings and the report script of the final layout |
| `tools/` | commands of the team's simulator, synthesis, router and equivalence tools, see `tools/README.rst` |

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make check
```

It runs `make lint elab formal mutants test coverage` with the independent steps side by side (`dv/run_checks.sh`): `make test`, `make lint`, `make elab`, `make formal` and `make mutants-run` start together, then `make mutants-report` reports the mutant rows and `make coverage` ends the run.
Each step's log is shown whole at the end, and a step that fails or does not run fails the check.
`make lint` runs Verilator and slang on the full design and on the layout slice.
`make elab` checks the elaboration of the whole design in synthesis for latches, loops and undriven or multiply driven nets.
`make test` runs every bench under the team simulator, and the top bench also under Verilator, with coverage counters, and ends with a line of passed and failed runs.
The top bench's Verilator build goes first, and the runs of one list go side by side (`VL_LIST_JOBS` and `TEAM_LIST_JOBS`, 4 each).
A unit bench is built under Verilator only for the copies of `make mutants` and by `make test-<bench>-vl`, which CI does not run.
`make formal` runs the SymbiYosys proofs of `doc/formal.rst` and the simulation runs of their assertions.
`make mutants` applies the deliberate test bugs of `dv/mutants/mutants.tsv` to copies and checks under Verilator that their tests catch them.
`make coverage` merges the line, branch and cover point data of the top bench's Verilator runs in `make test`, compares line and branch coverage with the target and checks that every cover point of `doc/test_plan.rst` is hit or waived with its reason in `dv/coverage/cover_waivers.tsv`.
`make mig-2000` runs 2,000 random page moves under traffic in the top bench under Verilator, and `make mig-2000-team` the same run under the team simulator, both outside CI.
`make model` runs the Murphi models, and `make synth-slice` and `make synth` run synthesis; these three are outside CI.
`make pnr` places and routes a netlist of synthesis under the stock OpenROAD flow at the slow (WC) and fast (BC) ASAP7 corners, with the settings of `syn/config.mk` and the constraints of `syn/constraints.sdc`, and reports routing, router DRC and the slack of each corner.
`make equiv` proves a routed or synthesized netlist equal to its RTL whatever value an unknown (x) of the RTL holds, `make equiv-old` proves a unit's netlist of synthesis against the RTL of an older revision (by default the I/O paths before `tsp_io_accept` took their address acceptance), and `make gl-slice` runs the slice smoke bench without its backdoor error injection (`dv/gl/tb_slice_gl.f`) on the netlist of the layout slice from unknown values.
`make gl-top` runs the top smoke bench on the top netlist of `make synth SYNTH_NETLIST=1`, and `make gl-unit-tsp_mig_engine` and `make gl-unit-tsp_tt` run the engine and translation table benches on their netlists of `make synth-unit`, also from unknown values.
Every gate-level bench fails on any cycle after reset with an unknown valid, ready or handshake output, and each has an RTL twin (`make gl-slice-rtl`, `make gl-top-rtl` and `make gl-rtl-unit-<module>`) that runs it on the RTL from unknown values.
These also run outside CI.
The layout slice has 535,531 cells after synthesis (`make synth-slice`), past the 40,000 cells that one layout or proof may take, so layout and proof go unit by unit with `make synth-unit SYNTH_UNIT=<module>`, `make pnr PNR_TOP=<module>` and `make equiv EQUIV_TOP=<module>`.
A unit keeps the slice's clock and port delays at its own ports, timed from the clock at one of its own flops, which stands in for the register of the neighbouring unit on the same clock tree (`syn/constraints.sdc`).
A module of `rtl/top` such as `tsp_tt` is built the same way at full size.
The tools behind each step are listed in `tools/README.rst`.

## Measured results

The figures below were measured on the listed make target, on the revision named in the note beside it where that is not this one.
The hit figures are defined on read hits that need no snoop.
Simulation figures come from the team simulator unless the Verilator run is named.

| Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| Read hits per cycle per slice, every slice fed each cycle | at least 0.9 | 1.000 | `make test` (slice bench, `measure`) |
| Read hits per cycle, lowest slice, 16 cores at the top level | at least 0.9 | 1.000 on seeds 1 to 4 and on `hit_rate_pairs`, under both simulators (0.999 in one slice on seed 3 under Verilator) | `make test` (top bench, `hit_rate`, `hit_rate_pairs`) |
| First data after REQ acceptance, read hit, slice bench | at most 12 cycles | 10 cycles | `make test` (slice bench, `measure`) |
| First data of the younger of two read hits of one set, accepted 1 to 6 cycles after the older, slice bench | at most 12 cycles | 11, 10, 10, 10, 10 and 10 cycles (the older 10) | `make test` (slice bench, `fwd_pair`) |
| First data after REQ acceptance, read hit under load at the top level | at most 12 cycles | 10 most in every slice on seeds 1 to 4, and 11 most (slice 0) on `hit_rate_pairs`, which runs the set orders that Verilator drew on seed 1 before the tag row bypass; no read over 12. Under Verilator the same, but 11 most on seed 1 | `make test` (top bench, `hit_rate`, `hit_rate_pairs`) |
| Snooping read hit, first data, slice bench | reported only | 33 cycles | `make test` (slice bench, `measure`) |
| Reads in flight per AXI port, clean streaming misses | at least 58 | 59.0 average, 59 most, 1.000 lines per cycle on every port | `make test` (top bench, `mem_stream`) |
| Reads in flight per AXI port, streaming misses with dirty victims | at least 58 | 59.0 average, 59 most, 1.000 lines per cycle read and 1.000 written on every port | `make test` (top bench, `mem_stream`) |
| Isolation, victim accesses that differ with 15 aggressors | 0 | 0 of 2,000 | `make test` (top bench, `isolation`) |
| Random page moves under traffic from 16 cores and DMA, line lost, duplicated, stale or at a wrong address | none in 2,000 moves | none seen by the checks under the team simulator (seed 7, `+MIGRATIONS=2000`, this revision): 2,000 `MIGRATE` commands issued, 100 of them in 50 swaps, 1,907 moves and 239 victim moves completed, 10 of these a command's second victim move, 115 moves counted as swaps and 444 within one slice; 1,216,013 checks passed and 0 failed (410,772 data checks, 225,224 snoops) in 282,474 cycles. The page filter's assertion `OneEntryPerPage_A` fired once in this run on a replay candidate that was not yet checked, whose match still held a bit of the line before it, while every valid filter entry held its own page. The assertion now checks only a taken candidate, and the run of the same command after that change passed the same 1,216,013 checks with no assertion failing. Under Verilator (seed 7, the coverage build of `make test`, on this revision before that change of the assertion): 2,000 `MIGRATE` commands, 154 of them in 77 swaps, 1,932 moves and 227 victim moves completed, 6 second victim moves, 160 swap moves and 365 within one slice; 1,170,742 checks passed and 0 failed (394,557 data checks, 217,187 snoops) in 266,464 cycles, 1,046 s of wall time, with no assertion failing | `make mig-2000` |
| Page move of 64 resident lines, 16 dirty, slice to slice, `MIGRATE` accepted to the end of RELEASE in D | at most 400 cycles | 383 cycles; the completion, which waits for every RenameAck fence, 661 cycles after the push | `make test` (top bench, `mig_bandwidth`) |
| Demand to S and D during that move, share of unloaded | at least 80% | 101.7% at 0.853 requests per cycle unloaded, counted from the push | `make test` (top bench, `mig_bandwidth`) |
| The same move with S and D each offered a request in every cycle, on lines spread over their sets and banks | at most 400 cycles, and a demand share of at least 80% | seed 1: RELEASE ended 384 cycles after the push, share 90.7% (1.224 of 1.350 requests per cycle), completion after 823 cycles; seed 2: 385 cycles, share 94.8% (1.247 of 1.315), completion after 1,174 cycles | `make test` (top bench, `mig_bandwidth_sat`) |
| Page move between two colors of one slice | 400 cycles and 80%, a known limit at a saturating load | 386 cycles, completion 629 cycles after the push, demand share 76.8% at 0.627 requests per cycle unloaded, a listed known issue | `make test` (top bench, `mig_one_slice`) |
| Line and branch coverage of the RTL, the top-level Verilator runs of `make test` | at least 90% | 96.5% of line points (1,068 of 1,107), 97.4% of branch points (1,707 of 1,752), 84 runs | `make coverage` |
| Cover points of the test plan, the same runs | every point hit, or listed with its reason | 47 of 48 hit, `cover_data_grant_m` listed in `dv/coverage/cover_waivers.tsv` | `make coverage` |
| Advisor results equal to the model, random counter sets | every one of 10,000 | 3 seeds of 10,000, all equal | `make test` (unit bench `advisor`) |
| Token bucket rate, engine bench | 45/256 moves per cycle (0.175781) | 0.175824 | `make test` (unit bench `mig_engine`, `rate_reset`) |
| Worst setup slack, layout slice, ASAP7 slow corner, 2.60 ns | 0 or more | -90.7 ps after synthesis, 11 failing endpoints (+0.2 ps by the synthesis estimate of the layout). Best of the issue-cycle change: +128.4 ps on one of its earlier revisions | `make synth-slice` |
| Worst setup slack, full top, ASAP7 slow corner, 2.60 ns | 0 or more | -215.5 ps after synthesis, 2,848 failing endpoints (-19.3 ps by the layout estimate, which leaves out paths between modules). Best of the issue-cycle change: +21.7 ps with no failing endpoint on one of its earlier revisions, before the tag row forward was merged | `make synth` |
| Layouts of the 16 units of the layout slice and of `tsp_tt` and `tsp_mig_engine` of the top level, ASAP7 WC and BC, 2.60 ns | every net routed, no router DRC violation, setup and hold slack 0 or more at both corners | met by all 18, each in its own layout (table below), eight of them on RTL that has changed since (known issues) | `make synth-unit SYNTH_UNIT=<unit>`, then `make pnr PNR_TOP=<unit>` |
| Routed netlists of the 18 units above equal to their RTL | proved, exit status 0 | every one proved equivalent, with every unknown value of the RTL free (table below), eight of them against RTL that has changed since | `make equiv EQUIV_TOP=<unit>` |
| Netlists of synthesis of `tsp_data_array` and `tsp_mshr` equal to their RTL | proved, exit status 0 | both proved equivalent, 13,426 and 5,279 compare points, 44 s and 79 s, on an older revision of the RTL (not run again on this one) | `make equiv EQUIV_TOP=<unit> EQUIV_NETLIST=build/synth/<unit>/<unit>.v` |
| Netlists of synthesis of `tsp_io_wr_path` and `tsp_io_rd_path` equal to their RTL, and to their RTL before the address acceptance moved into `tsp_io_accept` | proved, exit status 0 | all four proved equivalent: the write path with 2,203 compare points (1,673 outputs and 530 RAM pins) in 7 s against this revision's RTL and 16 s against the old RTL, the read path with 1,616 compare points in 22 s and 35 s | `make synth-unit SYNTH_UNIT=<unit>`, then `make equiv EQUIV_TOP=<unit> EQUIV_NETLIST=build/synth/<unit>/<unit>.v` and `make equiv-old EQUIV_TOP=<unit>` |
| Gate-level test, netlist of synthesis of the layout slice (535,531 cells), four-state from unknown values | passes, every control output known from the first edge after reset | the slice smoke bench without its backdoor error injection: 2,716 checks passed and 0 failed, control outputs known on all 4,953 cycles after reset (seed 1). Its time and memory were not measured on this revision (69 s and 1.2 GiB on the previous one) | `make synth-slice`, then `make gl-slice` |
| Gate-level test, top netlist of synthesis (8,698,233 cells), four-state from unknown values | one top-level test passes, every control output known from the first edge after reset | passes: the top smoke bench passed 1,047 checks and failed 0, with control outputs known on all 1,207 cycles after reset (seed 1), in 84 s and 63 s in two runs (11.6 GiB in the second), on one thread and with the platform's plain model of the flops without reset (a known issue). The same bench on the RTL from unknown values passes its 1,047 checks with control outputs known on every cycle after reset (`make gl-top-rtl`) | `make synth SYNTH_NETLIST=1`, then `make gl-top` |
| Gate-level test, netlist of `tsp_mig_engine` (35,087 cells), four-state from unknown values | every test of the bench passes, every control output known from the first edge after reset | 25 of 26 runs passed, `budget` failed as its known issue does on the RTL, control outputs and messages known on every checked cycle, 1 s of CPU time for the list. The same list on the RTL from unknown values also passes (`make gl-rtl-unit-tsp_mig_engine`) | `make synth-unit SYNTH_UNIT=tsp_mig_engine`, then `make gl-unit-tsp_mig_engine` |
| Gate-level test, netlist of `tsp_tt` (17,534 cells), four-state from unknown values | the bench passes, every control output known from the first edge after reset | 869,170 checks passed and 0 failed, 24,600 answers checked against the model, control outputs known on all 41,960 cycles after reset, without the RAM backdoor's error injection (seed 1), 4 s | `make synth-unit SYNTH_UNIT=tsp_tt`, then `make gl-unit-tsp_tt` |
| Mutant rows of the units in CI killed, or proved equivalent | every row, at most two waived | 48 rows: 44 killed, M38 and M73 proved, M12 and M13 waived | `make formal`, then `make mutants` |
| Message model, states explored without error | within 5 minutes | 4,749,184 in 126 s, safety and deadlock only | `make model` |
| Pipeline model, states explored without error | within 5 minutes | 3,277,246 in 134 s, safety and deadlock only | `make model` |

Every unit of the layout slice and the two units of the top level (`tsp_tt` and `tsp_mig_engine`, at full size) were laid out alone with the one config `syn/config.mk` and the one constraints file `syn/constraints.sdc`, on the RTL of this revision except where noted below and for the eight units that the known issues name as changed since.
Each layout routed every net with no router DRC violation, and recovery and removal were timed from clock tree synthesis on.
The nine units that hold a `tsp_fifo` (`tsp_snoop_eng`, `tsp_slice_arb`, `tsp_slice_io_rsp`, `tsp_mshr`, `tsp_wbb`, `tsp_slice_ingress`, `tsp_page_filter`, `tsp_tt` and `tsp_mig_engine`) were laid out with the FIFO's count written as one enable and a two-way select on the push. In this revision the count is formed in a next-count block instead. Their routed netlists were proved equal to the RTL with the next-count block (proof table below), before the later changes of six of them, while their cell counts after synthesis are those of the earlier form.
Six units whose ports need more die edge than a 40% core gives have a square die set by their pins (`DIE_SIDE_<unit>` in `syn/config.mk`).
The flow time is the wall time of `make pnr` with two cores on a machine shared with other jobs.

| Unit | Cells after synthesis (macros) | Cells after repair (hold buffers) | Setup slack WC / BC | Hold slack WC / BC | Die | Flow time | Result |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `tsp_fault_merge` | 3,637 (0) | 5,765 (1,463) | +721.9 / +1,266.2 ps | +114.7 / +57.8 ps | 39.3 um | 61 s | met |
| `tsp_slice_pipe_data` | 7,682 (0) | 21,349 (9,742) | +662.3 / +836.8 ps | +69.0 / +28.4 ps | 124.0 um, by its pins | 197 s | met |
| `tsp_snoop_eng` | 8,394 (3) | 16,262 (6,012) | +760.9 / +879.6 ps | +106.4 / +50.2 ps | 124.0 um | 117 s | met |
| `tsp_replay_q` | 11,780 (10) | 24,178 (8,538) | +497.5 / +751.5 ps | +75.9 / +45.6 ps | 105.3 um | 149 s | met |
| `tsp_slice_arb` | 14,744 (0) | 32,389 (11,493) | +45.4 / +518.8 ps | +80.9 / +43.7 ps | 127.0 um, by its pins | 170 s | met |
| `tsp_slice_io_rsp` | 14,903 (0) | 29,432 (12,719) | +1,133.9 / +1,464.7 ps | +98.2 / +47.1 ps | 78.4 um | 114 s | met |
| `tsp_slice_pipe_tag` | 18,970 (0) | 42,419 (16,995) | +46.4 / +511.2 ps | +74.7 / +37.7 ps | 148.0 um, by its pins | 353 s | met |
| `tsp_mshr` | 18,899 (18) | 36,937 (10,853) | +309.8 / +652.1 ps | +119.6 / +53.1 ps | 137.8 um | 183 s | met, though synthesis alone misses by 237.8 ps |
| `tsp_color_mon` | 19,450 (0) | 28,577 (7,627) | +413.6 / +707.2 ps | +114.6 / +55.3 ps | 92.6 um | 207 s | met |
| `tsp_wbb` | 20,982 (18) | 38,951 (11,276) | +163.4 / +584.2 ps | +68.1 / +54.5 ps | 138.7 um | 311 s | met |
| `tsp_slice_ingress` | 25,237 (0) | 52,444 (17,971) | +555.7 / +904.8 ps | +106.4 / +54.4 ps | 187.0 um, by its pins | 444 s | met |
| `tsp_data_array` | 28,736 (48) | 58,783 (19,470) | +826.8 / +1,286.9 ps | +84.5 / +16.3 ps | 592.5 um | 746 s | met |
| `tsp_slice_egress` | 35,849 (0) | 65,575 (23,017) | +686.6 / +841.7 ps | +85.1 / +40.7 ps | 123.5 um | 572 s | met |
| `tsp_hot_tracker` | 47,691 (0) | 59,575 (5,096) | +882.8 / +1,334.5 ps | +114.0 / +53.9 ps | 136.3 um | 579 s | met |
| `tsp_tag_array` | 57,323 (20) | 109,753 (44,202) | +921.8 / +1,330.6 ps | +60.6 / +35.3 ps | 320.1 um | 744 s | met |
| `tsp_page_filter` | 63,728 (0) | 119,872 (42,747) | +402.2 / +703.1 ps | +112.8 / +51.4 ps | 308.0 um, by its pins | 381 s | met |
| `tsp_tt` (top level) | 17,389 (8) | 29,255 (8,920) | +1,098.5 / +1,509.6 ps | +124.7 / +50.9 ps | 253.1 um | 154 s | met |
| `tsp_mig_engine` (top level) | 34,800 (8) | 78,149 (14,535) | +221.7 / +588.3 ps | +107.6 / +41.0 ps | 510.0 um, by its pins | 521 s | met |

Each routed netlist above was proved equal to its RTL by `make equiv EQUIV_TOP=<unit>`, which exits 0 only on a proof.
Every unknown value of the RTL was left free (`EQUIV_X_DONT_CARE` at its default of 0), so each proof holds whatever value such an x takes.
The eight units that did not change in this revision (`tsp_slice_pipe_data`, `tsp_replay_q`, `tsp_slice_pipe_tag`, `tsp_color_mon`, `tsp_data_array`, `tsp_slice_egress`, `tsp_hot_tracker` and `tsp_tag_array`) were not laid out or proved again. Their references have no x, so their proofs too ran with every x free.

| Unit | Compare points | Time |
| --- | --- | --- |
| `tsp_fault_merge` | 73 | 3 s |
| `tsp_slice_pipe_data` | 3,568 | 9 s |
| `tsp_snoop_eng` | 2,468 | 6 s |
| `tsp_replay_q` | 3,000 | 28 s |
| `tsp_slice_arb` | 1,482 | 19 s |
| `tsp_slice_io_rsp` | 533 | 8 s |
| `tsp_slice_pipe_tag` | 3,817 | 51 s |
| `tsp_mshr` | 5,279 | 69 s |
| `tsp_color_mon` | 289 | 32 s |
| `tsp_wbb` | 4,970 | 29 s |
| `tsp_slice_ingress` | 2,040 | 30 s |
| `tsp_data_array` | 13,426 | 49 s |
| `tsp_slice_egress` | 624 | 70 s |
| `tsp_hot_tracker` | 162 | 65 s |
| `tsp_tag_array` | 6,518 | 65 s |
| `tsp_page_filter` | 2,520 | 93 s |
| `tsp_tt` | 2,673 | 17 s |
| `tsp_mig_engine` | 11,931 | 35 s |

The move figures were measured by the team simulator, seed 1, at the reset settings, `TOKEN_RATE` 0x2D and `TOKEN_DEPTH` 16, which `doc/architecture.rst` (move budget) derives from the budget and from runs of `mig_bandwidth` at other settings.
The Murphi figures are from the models of the rename protocol on this revision, run single-threaded on a machine shared with other jobs.

## Known issues

| Issue | Reason |
| --- | --- |
| A SnpInv of a line without exact tracking is checked only against bounds | for a moved page, an I/O line or a failing fill, every core holding the line in its L1 must be a target and every target must have been granted the line since its last SnpInv. A holder with its own request for the line open may be the requester, and a holder with a snoop of the line on its way may already have lost its copy, so neither is required. Cores drop S lines silently and the order of these lines' requests is not seen at the ports, so the bench cannot tell which possible sharers still have their directory bit, and a wrong choice among them is not caught. A SnpShr of such a line goes only to the owner and is checked exactly: one target, which must have been granted E since it was last snooped |
| A request held by a page move and accepted before the `MIGRATE` push is checked exactly only in `mig_held_early` | D looks it up again after the RenameAcks, and other cores' held requests for the line may go first, so in random runs the grant it gets (Data S or E for a RdShared, Ack or Data E for an Upgrade) is not compared with the model, while a RdUnique must still get Data E and a WriteBack or Evict an Ack. `mig_held_early` holds one RdShared, RdUnique, Upgrade, WriteBack and Evict in S's replay queue across the push, with no other request of their lines open, and compares each grant with the model's outcome at acceptance. |
| A move between two colors of one slice cannot meet 400 cycles and an 80% demand share at a saturating load | each line costs two passes of one pipeline (design review row 14). `mig_one_slice` runs a demand that does not saturate the slice, and there the move ends RELEASE in 383 cycles with a demand share of 93.1% |
| Full-size timing is not closed | after the issue cycle's checks were taken a cycle ahead and held requests were written from a register, no failing endpoint is left in the arbiter or the hold buffer, and `make synth` met 2.60 ns once (+21.7 ps) on a revision of that change before the tag row forward and bypass. On this revision `make synth` misses by 215.5 ps with 2,848 failing endpoints: 896 run from the migration engine's operation queue read pointer (`u_op_stage.u_op_q`) into the page filters' fence, rename answer and rename-sent registers of every slice, and 1,952 from the victim exclusion's copies of the filter entry tags through the T3 compare and the SRRIP choice into the MSHR entries and the replay queue. `make synth-slice` misses by 90.7 ps with 11 endpoints, on the same exclusion path into the writeback buffer's entry state. With `SYNTH_SEED` 1 and 2 on the revision before the victim color fix it missed by 94.0 and 31.3 ps, and runs of the change's earlier revisions gave -89.8, +128.4, +41.0 and +112.4 ps, so the slack of the exclusion path moves by up to about 300 ps between runs. Computing the exclusion compare a stage earlier, on the row that enters the T3 register, and registering the engine's operation before the slices' filters are the changes left to make |
| The saturating migration test accepts fewer requests unloaded than before the issue checks were taken a cycle ahead | before the move, `mig_bandwidth_sat` (seed 1) accepts 1.350 requests per cycle to S and D against 1.478 on the revision before that change, while the slice bench's hit and miss streams (`measure`, `wb_stream`) keep their rates and `mig_bandwidth` rose from 0.83 to 0.853. Trials that took the set hazard or the tag queue room from the current state, checked a new completion or replay head in its first cycle, or answered a TtLookup ahead of an older request did not change it, and the cause was not traced |
| Top test `mig_one_slice` fails: a move between two colors of one slice leaves the demand 76.8% of its unloaded figure (target 80%) | with the tag row bypass the demand that the test offers to the two colors of slice 6 is accepted at 0.627 requests per cycle unloaded, up from 0.47, which is still below the 0.85 at which 128 passes of the move and an 80% share no longer fit in 400 cycles of one pipeline, yet only 0.482 per cycle is accepted until the end of RELEASE (386 cycles after the push). The cause of the lost share was not traced. The test is listed as a known issue |
| The layout slice is laid out unit by unit, not as one block, and some of its cells are in no unit | it has 535,531 cells after synthesis. Under `make pnr` the router was killed by the machine's out-of-memory killer in global placement, after 7 minutes at 4.4 GB, while other jobs shared the machine, and `make equiv` on its netlist of synthesis was stopped at 7.8 GB before an answer, so its 16 units are laid out and proved one at a time. The slice's I/O response FIFO (`u_io_rsp_fifo`, eight 528-bit entries) is the unit `tsp_slice_io_rsp`. The wiring between the units and the logic that `tsp_slice` holds itself are in no layout or proof. That logic is 1,433 cells, 426 of them registers: the registers of the fault records on their way to `tsp_fault_merge`, the registered RenameAck from SRSP and the select in front of the I/O response FIFO with its room check. The count comes from one synthesis of `tsp_slice` with its 16 units as black boxes, which no make target runs |
| Six units have dies set by their pins, not by their cells | `tsp_slice_pipe_data`, `tsp_slice_arb`, `tsp_slice_pipe_tag`, `tsp_slice_ingress`, `tsp_page_filter` and `tsp_mig_engine` have more ports than the edge of a 40% core holds at every second track (for example 20,226 ports on `tsp_mig_engine`, which needs a perimeter of 1,941.7 um against 514.3 um), so their dies are sized 5% above the perimeter that pin placement asks for. Their cells fill far less than 40% of the core, and the port wires of the engine cross a 510 um die, so its paths from the response ports of the 16 slices to its response register are timed over wires far longer than in the block, where these units sit beside their neighbours |
| The hold repair after global routing spends its buffer cap on paths that already meet hold in the largest units | `syn/hold_repair.tcl` repairs setup at a 40 ps margin and then hold at 60 ps, because hold slack at BC has come out up to 54 ps below the estimate of global routing (35 ps in `tsp_data_array` on this revision, at a fakeram write data pin behind a 42 ps wire). In `tsp_tag_array` it reached the flow's cap of 20% more buffers (20,054), raising the worst hold estimate only from 40.0 to 41.9 ps. In `tsp_page_filter` it now reaches 60.0 ps with 21,167 buffers (13.7% more area). Every unit meets hold, so the margin was left as it is. Port delays count from one flop, the first that the timer lists, and the skew between it and the other flops is left to repair |
| The equivalence references of the units changed after their layouts were not checked again for unknown constants | the x constants of `tsp_tt`, `tsp_mig_engine` and the I/O bridge's units are gone (`gatesyn ref` in `make equiv` reports none), and the hold buffer's list size count of `tsp_page_filter` now has the form that removed its x on a trial copy. The reference step was not run again on the new units of the issue cycle (`tsp_arb_stage`, `tsp_filter_check`, `tsp_filter_exclude`) or on the changed arbiter, ingress, writeback buffer, tag array and tag pipe. `tsp_advisor` and `tsp_ctrl_regs` report an x of their own, not traced, and are not laid out alone |
| The I/O paths are proved equal to their form before `tsp_io_accept` only through the netlist of the new form | `make equiv-old` proves the netlists of synthesis of this revision's `tsp_io_wr_path` and `tsp_io_rd_path` against the RTL before the change, and `make equiv` proves the same netlists against this revision's RTL. Mode replace checks one way, that every power-up of the netlist acts as some power-up of the RTL, so the two forms of the RTL are not compared with each other directly. The check the other way round, of a netlist of the old write path against this revision's RTL (synthesized by hand, outside the make targets), ended without an answer (exit status 2) after 129 s, because the old register names lack the instance `u_accept` and the registers paired by behaviour with the wrong bits. With the names aligned by hand it again ended without an answer, after 463 s, because the old form counts its burst numbers in registers of its own (`split_num_q` and `resp_num_q`) that the new form takes from the burst table's pointers, and a power-up of the old netlist with those counters apart from the pointers is no power-up of the new RTL |
| The RRPV that a snoop completion writes into a way rebuilt after an uncorrectable tag error is not checked | the replay of the snoop's own request follows in the next pass of the set and promotes the line to 0 whatever the completion wrote, so `tag_ue_snoop` passes with either value (seed 1 also passed on the revision that wrote 3). The RRPV of a rebuilt fill is checked by `tag_ue_fill` and by the slice bench's `ecc_tag_busy` |
| The team simulator can stop making progress after an internal fault | a run of `mig_random` (seed 7) of the top bench on a loaded machine reported an internal fault of the simulator after initialization, restarted, and had not ended after 49 minutes, and a mutant run of the slice smoke bench (M24) did the same after its assertions had failed and was stopped at its time-out. In `make test` such a run fails at the 30-minute limit of `dv/run_tests.sh` |
| The crosses of the scoreboard's covergroups are not measured | Verilator does not count covergroups declared in classes. The test plan's cover points are cover properties in `dv/tb/tsp_tb_cover.sv`, which `make coverage` checks, and they leave out the crosses of request kind, hit and snoop state |
| `cover_data_grant_m` is not hit and is listed in `dv/coverage/cover_waivers.tsv` | `doc/interface.rst` grants only S or E with Data, because a core makes an E line M by writing it, so no grant of M exists to be covered. `ecc_snoop` hits `cover_srsp_poison`, and `mig_tt_full_victim` hits `cover_victim_l1_data`, now written for a line held in M that the victim move renames and that its core later writes back under the new name |
| The Murphi models run cut-down configurations without their liveness properties | rumur's liveness pass cannot end within five minutes on this machine, so both models check safety and deadlock only, and a move that stays open while agents keep retrying is not found. The message model leaves out I/O reads, a two-line page, TLB refills, a second or victim move and the replay queue, and the pipeline model leaves out SRRIP state, I/O requests, more than one core, TT lookups, partition checks, ECC and data queue pressure (`doc/protocol_models.rst`). Two deliberate model bugs, an I/O request held instead of retried and a drain that ignores the writeback buffer, survive a full search in `make model-mutants` |
| The testbench's model keeps some `MIGRATE` outcomes, and the owner of some victim moves, open until a completion | the engine decides `BUSY_PAGE`, `NO_VICTIM` and the need for a victim move from the translation-table set when it accepts the command, and takes the set again for that command after each of its victim moves has completed, so a `MIGRATE` accepted in between can take the freed entry and the first one then needs another victim move. The ports show these takes and the events that change the set (the end of RELEASE and the hand-over of a completion) only as windows. Where a window overlaps a take, the model allows each outcome that the specification gives for either order. When the victim moves of two open `MIGRATE` commands may pick the same page, a SnpRename or Retry of that page is kept with both until a completion names the owner (`VICTIM_MOVED` with its tag, or another status of the other command) or the context in the SnpRename's `snp_tag` rules one out, and the owner's outcomes are not narrowed in that time. `mig_random` prints how many outcomes and victim owners were left open. A command's context is learned only from a SnpRename whose owner is settled, and a SnpRename whose page only a victim move of a command of another known context may move is reported as having no page move, even where an exchange with a victim move whose owner is still open would fit (not seen in any run). The model opens a second victim move only when software reads the first one's completion, so a hold or Retry of the second victim's page between the hand-over and that read would be reported as a mismatch. A TtLookup Retry of a page that only such an open victim move may be moving is accepted without deciding the victim, so a Retry of a page whose victim move then does not take place is not caught. The sequence that failed seed 7 under the team simulator before (tags 5b and 5c, whose victim moves could both take page 19d9a) is not reached by that seed on this model, whose state the test uses to pick its pages, so this handling was exercised only by the like cases of other runs (66 open owners in `make mig-2000`, up to 5 in the 120-move runs of seeds 1 to 9) |
| The top netlist's gate-level run only just fits the machine, and only with a plainer model of the flops without reset | the top netlist keeps `tsp_slice` as one module of 531,621 cells, but the simulator builds each of its 16 instances apart (`tools/README.rst`). `make gl-top` took 11.6 GiB over the simulator's two processes, each within 11 MB of the run's 12 GiB limit of virtual memory, and the machine's free memory fell to 1.0 GiB beside the other jobs, so the run needs about 12 GiB free and fails again if the netlist grows. One run of the same setup was killed by the machine's out-of-memory killer when another job needed memory. The run fits only with `dff.v`, the ASAP7 platform's plain model of the flops without reset, in place of the library's UDP model: with the library's model every start of the simulator ran out of memory, on one thread and on its default threads (9.4 and 9.3 GiB resident at the end). Every such flop is clocked by `clk_i`, which is known after time 0, so both models give the same values, but the library's model of these flops is not run at the top level |
| The specification gives no bound on the wait of an I/O burst to a page that software keeps moving | an I/O request that meets a filter entry is retried once the page's translation-table entry stops moving, and a `MIGRATE` queued behind busy contexts can move the page again before the retry lands. `mig_io_moving` (three contexts held in RETIRE, each next `MIGRATE` of the page queued behind them, 20 moves) sees its 4-beat read complete after one move of the page and its write after two, on seeds 1 and 2 under both simulators, within the test's bound of two moves, which is not a figure of the specification. `mig_io_moving_8` runs the same with 8-beat bursts, whose read waits through six moves of the page and whose write through seven, on seeds 1 and 2 under both simulators. It checks their data and reports these counts without a bound |
| A gate-level run from unknown values starts some register bits known | synthesis removes register bits that never change, 12,157 in the top, 11,600 in the layout slice, 127 in the engine and 130 in the translation table, and takes a bit that no reset sets at the one value that is ever written to it. Such a bit starts unknown in the RTL but is a constant in the netlist, so the gate-level runs cannot show an unknown value that comes from it |
| The gate-level runs leave out what needs the inside of a block | the translation table bench plants no ECC errors at gate level, because that needs the RAM backdoor, and it reads the order of service from the flops of the R stage, so its check of one access per cycle cannot fail there. The engine bench does not count how long a victim move waits for a retiring move, which needs the context phases. The slice smoke bench leaves out its ECC error injection and its count of replay paths |
| The engine bench's budget case takes 415 cycles at the reset rate (limit 400) | its slice models answer every operation after 10 cycles, later than the slices, which end the same move in 381 to 385 cycles in `mig_bandwidth` and `mig_bandwidth_sat`. The case is listed as a known issue in its test list |
| The layouts and proofs of the units changed in this revision were not made again | the table of layouts and proofs above was made on the RTL before the issue cycle's checks were taken a cycle ahead, before the tag row forward and bypass, the split of the translation table, engine and I/O bridge, the engine's `BAD_ARG` fix and the victim color fix. `tsp_slice_arb`, `tsp_page_filter`, `tsp_slice_ingress`, `tsp_wbb`, `tsp_tag_array`, `tsp_slice_pipe_tag`, `tsp_tt` and `tsp_mig_engine` changed since and were not laid out or proved again, so their rows describe the earlier RTL |
| The order of an older response ahead of a younger operation's snoop of the same set holds only by a margin of the pipeline latencies | with the tag row bypass a younger operation of a set reaches T3 two cycles before the older one's response enters egress at E. Its first snoop takes two cycles from T3 to egress through the MSHR or writeback buffer FIFO and the snoop engine's FIFO, and egress takes a snoop behind a response of the same cycle, so the response still goes first. This holds while `DATA_RD_LATENCY` is at most three and neither FIFO passes a word through in the cycle it is written, which no assertion checks. The slice bench checks in every case that a response leaves DN ahead of a later snoop of its line to the same core, and `order_margin` reaches the exact margin, with snoops that enter egress in the cycle of the older response and leave DN one cycle after it (seeds 1 and 2). The bench ties a snoop to its request through the reference model, so a snoop of a case that runs without the model, or of a set outside the model's exact tracking, is counted and not checked |
| Some cases of the issue checks taken a cycle ahead are covered only in part | a completion or replay that enters an empty candidate stage is checked in its first cycle instead of a cycle ahead, which costs that cycle. The replay stage never holds two replays of one set, so `issue_replay_pop` reaches the correction of a replacing replay for its filter match and its room but never for the popped op's set. `issue_credit_pop` checks that a waiting head issues in the first cycle the credit allows only while the request class alone waits. A SnpRename can wait behind Retries that were queued before its rename was taken. `issue_same_edge` reaches the correction of an ended entry with old-name reads after their core's fence, which the protocol does not produce. The arbiter's direct-check assertion shares the set-hazard function with the check taken ahead, so it is not fully independent of it |
| `tsp_page_filter.sv` (859 lines) is past the file size of about 600 lines of logic | the filter's check and victim exclusion were split out (`tsp_filter_check.sv`, `tsp_filter_exclude.sv`), but the rest was not split further. The slice arbiter (`tsp_slice_arb.sv`, 574 lines) keeps the class checks and the round robin, and its candidate stage, reservation counts, room checks and set hazard are separate modules (`tsp_arb_stage`, `tsp_arb_held`, `tsp_arb_room`, `tsp_arb_set_hazard`) |
| Some migration and reset checks leave a window untested | `mig_victim_edge` pushes a `MIGRATE` that needs a victim in every cycle from 12 before to 8 after the one in which the completion of the victim's previous move raises `irq_o`, and on seeds 1 and 2 under both simulators every run moved the victim after that completion. The engine accepts a command some cycles after its push, and that delay is not seen at the ports, so the sweep aims at the completion edge only through this margin. `mig_busy_edge` sweeps a `MIGRATE` of the page itself across the same completion and checks that no push made after `irq_o` rose gets `BUSY_PAGE`. On seeds 1 and 2 under both simulators, a push that landed 4 or more cycles before the completion's `irq_o` got `BUSY_PAGE` and a later one moved the page. The model accepts either outcome in that window. `reset_wr_open` resets with 15 or 16 memory writes waiting for their B on the four ports, and no read after the reset returned stale data. The testbench memory takes a write's data when both AW and W have arrived, so no write with its AW taken and its W not yet taken at the reset was forced. The scoreboard accepts either Retry or a color for a TtLookup of a moving page, except in `mig_victim_marked` |
| A known issue of the top test list cannot be marked for one simulator, and the team simulator's draws depend on the order of the bench's processes | a seed that fails under one simulator is listed for both and reported as passing under the other. Adding an initial block ahead of the test's initial block in `tb_top` changes the team simulator's random draws, so unrelated edits to the bench can shift `hit_rate`'s set orders |
| A poisoned word with one more bit error can lose its poison | poison is two flipped check bits, so a third flip decodes as a single error |
| Occupancy counters drift after an uncorrectable tag error whose flipped bits include a lost way's valid bit or partition field | the slice lowers the counters of a lost way from its entry as read, without correction, as `doc/interface.rst` specifies, because nothing else records that way's valid bit and partition. The slice tests `ecc_tag_busy` and `ecc_tag_occ` flip only bits of the tag field, so no test reaches the drifting case |
| In the layout slice, lost ways are lowered in the color of the line looked up | the color monitor takes one color for every lost way of a pass, the color of the op's line, as `doc/interface.rst` gives it (the set's color). With 256 sets two of the four local color bits lie in the tag, so a lost way of another color lowers the wrong color counter. The partition counters take each way's own field. `ecc_tag_busy` and `ecc_tag_occ` are not in the layout list, so no test reaches the case |
| The fence rule of the page filter is proved only to depth 15 | the task `fence_bmc` of `make formal` checks, to depth 15, that every counted RenameAck finds its context's S entry with its SnpRename sent and that no fence is counted twice, so a retiring entry never ends early. Unbounded proofs of it (k-induction and PDR, on the full and on a reduced unit) had not ended after about 30 minutes, and depth 20 after 9. On this revision it passed in 271 s in `make check` beside the other steps. That a fence has no older old-name request of its core behind it follows from its place in the request class and is checked by the Murphi models and `mig_fence_order`, not by a proof of the RTL |
| The replay queue's proof leaves its payload out | the payload is in a register-file RAM that the prover does not read; the simulation run of the same properties checks it |
