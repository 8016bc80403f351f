# Chios-PF

Chios-PF is an L1 data prefetch subsystem in SystemVerilog for an 8-wide-commit RV64 out-of-order core.
It is placed beside the L1 data cache and runs on the cache clock (533 MHz in the ASAP7 reference flow).
An instruction-correlation engine learns from the commit stream which load produces the address of a missing load, and when the producer's line is filled it computes the consumer's address in a short chain of integer operations.
Stride, stream and spatial engines sit beside it under one throttling arbiter, and one queue filters, translates and issues every request.

```
 commit port (8 lanes)      demand port (2)        fill snoop         feedback, DRAM pressure
        |                      |      |                 |                    |
        v                      v      |                 v                    |
 +---------------+   +--------------+ |   +------------------+               |
 | commit ingest |-->| sample table | |   |  data extractor  |<--+           |
 +---------------+   | + classifier | |   +------------------+   |           |
   |    |    |       +--------------+ |     |        ^            |           |
   |    |    v               |        |     v        |            |           |
   |    | +-------------+    |        |  +----------------+  +---------+      |
   |    | | correlation |<---+        |  | chain executor |  | tracker |      |
   |    | |  detector   |             |  |  (4 contexts)  |  +---------+      |
   |    | +-------------+             |  +----------------+       ^           |
   |    |       |                     |     |        ^            |           |
   |    v       v                     |     |        |            |           |
   | +--------+ +-------------------+ |     |   +-------------------+         |
   | | source |-| correlation table |-+-----+---|  (lookups)        |         |
   | | pred.  | +-------------------+ |     v                                 v
   | +--------+                       |  +-----------------------------------------+
   |                                  +->| stride/stream, spatial -> arbiter       |
   |                                     +-----------------------------------------+
   |                                                         |
   |                                                         v
   |                          +------------------------------------------------+
   +------------------------->| prefetch queue: checks, filter, DTLB, windows  |--> DTLB probe
                              +------------------------------------------------+--> prefetch request
                                          APB3 registers and event counters
```

## Features

- Commit ingest of up to 8 records a cycle with no ready, instruction classification with RV64 W-form and shift rules, cPC and PC-tag hashing, an 8-entry ASID map with 3-bit context tags, the committed integer register file, and trap, flush, context-switch and privilege-change ordering by lane.
- Sample table and classifier with per-level demand misses and prefetch hits, epoch decay, target and friendly-producer selection by multiplication, and an 8-entry candidate table with use counts, learned PC tags and alias marks.
- Correlation detector with a 64-record FIFO banked by commit lane, a node table with ancestor masks, a produce map over the 31 writable registers, overwrite invalidation, four records drained a cycle, and one edge recorded a cycle.
- Correlation table of CT_ENTRIES entries (4-way), two successor slots with counters, confidence with probation, a late counter per entry that holds back the demand-beat triggers of an entry whose requests come too late, alias protection, context tags and privilege.
- Source predictor (8 entries) loaded from the committed register file, learning from the two lowest matching commit lanes a cycle.
- Data extractor for demand beats, hop continuations and friendly-producer prefetch fills, with two line buffers back-pressured by the start queue, the 16-entry offset histogram and its 0.1 threshold, width and sign, and poison.
- Chain executor with an 8-entry start queue and four contexts, each with a two-stage 64-bit ALU, and a 13-operation budget per trigger split at forks.
- Stride and stream engine, spatial-region engine, and an arbiter with accuracy, DRAM-pressure throttling and demotion per requester ID (the baseline engines, and the correlation engine by trigger kind), a 16-entry shadow filter that keeps a requester at the lowest class silent until its sampled candidates prove useful, and programmable priorities per engine.
- Prefetch queue of 16 entries with the Sv48 canonical check, context and privilege checks, the page-cross policy, virtual and physical duplicate filters, the recent-line and demand-line filters matched beside the DTLB probe, late verdicts, cacheable windows, the request port with a cancel bit and a 3-bit requester ID, and the issued-prefetch tracker.
- APB3 registers and 36 event counters, one for every drop reason. The C header is `sw/include/cpf_regs.h`.

The specification is `doc/interface.rst`, the design is described in `doc/microarchitecture.rst`, the test plan is `doc/verification.rst` and the trace testbench is described in `doc/testbench.rst`.
The design review findings and the tests that cover them are in `doc/design_review.rst`.

## Layout

| folder | content |
| --- | --- |
| `rtl/` | the design, `cpf_top.f` (shipped build) and the Verilator lint waivers |
| `dv/chk/` | bound checker modules with the concurrent assertions, `cpf_chk.f` |
| `dv/tb/` | the trace-driven and the directed top-level testbenches, the port monitor and the reference model's DPI module |
| `dv/model/` | the C reference model |
| `dv/unit/` | unit testbenches of the correlation detector and the chain executor |
| `dv/tests/cases/` | the C kernels with their start-up code and linker script |
| `formal/` | SymbiYosys proofs |
| `sw/include/` | register header |
| `syn/` | OpenROAD flow configuration and SDC, the synthesis and layout scripts and the layout report check |
| `mk/` | make fragments included by the `Makefile` |

## Commands

| command | what it does |
| --- | --- |
| `make trace KERNEL=csr_spmv` | builds one kernel, runs it on Spike and converts the commit log into a trace |
| `make test` | runs every unit and top-level test and prints the four targets (`COVERAGE=1` runs them on the coverage builds and keeps their coverage data) |
| `make test TEST=top_trace KERNEL=bfs SEED=7` | replays one trace through the subsystem (`NOISE=random_values` randomizes every loaded value, `CORR=0` disables the correlation engine) |
| `make test TEST=<name>` | runs one directed test or unit test |
| `make lint` | Verilator `-Wall` and slang on the default build and the sweep's extreme parameter sets |
| `make elab` | Yosys reads the design and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make mutants` | runs the mutant table `dv/mutants.tsv` (deliberate test bugs, each applied to a copy of the design) |
| `make formal` | SymbiYosys proofs |
| `make coverage` | line, branch and cover-point coverage (`COV_REUSE=1` reports from the runs of `make test COVERAGE=1` and runs again only those whose build has changed) |
| `make sweep` | repeats the directed tests and the trace replays at the parameter sets of `mk/sweep.mk` (each parameter around the default, and two corners) |
| `make synth` | synthesizes the design with the OpenROAD flow (ASAP7) and times the netlist at the slow corner, for the whole design and into each unit |
| `make gates` | runs the directed test `latency_demand` on the netlist of the last `make synth` (Verilator with the ASAP7 cell models of the flow), then starts the netlist with every flop and input at X in Icarus, drives reset and fails if a control output is unknown |
| `make pnr` | lays out each unit of `PNR_UNITS` with the OpenROAD flow (ASAP7, 533 MHz, slow and fast corners) and fails on negative setup or hold slack, a router DRC violation or an unrouted net |

CI runs `bash .ci/run`, which installs the tools it uses (the Debian packages `gcc-riscv64-unknown-elf`, `device-tree-compiler` and `ccache`, and the PyPI package `spike` 0.0.5.dev20, which ships the Spike binary and is the simulator used here) and then runs `make lint` beside `make elab`, `make test COVERAGE=1`, `make coverage COV_REUSE=1` and `make mutants`, with `make formal` beside them, and prints the result and time of each. The coverage report is therefore made from the same runs as the test results.

## Results

The four targets of the statement of work, measured by the trace replays of `make test TEST=top_trace` at seed 1 and the directed latency tests of `make test`, after a warm-up of at least 200,000 instructions per kernel:

| target | figure | measured | result |
| --- | --- | --- | --- |
| coverage: target-load demand misses removed by the correlation path, mean over the six kernels | at least 40% | 1.8% | missed |
| accuracy: correlation prefetches used before eviction | at least 60% | 45.1% of 3,846 requests | missed |
| noise: correlation requests per 1,000 committed instructions after 50,000, with `NOISE=random_values` | fewer than 1 | 0.188 (hash_chain, the worst kernel) | met |
| latency: fill to request of a three-operation chain with a DTLB hit | at most 12 cycles | demand beat 12, friendly-producer fill 12, hop 12 | met |

Per kernel, from the same runs (seed 1, measured region only):

| kernel | target misses off / on | coverage | correlation requests issued / used | accuracy | score against Spike | noise per 1,000 |
| --- | --- | --- | --- | --- | --- | --- |
| bfs | 17,137 / 17,137 | 0.0% | 0 / 0 | none issued | none issued | 0.003 |
| cond_gather | 14,228 / 12,767 | 10.3% | 1,558 / 1,527 | 98.0% | 99.5% | 0.000 |
| csr_spmv | 19,132 / 19,018 | 0.6% | 117 / 115 | 98.3% | 93.2% | 0.000 |
| hash_chain | 18,177 / 18,177 | 0.0% | 2 / 2 | 100.0% | 100.0% | 0.188 |
| linked_list | 13,000 / 13,000 | 0.0% | 0 / 0 | none issued | none issued | 0.000 |
| ptr_array | 49,990 / 49,970 | 0.0% | 2,169 / 89 | 4.1% | 11.8% | 0.000 |

Target loads are chosen from the trace alone (the non-strided load PCs with the most misses in a prefetch-free L1 model, at most four), so the runs with and without the correlation engine count the same loads. `doc/testbench.rst` explains the figure of each kernel.

| check | make target | result |
| --- | --- | --- |
| Verilator `-Wall` and slang `-Wextra` at five parameter sets | `make lint` | clean |
| Yosys: no latch, loop, undriven or multiply driven net | `make elab` | clean |
| unit, directed and trace tests | `make test` | 74 tests. The one test listed as a known issue, the cond_gather replay, fails only at the sweep set 4/64/16. In the last CI run 73 passed and the model self-test failed on a make rule missing for coverage runs (`make test COVERAGE=1`), and after that fix it passes alone (211 checks). The test phase took 417 s |
| SymbiYosys proofs (18, see `doc/verification.rst`) | `make formal` | 18 passed, two of them bounded (the whole executor at depth 8, the queue at depth 10), in 436 s on three jobs beside the other CI targets |
| line and branch coverage of `rtl/`, and the cover points of the verification plan | `make coverage` | 97.8% of lines (986 of 1,008), 98.3% of branches (1,029 of 1,047), 13 of 13 cover points, from the runs of `make test COVERAGE=1` |
| synthesis of the whole design and slow-corner timing of the netlist, before placement | `make synth` | 436,702 cells, 56,140 um2, worst setup slack -271.9 ps, total negative slack -112,462 ps (before this revision: 604,619 cells, -1,190 ps, -3,602,336 ps), and the worst path into each unit in the table below. Measured on the design before the shared baseline blocks, the storage reductions and the shadow filter's timers, and not run again since |
| layout with the OpenROAD flow, unit by unit, 533 MHz, worst slack over the WC and BC corners | `make pnr` | `cpf_arbiter`: 9,545 cells, setup +81.9 ps, hold +18.2 ps, 10,549 nets routed, no DRC violation. `cpf_regs`: 21,356 cells, setup +481.4 ps, hold +26.0 ps, 21,819 nets routed, no DRC violation. `cpf_spatial`, laid out from the design before the shared baseline blocks: 21,584 cells, setup +288.1 ps, hold +42.3 ps, 20,961 nets routed, no DRC violation. `cpf_pf_tracker`, laid out from the design before the requester IDs: 12,406 cells, setup +83.7 ps, hold +23.5 ps, every net routed, no DRC violation |
| gate-level checks of the netlist of `make synth`: the directed test `latency_demand` in Verilator with the ASAP7 cell models of the flow, and the reset from X in Icarus | `make gates` | reset from X passed (payload inputs stay at X, and the valid, select, ready and pressure inputs are driven idle when `rst_n` rises): `cpf_dtlb_req_valid_s10`, `cpf_l1_req_valid_s12`, `cpf_l1_req_cancel_s12`, `cpf_apb_pready_s0` and `cpf_apb_pslverr_s0` are known through reset and in the 16 cycles after it, and 0 at the end. `latency_demand` failed: the Verilator build of its testbench with the netlist was stopped unfinished after 33 minutes |
| mutants (the rows of `dv/mutants.tsv` for the units in CI, deliberate test bugs applied to copies) | `make mutants` | last CI run, eight copies at once: 28 rows, 21 killed by the single test of their row, rows 32 and 33 proved equivalent with eqy, rows 23 and 29 survived as the two waivers, in 2,822 s. The target failed on three rows: row 22 did not build because the out-of-memory killer stopped its compile, the unmodified directed suite that judges row 28 ran past the wall-clock limit of 1,200 s, and row 3 survived its test `latency_hop`. Row 3 now sits on the lane-valid register of the spatial table's second stage, and `spatial_replay` kills it (run on the built mutant copy, and it passes on the unmodified design). CI now builds at most one copy per 5 GB of memory (four on this machine) and allows an hour for a test run. A second run on a clean clone, with five copies at once, had killed rows 3 (by `spatial_replay`), 22 and 28 and proved rows 32 and 33 when this table was written, and had not finished |

The worst setup path into each unit, from the same `make synth` run (slow corner, before placement).
A path counts for the unit of its end point.
The flow dissolves `cpf_spatial` and `cpf_reset_sync` into the top level, so the spatial engine appears as its table and its replay, and its own registers count under `cpf_top` with the output ports.

| instance | worst setup slack (ps) | start point | end point |
| --- | --- | --- | --- |
| `u_arbiter` | +634.7 | `u_commit_ingest/u_context/current_ctx[2]` | `u_arbiter/arbiter_queue_candidate_s9[121]` |
| `u_chain_executor` | -271.9 | `u_chain_executor/g_context[1].u_context/state_q[0]` | `u_chain_executor/g_context[3].u_context/succ_q[24]` |
| `u_commit_ingest` | +577.1 | `u_commit_ingest/record_valid_s1[4]` | `u_commit_ingest/u_context/map_older_q[15]` |
| `u_corr_detector` | +210.6 | `u_corr_detector/u_build/valid_d1[3]` | `u_corr_detector/u_fifo/storage_q[855]` |
| `u_corr_table` | +266.5 | `u_commit_ingest/u_context/current_ctx[2]` | `u_corr_table/entry_probation_q[217]` |
| `u_data_extractor` | +65.2 | `u_commit_ingest/u_context/current_ctx[2]` | `u_data_extractor/buffer_old_q` |
| `u_pf_tracker` | +441.5 | `u_commit_ingest/u_context/current_ctx[2]` | `u_pf_tracker/flushed_backlog_q[4]` |
| `u_prefetch_queue` | +273.0 | `dtlb_cpf_rsp_s11[45]` | `u_prefetch_queue/u_events/events_regs_events[68]` |
| `u_regs` | +773.9 | `apb_cpf_paddr_s0[10]` | `u_regs/regs_apb_prdata_s0[14]` |
| `u_sample_table` | +234.9 | `u_sample_table/entry_total_q[91]` | `u_sample_table/entry_total_q[53]` |
| `u_source_predictor` | +73.3 | `u_commit_ingest/ingest_all_lane_s2[434]` | `u_source_predictor/confident_q[1]` |
| `u_spatial.u_spatial_replay` | +179.1 | `u_commit_ingest/u_context/current_ctx[2]` | `u_spatial.u_spatial_replay/work_valid_q` |
| `u_spatial.u_spatial_table` | +830.3 | `u_spatial.u_spatial_table/region_s2[14]` | `u_spatial.u_spatial_table/gen_tag_q[250]` |
| `u_stride_stream` | +280.0 | `u_commit_ingest/u_context/current_ctx[2]` | `u_stride_stream/u_stride_generator/work_q[93]` |
| `cpf_top` | +525.6 | `u_commit_ingest/u_context/current_ctx[2]` | `u_spatial.spatial_regs_events[86]` |

The parameter sweep was measured by `make sweep` and its per-set targets. The directed suite of 51 tests was run by the target of each set (`make sweep-cw8_ct64_ne8`) at the nine sets, three sets built at a time, each Verilator build on one compile job. That run was made on an earlier revision of the design, when five of the directed tests failed at every set and were listed in `dv/known_issues.txt` (`requester_throttle`, `shadow_recover`, `hop_hash_collision`, `hop_filter_collision` and `accuracy_l1_used`). They are no longer listed, and the directed columns have not been measured again on this design. The directed time is the wall-clock time from the start of the set's build to its last result.

The trace replays are the six kernels with the correlation engine on at seed 1, each checked by the port monitor and the reference model. They were run on this design by the replay target of each set (`make sweep-traces-cw4_ct8_ne8`), which builds only the trace testbench, with one build at a time on two compile jobs and two replays at a time, and from 8/8/16 to 8/32/16 the build of each set overlapped the replays of the set before. The replay time is the wall-clock time from the start of the set's build to its last result. The eight-core machine was shared with other builds and a layout run at a load average of 10 to 30, so these times are well above those of an idle machine (at 4/8/8, under the lightest load, the build took 350 s and the replays 35 to 159 s each). At the five sets that passed, the six replays of a set checked 36,741 to 47,955 requests against the model, and none was unpredicted. Sets marked not run were not reached in the time available. At the default set the replays belong to `make test` (results above) and were not run again by the sweep.

| `COMMIT_WIDTH` | `CT_ENTRIES` | `NODE_ENTRIES` | directed passed / failed | known issues among the failed | directed time | trace replays passed / failed | replay time | result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| 8 | 64 | 16 | 46 / 5 | 5 | 2,178 s | not run | none | directed passed, replays not run |
| 8 | 8 | 16 | 46 / 5 | 5 | 2,243 s | 6 / 0 | 1,950 s | passed |
| 8 | 32 | 16 | 46 / 5 | 5 | 2,059 s | 6 / 0 | 1,204 s | passed |
| 8 | 128 | 16 | 46 / 5 | 5 | 2,708 s | not run | none | directed passed, replays not run |
| 8 | 64 | 8 | 46 / 5 | 5 | 2,258 s | 6 / 0 | 2,512 s | passed |
| 8 | 64 | 32 | 46 / 5 | 5 | 2,497 s | not run | none | directed passed, replays not run |
| 4 | 64 | 16 | 46 / 5 | 5 | 2,460 s | 5 / 1 | 617 s | failed (cond_gather, four friendly-producer requests the model did not predict, listed as a known issue) |
| 4 | 8 | 8 | 46 / 5 | 5 | 1,601 s | 6 / 0 | 613 s | passed |
| 8 | 128 | 32 | 46 / 5 | 5 | 2,735 s | 6 / 0 | 2,245 s | passed |

In the directed runs, four sets (8/64/16, 8/32/16, 8/128/16 and 8/64/32) were run before the reference model kept use counts as ranges and were not run again with it. The small-table layout of `sp_replacement` applies only at `CT_ENTRIES` 8, so it does not change them. The first runs of 8/8/16, 8/64/8 and 4/8/8 failed, and the rows give their second runs. `sp_replacement` could not place its twelve producers in an eight-entry table, and then, with the first layout for small tables, gave two PCs one cPC. `dr1_asid` at `NODE_ENTRIES` 8 saw a request of the second ASID that the model did not predict, because the model had spent the candidate's 15 uses under the first ASID (15 trees recorded, 84 triggers busy) while the block, busy longer after each eight-node tree, had recorded 12 trees with 388 triggers busy and still trained the second ASID.

## Known issues

Failing tests are listed in `dv/known_issues.txt`, which `make test` reads so that they do not fail CI.
Every missed target and every missing feature is listed here.

- The coverage and accuracy targets are missed (figures above). The best figures over every measured round are 2.7% coverage (the design before the shadow filter counted only timely misses) and 50.1% accuracy (the design before the requester IDs, with 2.3% coverage and 1.27 noise). Four rounds of design changes have now been measured. In the fourth, a shadow use counts only a demand miss that comes after the line could have been filled and within about 512 demand misses of the candidate, because most correlation requests on ptr_array, hash_chain and csr_spmv found their line already in the L1 while hits on those lines counted as shadow uses. Accuracy rose from 25.7% to 45.1% and noise fell from 0.889 to 0.188, but coverage fell from 2.7% to 1.8%, because the friendly-producer requester of hash_chain (about a quarter of its issued lines used) now stays at LOW. On ptr_array that requester still rises out of LOW (15 times in the run, counted by a probe bound to the arbiter that is not part of the testbench, with 734 uses of its 1,579 shadow entries) while 2,079 of the 2,169 correlation requests found their line already in the L1 or in flight, so its candidates reach the arbiter in time but its requests do not leave in time. Where they are held (the queue, which is full 48,516 times, or the request port, which waits for a free L1 MSHR) was not measured. The kernel analysis of `doc/testbench.rst` gives the cause per kernel where it is known. Measured on the design before this change, the requests of ptr_array and csr_spmv that were not used were nearly all for lines that the target load had read shortly before (`dv/scripts/trace_summary.py --score-split`), so the chains that friendly-producer fills start finish after the core. Either the stride prefetches of `p` and `col` do not run far enough ahead, or the chains behind them wait in the queue and the line buffers, and which of the two was not measured.
- The reference model accepts more than one outcome where the block's timing is not visible at the ports, and so checks less there. Every trace replay and directed test passes its scoreboard at seed 1 at the default parameters, and `dv/known_issues.txt` lists only the cond_gather replay of the sweep at 4/64/16 (below), but the replays of csr_spmv, hash_chain and ptr_array now issue far fewer correlation requests than before the shadow rule, so they check less of the correlation path. The model is looser than the specification in these places:
  - It never knows that a late counter is saturated, so it does not check that `EV_LATE_HELD` holds a start.
  - It allows a LOW requester to rise after 16 of its candidates instead of the inserts the block made, and it does not see feedback between a rise and the requester's first issue.
  - It counts any demand access to a sampled line as a shadow use, while the block counts only a demand miss after the fill time and before the entry expires, so it cannot catch a requester that rises too early.
  - After a tree recorded while the detector may be busy, the entry's old level and friendly flag stay possible until a tree that both record, and a friendly trigger may take any word that qualified between its candidate and its issue.
  - Any probation candidate on a page that hits keeps a restore possible, and a probation turn is assumed possible whenever the lowest possible confidence is zero.
  - A hop candidate whose filter hash matches a translated entry or a recent issue gets a tracker entry that is allowed but not required.
  - A successor slot matches on cPC and PC tag only, where the specification also compares the operation, a tracker hit from another context is counted as `EV_CONTEXT` where the specification counts `EV_FLUSHED`, a demand lookup that matches two entries counts no probation (the specification is not clear there), and tracker entries may expire from 1,009 cycles, while the earliest expiry of the specification is 1,025.
- Timing at 533 MHz is not met by the whole design. `make synth` gives a worst setup slack of -271.9 ps at the slow corner before placement, from a chain context's state register to another context's successor register, after two attempts at the clock (the retiming of the last revision, and the restructured executor, extractor, table and detector of this one). Unit-level runs of the same flow met in every restructured unit (correlation table +33 ps, data extractor +212 ps, chain executor +133 ps, queue +200 ps, arbiter +103 ps, detector +188 ps, sample table +240 ps), so the remaining paths cross unit boundaries. The cells went from 604,619 to 436,702. By its end point the failing path belongs to the chain executor, but it leaves the executor for the correlation table's lookup and comes back. Every other unit has positive slack before placement, the smallest in the data extractor (+65.2 ps) and the source predictor (+73.3 ps), and seven of the fifteen worst paths per unit start at the current-context register of the commit ingest.
- Storage of tables and queues is 3,467.5 bytes against about 3.2 KB (3,190 in the budget column) including the demand-line filter, the shadow filter and the late counters (the storage table of `doc/microarchitecture.rst`, counted from field widths), after two attempts. The detector FIFO (rs2 kept in the immediate field), the start queue (no root index, one context tag and privilege for the queue) and the verdict FIFOs (one of 17 x 10 bits for both verdicts) were narrowed, and the shadow filter grew by 135 bits for its timers. The prefetch queue with its three filters is 117.9 bytes over its share, and the chain executor 95.1 bytes, and the verdict FIFO (21.25 bytes) has no share. A side table for the queue's triggers was tried and dropped, because all 16 entries can hold a trigger at once and the smaller table lost 747 triggers on ptr_array.
- The baseline engines now share their demand-lane registers, round-robin victim and trigger buffers with working and presented registers (`cpf_baseline_demand`, `cpf_baseline_victim`, `cpf_baseline_issue`), but the cells moved little in unit runs (stride and stream 28,685 to 27,901, spatial 21,070 to 21,297). The commit ingest keeps its committed register file (29,114 cells in the unit run), because every other form synthesized (a one-hot select, a binary index of the last writer, an inverted store) came out larger, and eight records a cycle need every bit to choose among eight lane values. The source predictor meets 533 MHz only because its inputs come straight from flops of the ingest. With the flow's default input delay on its own it misses by 295 ps.
- `make pnr` lays out the units one by one from one config and SDC, with the die sized by the unit's pins where they need more edge than the cells. Four units have been laid out and pass: `cpf_arbiter` and `cpf_regs` of this design, `cpf_spatial` of the design before the shared baseline blocks, and `cpf_pf_tracker` of the design before the requester IDs. The last run of `cpf_pf_tracker` on this design was stopped in detailed routing by the out-of-memory killer (6.1 GB) while eight other builds ran, and `cpf_stride_stream` had not finished. The other units, the four above 40,000 cells among them, have not been laid out, so the layout sign-off is not done. This is listed after two attempts at the layout.
- The gate-level checks of the layout sign-off are half done. The synthesized netlist leaves reset with every control output known when it is started from X in Icarus (`make gates`), and a run by hand without the reset pulse left four of the five at X, so the check does see a missing reset. The directed test `latency_demand` has not run on the netlist, because Verilator did not finish building the testbench with the 436,702-cell netlist. With inlining on, the build was still in Verilator's inlining pass after 24 minutes, and with inlining off, as `make gates` now builds it, the build was stopped after 33 minutes on a machine shared with other builds and a layout. The failure comes from the build time, not from the netlist, the cell models or an X in the design, and whether the netlist passes the test is not yet known.
- `make sweep` has run its trace replays on this design at six of the nine parameter sets. They passed at 4/8/8, 8/128/32, 8/8/16, 8/64/8 and 8/32/16. At 4/64/16 the cond_gather replay failed on four `REQ_CORR_FRIENDLY` requests within 13 cycles (from cycle 388,207, line 0x300eb95 first) that the reference model did not predict, and it is listed in `dv/known_issues.txt`. Whether the design or the model is wrong there has not been determined. The replays at 8/128/16 and 8/64/32 have not been run, and the sweep has not run them at the default set. The directed suite of the sweep was run at all nine sets on an earlier revision and not again on this design (table above). Over the six replays of a set the reference model recorded 3.5 to 7.2 times as many trees as the block (22,323 against 6,346 at 8/128/32, and 46,086 against 6,364 at 4/8/8), because a tree that it opens inside the detector's idle bound counts as uncertain. The replays at `NODE_ENTRIES` 8 therefore check the least of the correlation path. The replays at 8/8/16 and 8/32/16 gave the same requests and event counters on every kernel, so the kernels never meet a table replacement that an eight-entry table changes, and the table size is exercised only by the directed tests.
- Mutants: the last CI run of `make mutants` failed on three rows, for the causes given in the results above, and has not been run again since the fixes. Three rows (22, 28 and 30) still name the whole directed suite rather than their shortest test. Rows 32 and 33 (out-of-range loop bounds) are proved equivalent with eqy. Rows 23 (the reset value of the extractor's line-buffer order flop) and 29 (the queue's tracker check without a live DTLB response) are the two waivers, argued and not proved: the order flop is read only while both line buffers are valid, and every write that makes a buffer valid also loads it, and the tracker check result is used only with a DTLB hit of a live entry, where the original and the mutated check are equal. Two rows left the table earlier because their lines are gone.
- Formal: the whole-executor budget check is bounded at depth 8 because k-induction did not finish within ten minutes, and the queue check at depth 10. The sample table and the detector outside its FIFO have no proofs. The data extractor proof holds in a form that counts since reset rather than per start and does not check that the tracker entry is live.
- The arbiter's wait bound holds among requesters of equal priority only; priority between classes is strict.
- The specification does not fix the edge at which a spatial pattern written at a generation's eviction becomes visible to a trigger, and the reference model accepts either footprint within four cycles.
- The specification bounds the time in which the detector becomes idle after a tree closes, instead of fixing it, so a trigger inside the bound may open a tree or be counted busy. The reference model accepts both, keeping each candidate's use count as a range. A tree it opens inside the bound is uncertain, and its requests are allowed but not required, so the model checks less of the correlation path in loops whose trees follow each other. The bound itself is checked only through the use counts, because `EV_TRIGGER_BUSY` is not compared.
- The tracker checker's age assertion fires when `tracker_age` is lowered while an entry is live, which the specification allows, so the directed tests do not lower it with entries live.
- The detector unit testbench runs three of the six combinations of `NODE_ENTRIES` and `COMMIT_WIDTH` (8, 16 and 32 nodes at width 8, and 16 nodes at width 4).
- CI takes about an hour, not half an hour. The last full run of `.ci/run` on this eight-core machine took 3,996 s while a layout ran beside it: `make elab` 21 s, `make lint` 80 s, `make test COVERAGE=1` 1,092 s (the trace kernels, the coverage builds and the 74 tests), `make coverage COV_REUSE=1` 2 s, `make formal` 436 s beside them, and `make mutants` 2,822 s. That run failed in `make test`, where the model self-test had no rule for coverage runs and one self-test case was broken by the detector's idle rule, and in `make mutants` (see above). Both causes were fixed afterwards, and the self-test passes alone, but the full run was not repeated. `make mutants` is most of the time, because each of its 19 top-level rows and the unmodified design build the directed testbench again.
