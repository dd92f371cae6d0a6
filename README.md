# Transept-LLC

Transept-LLC is a 16 MB, 16-slice, 16-way shared last-level cache for a 16-core SoC, written in SystemVerilog.
It keeps an inclusive MESI directory, partitions its capacity by page color (256 colors, 16 partitions), and is built to relocate pages between slices by shadow addressing without copying them in memory.
The target is ASAP7 at 384 MHz on one clock.

```
              16 x mesh port (REQ in, SRSP in, DN out)
     +----------------------------------------------------------+
     | tsp_slice x 16                                           |
     |  ingress -> arbiter -> tag pipe -> data pipe -> egress   |
     |  MSHR, writeback buffer, snoop engine, replay queue,     |
     |  SRRIP and partition check, color monitor                |
     +----+--------------+------------------------+-------------+
          | 4 slices     | TtLookup               | I/O line requests
     +----+---------+  +-+----------------+  +----+-------------+
     | tsp_mem_     |  | tsp_tt           |--| tsp_io_bridge    |-- AXI4 slave
     | master x 4   |  | 8,192 entries    |  +------------------+
     | AXI4 master  |  +------------------+  | tsp_ctrl         |-- APB4, irq
     +--------------+                        +------------------+
```

## Features

- 16 slices of 1,024 sets x 16 ways with 64-byte lines, one in-order pipeline per slice.
- Inclusive MESI directory with a 16-bit sharer vector and an exact owner, snoops with acknowledgement counting, back-invalidation of evicted lines.
- 32 MSHRs and a 32-entry writeback buffer per slice, a replay queue that keeps each set's requests in order.
- SRRIP replacement whose decisions depend only on the order of a set's requests.
- Partition check of every read and I/O request against a 256-bit color mask per partition.
- SECDED on every tag way and every 64-bit data word, with poison carried through the arrays, the mesh and memory.
- Four AXI4 memory masters that rebuild the physical address from the shadow bits.
- An I/O-coherent AXI4 slave port translated through an 8,192-entry translation table.
- An APB4 register file with fault log, interrupts, counters, command and completion queues.
- Per-color hit, miss, usage and occupancy counters with epoch snapshots.

Page migration, the in-flight page filter, the hot-page tracker and the placement advisor are specified but not built yet; see the known issues.

## Repository

| Folder | Content |
| --- | --- |
| `rtl/` | RTL, packages, file lists (`tsp_llc.f`, `tsp_slice.f`), the register header `rtl/include/tsp_llc_regs.h` |
| `dv/` | testbenches: unit benches, the slice testbench, the top-level testbench with its reference model, mutants |
| `doc/` | interface specification, microarchitecture, design review, protocol models |
| `model/` | Murphi models of the protocol and of the slice pipeline |
| `formal/` | formal proofs |
| `syn/` | timing constraints |
| `tools/` | commands of the team's simulator, synthesis, router and equivalence tools, see `tools/README.rst` |

## Building and testing

The test command, which CI runs, is:

```
make lint elab formal mutants test
```

`make lint` runs Verilator and slang on the full design and on the layout slice.
`make elab` checks the elaboration of the whole design in synthesis for latches, loops and undriven or multiply driven nets.
`make test` runs every bench under Verilator and under the team simulator, and ends with a line of passed and failed runs.
`make formal` runs the SymbiYosys proofs of `doc/formal.rst` and the simulation runs of their assertions.
`make mutants` applies the deliberate test bugs of `dv/mutants/mutants.tsv` to copies and checks that their tests catch them.
`make model` runs the Murphi models, and `make synth-slice` and `make synth` run synthesis; these three are outside CI.
The tools behind each step are listed in `tools/README.rst`.

## Measured results

The figures below were measured on the listed make target.
The hit figures are defined on read hits that need no snoop.

| Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| Read hits per cycle per slice, spread over all sets | at least 0.9 | 1.000 | `make test` (slice bench, `measure`) |
| First data after REQ acceptance, read hit | at most 12 cycles | 8 cycles | `make test` (slice bench `measure`, top bench `hit_rate`) |
| Snooping read hit, first data, hop latency 1 | reported only | 32.3 average, 37 most | `make test` (top bench, `hit_rate`) |
| Reads in flight per AXI port, streaming misses | at least 58 | 59 most, 55.5 average | `make test` (top bench, `mem_stream`) |
| Isolation, victim accesses that differ with 15 aggressors | 0 | 0 of 240 | `make test` (top bench, `isolation`) |
| Worst setup slack, layout slice, ASAP7 slow corner, 2.60 ns | 0 or more | +139.5 ps after synthesis | `make synth-slice` |
| Message model, states explored without error | within 5 minutes | 6,103,070 in 167 s | `make model` |
| Pipeline model, states explored without error | within 5 minutes | 2,202,358 in 147 s | `make model` |

## Known issues

| Issue | Reason |
| --- | --- |
| Top-level test `hit_rate` fails: 0.802 lookups per cycle in the lowest slice and first data up to 21 cycles under load | the 14 reading cores offer at most 0.875 requests per slice per cycle, so the stimulus cannot show 0.9; whether the slice itself also falls short under this mix is not known yet (the slice bench measures 1.000 with every slice fed each cycle) |
| Slice test `random_rd_err` fails, seeds 1 to 3, in both slice configurations | the test plans a memory read error for a line while an earlier miss of that line is already looked up, so the reference model expects data for a miss whose read then fails; a testbench race, the slice's responses are right |
| A read hit keeps its set busy through T1 to E even when it writes no data | the architecture only needs the set busy until its tag and data writes reach the SRAM; the stricter rule costs throughput on a stream to few sets |
| Page migration, the in-flight page filter and hold buffer, the hot-page tracker and the placement advisor are not built | specified in `doc/architecture.rst`; the migration class of each slice is arbitrated but tied off, `MIGRATE` and `ADVISE` complete with `UNSUPPORTED` |
| The 20 top-level page migration tests (`mig_*` in `dv/tests/tests.list`) fail as known issues, among them those of design review rows 1, 2, 5, 7, 9, 11 (warm destination) and 14 | `MIGRATE` completes with `UNSUPPORTED` until the migration engine and the slices' migration class are merged; each test stops at that completion |
| The Murphi models run cut-down configurations | I/O reads, two-line pages, WriteBack in the pipeline model and SRRIP state are left out to stay within five minutes (`doc/protocol_models.rst`) |
| Full-size timing is not closed | the last full-top synthesis, before the latest slice fixes, missed 2.60 ns by 555 ps at the data array's macro enables; a full-size data array alone misses by 1,883 ps on the macro chip-enable decode |
| `make pnr`, equivalence of the netlist and the gate-level test are not run | layout has not started |
| Line and branch coverage is not measured in CI | the coverage target is not written yet |
| `FAULT_LOST` can undercount | a slice reports at most one dropped fault record per cycle to the control block |
| The writeback buffer's `AllocUniqueLine_A` is stricter than its lookup | a line can be allocated again while its old entry waits one cycle to retire; the data is right, the assertion can fire (found by formal, the testbench avoids the case) |
| A poisoned word with one more bit error can lose its poison | poison is two flipped check bits, so a third flip decodes as a single error |
| An uncorrectable tag error on a busy way can break that MSHR's ownership, and invalidated ways do not lower the occupancy counters | double faults are not handled |
| The translation table has no ECC | no fault kind is defined for it |
| The fill buffer, the writeback data and the replay payloads are held in flops | area, not behaviour |
