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
- Prefetch queue of 16 entries with the Sv48 canonical check, context and privilege checks, the page-cross policy, virtual and physical duplicate filters, the recent-line and demand-line filters matched beside the DTLB probe, late verdicts, a watch on the demand accesses that drops a waiting correlation entry, or cancels its presented request, once the core asks for its line, cacheable windows, the request port with a cancel bit and a 3-bit requester ID, and the issued-prefetch tracker.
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
| `make synth` | synthesizes the design with the OpenROAD flow (ASAP7), counts the cells and flops of each unit and times the netlist at the slow corner, for the whole design and into each unit |
| `make gates` | runs the top-level test `cpf_tb_gates_demand` (a gather loop trained through the commit port, then one demand beat, with the request's line, requester and fill-to-request latency checked against values computed from the stimulus and the 12-cycle limit) on the RTL in Verilator and on the netlist of the last `make synth` in Icarus with the ASAP7 cell models of the flow, and fails unless both pass with the same request and latency. It then starts the netlist with every flop and input at X in Icarus, drives reset and fails if a control output is unknown |
| `make pnr` | lays out each unit of `PNR_UNITS` with the OpenROAD flow (ASAP7, 533 MHz, slow and fast corners) and fails on negative setup or hold slack, a router DRC violation or an unrouted net |

CI runs `bash .ci/run`, which installs the tools it uses (the Debian packages `gcc-riscv64-unknown-elf`, `device-tree-compiler` and `ccache`, and the PyPI package `spike` 0.0.5.dev20, which ships the Spike binary and is the simulator used here) and then runs `make lint` beside `make elab`, `make test COVERAGE=1`, `make coverage COV_REUSE=1` and `make mutants`, with `make formal` beside them, and prints the result and time of each. The coverage report is therefore made from the same runs as the test results. The last full run, on a clean clone on this eight-core machine while a synthesis and a layout ran beside it, took 1,305 s: `make elab` 17 s, `make lint` 56 s beside it, `make test COVERAGE=1` 674 s, `make coverage COV_REUSE=1` 3 s, `make mutants` 572 s, and `make formal` 376 s beside the others. Each mutant copy's build (about 250 MB) is removed once its verdict is known, so a run holds at most one build per copy that runs at once. The tree of that run took 2.8 GB at its end.

## Results

The four targets of the statement of work, measured by the trace replays of `make test TEST=top_trace` at seed 1 and the directed latency tests of `make test`, after a warm-up of at least 200,000 instructions per kernel:

| target | figure | measured | result |
| --- | --- | --- | --- |
| coverage: target-load demand misses removed by the correlation path, mean over the six kernels | at least 40% | 16.7% | missed |
| accuracy: correlation prefetches used before eviction | at least 60% | 97.7% of 16,354 requests | met |
| noise: correlation requests per 1,000 committed instructions after 50,000, with `NOISE=random_values` | fewer than 1 | 0.250 (cond_gather, the worst kernel) | met |
| latency: fill to request of a three-operation chain with a DTLB hit | at most 12 cycles | demand beat 12, friendly-producer fill 12, hop 12 | met |

Per kernel, from the same runs (seed 1, measured region only):

| kernel | target misses off / on | coverage | correlation requests issued / used | accuracy | score against Spike | noise per 1,000 |
| --- | --- | --- | --- | --- | --- | --- |
| bfs | 17,137 / 17,137 | 0.0% | 0 / 0 | none issued | none issued | 0.003 |
| cond_gather | 14,228 / 2,932 | 79.4% | 11,686 / 11,386 | 97.4% | 99.8% | 0.250 |
| csr_spmv | 19,132 / 15,189 | 20.6% | 4,028 / 3,958 | 98.3% | 85.1% | 0.008 |
| hash_chain | 18,177 / 18,177 | 0.0% | 1 / 1 | 100.0% | 100.0% | 0.216 |
| linked_list | 13,000 / 13,000 | 0.0% | 0 / 0 | none issued | none issued | 0.000 |
| ptr_array | 49,990 / 49,802 | 0.4% | 639 / 626 | 98.0% | 100.0% | 0.000 |

Target loads are chosen from the trace alone (the non-strided load PCs with the most misses in a prefetch-free L1 model, at most four), so the runs with and without the correlation engine count the same loads. `doc/testbench.rst` explains the figure of each kernel.

| check | make target | result |
| --- | --- | --- |
| Verilator `-Wall` and slang `-Wextra` at five parameter sets | `make lint` | clean |
| Yosys: no latch, loop, undriven or multiply driven net | `make elab` | clean |
| unit, directed and trace tests | `make test` | 86 tests, 86 passed in the last CI run, none listed as a known issue. Of the six directed tests added since, `trigger_spent` fails, and `decode_classes` fails with the model's new bounds, both listed in Known issues. The tests ran for 416 s on eight jobs, after 258 s of coverage builds and kernel traces |
| SymbiYosys proofs (20, see `doc/verification.rst`) | `make formal` | 20 passed, two of them bounded (the whole executor at depth 8, the queue at depth 10), in 376 s on three jobs beside the other CI targets. The queue check is the longest proof (374 s) |
| line and branch coverage of `rtl/`, and the cover points of the verification plan | `make coverage` | 97.9% of lines (1,016 of 1,038), 98.4% of branches (1,038 of 1,055), 13 of 13 cover points, from the runs of `make test COVERAGE=1` |
| synthesis of the whole design and slow-corner timing of the netlist, before placement | `make synth` | 433,906 cells (43,267 flops), 55,892 um2, worst setup slack -45.9 ps, total negative slack -4,077 ps, the cells and flops of each unit in "Cells per unit" of the Chios-PF microarchitecture, and the worst path into each unit in the table below. The failing paths run from the DTLB response input to the queue's verdict FIFO. The run before it, on the design before the demanded-entry rule (the same design otherwise, with the chain executor's restructured path), had no negative setup slack: 430,397 cells, 43,125 flops, the smallest slack +58.7 ps into the source predictor |
| layout with the OpenROAD flow, unit by unit, 533 MHz, worst slack over the WC and BC corners | `make pnr` | `cpf_arbiter`: 9,545 cells, setup +81.9 ps, hold +18.2 ps, 10,549 nets routed, no DRC violation. `cpf_stride_stream`: 26,233 cells, setup +146.7 ps, hold +44.1 ps, 25,561 nets routed, no DRC violation. `cpf_pf_tracker`: 11,981 cells, setup +81.9 ps, hold +16.0 ps, 11,936 nets routed, no DRC violation. `cpf_spatial`: 22,430 cells, setup +238.3 ps, hold +36.2 ps, 21,787 nets routed, no DRC violation. `cpf_regs`, laid out before theta_cov's reset value changed from 128 to 32 (one constant): 21,356 cells, setup +481.4 ps, hold +26.0 ps, 21,819 nets routed, no DRC violation. None of these units changed in this revision otherwise. `cpf_sample_table` of this design failed: 27,089 cells, setup -0.6 ps (one endpoint), hold +38.2 ps, no DRC violation, and the check of routed nets failed because detailed routing reported 27,209 nets against the 27,196 of global routing |
| gate-level checks of the netlist of `make synth`: a top-level demand test on the RTL and on the netlist, and the reset from X in Icarus | `make gates` | passed on the 432,016-cell netlist of an earlier revision (before the chain executor's restructured path and the demanded-entry rule), in about 13 minutes, and not run on a netlist of this revision. The demand test trains for 777 cycles (three correlation edges written), and both the RTL and the netlist present the request for line `0x1202468` (requester 0, ASID `0x0011`, not cancelled) 12 cycles after the demand beat, the only request of the run. The netlist run took 361 s in Icarus, the compile included, and the RTL run 259 s, most of it the Verilator build. Reset from X passed (payload inputs stay at X, and the valid, select, ready and pressure inputs are driven idle when `rst_n` rises): `cpf_dtlb_req_valid_s10`, `cpf_l1_req_valid_s12`, `cpf_l1_req_cancel_s12`, `cpf_apb_pready_s0` and `cpf_apb_pslverr_s0` are known through reset and in the 16 cycles after it, and 0 at the end |
| mutants (the rows of `dv/mutants.tsv` for the units in CI, deliberate test bugs applied to copies) | `make mutants` | 28 rows, each judged by one directed or unit test or by eqy: 24 killed, rows 32 and 33 proved equivalent with eqy, rows 23 and 29 survived as the two waivers, in 572 s with eight copies at once |

The worst setup path into each unit, from the same `make synth` run (slow corner, before placement).
A path counts for the unit of its end point.
The flow keeps a module as its own level only above a minimum size, so `cpf_spatial`, `cpf_spatial_replay` and `cpf_reset_sync` are dissolved into the top level. The spatial engine appears as its table and its replay's issue block, and its own registers count under `cpf_top` with the output ports.

| instance | worst setup slack (ps) | start point | end point |
| --- | --- | --- | --- |
| `u_arbiter` | +555.6 | `u_commit_ingest/u_context/current_ctx[1]` | `u_arbiter/arbiter_queue_candidate_s9[0]` |
| `u_chain_executor` | +103.9 | `u_chain_executor/g_context[1].u_context/budget_q[0]` | `u_chain_executor/g_context[2].u_context/context_executor_lookup_s3[16]` |
| `u_commit_ingest` | +577.0 | `u_commit_ingest/record_valid_s1[4]` | `u_commit_ingest/u_context/map_older_q[15]` |
| `u_corr_detector` | +237.0 | `u_corr_detector/u_build/valid_d1[3]` | `u_corr_detector/u_fifo/count[4]` |
| `u_corr_table` | +292.5 | `u_commit_ingest/u_context/current_ctx[2]` | `u_corr_table/entry_probation_q[222]` |
| `u_data_extractor` | +67.7 | `u_commit_ingest/u_context/current_ctx[2]` | `u_data_extractor/buffer_old_q` |
| `u_pf_tracker` | +454.4 | `u_commit_ingest/u_context/current_ctx[1]` | `u_pf_tracker/flushed_backlog_q[3]` |
| `u_prefetch_queue` | -45.9 | `dtlb_cpf_rsp_s11[22]` | `u_prefetch_queue/u_verdict_fifo/storage_q[150]` |
| `u_regs` | +773.9 | `apb_cpf_paddr_s0[10]` | `u_regs/regs_apb_prdata_s0[14]` |
| `u_sample_table` | +234.9 | `u_sample_table/entry_total_q[91]` | `u_sample_table/entry_total_q[53]` |
| `u_source_predictor` | +73.4 | `u_commit_ingest/ingest_all_lane_s2[434]` | `u_source_predictor/confident_q[1]` |
| `u_spatial.u_spatial_replay.u_issue` | +345.3 | `u_commit_ingest/u_context/current_ctx[1]` | `u_spatial.u_spatial_replay.u_issue/issue_parent_work[73]` |
| `u_spatial.u_spatial_table` | +810.7 | `u_spatial.u_spatial_table/region_s2[13]` | `u_spatial.u_spatial_table/gen_valid_q[5]` |
| `u_stride_stream` | +266.3 | `u_commit_ingest/u_context/current_ctx[1]` | `u_stride_stream/stride_regs_events[87]` |
| `cpf_top` | +394.5 | `u_commit_ingest/u_context/current_ctx[1]` | `u_spatial.spatial_regs_events[85]` |

The parameter sweep below was run by the per-set targets of `make sweep` on the design and reference model of the previous revision of this README, before the demanded-entry rule, the friendly-producer fault rule and the theta_cov reset value of 32. It has not been run on this revision. The directed suite of that revision (53 tests) was run at each set by `make sweep-build-<set> SWEEP_TRACE_MODES=` and `make sweep-directed-<set>`, and the trace replays (the six kernels with the correlation engine on at seed 1, each checked by the port monitor and the reference model) by `make sweep-traces-<set>`, on the eight-core machine while other builds shared it (load average 12 to 35), so the times are not comparable between sets. The directed time adds the set's Verilator build and the run time of each test, and the replay time adds the run time of the six replays, without the trace testbench build.

| `COMMIT_WIDTH` | `CT_ENTRIES` | `NODE_ENTRIES` | directed passed / failed | directed time | trace replays passed / failed | replay time | requests checked by the model | result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| 8 | 64 | 16 | 53 / 0 | 173 s | 6 / 0 | 906 s | 43,889 | passed |
| 8 | 8 | 16 | 53 / 0 | 149 s | 6 / 0 | 484 s | 43,889 | passed |
| 8 | 32 | 16 | 53 / 0 | 169 s | 6 / 0 | 751 s | 43,889 | passed |
| 8 | 128 | 16 | 53 / 0 | 256 s | 6 / 0 | 1,355 s | 43,889 | passed |
| 8 | 64 | 8 | 53 / 0 | 181 s | 6 / 0 | 751 s | 47,955 | passed |
| 8 | 64 | 32 | 53 / 0 | 369 s | 6 / 0 | 1,376 s | 43,661 | passed |
| 4 | 64 | 16 | 53 / 0 | 181 s | 6 / 0 | 641 s | not recorded | passed |
| 4 | 8 | 8 | 53 / 0 | 140 s | 6 / 0 | 266 s | 36,741 | passed |
| 8 | 128 | 32 | 53 / 0 | 288 s | 6 / 0 | 720 s | 43,661 | passed |

The six replays at 8/8/16, 8/32/16 and 8/128/16 gave the same logs as at the default set apart from the run time, so these traces never fill even an 8-entry correlation table, and the `CT_ENTRIES` sets of the sweep check the table size only through the directed tests. `NODE_ENTRIES` 32 changed only ptr_array, and `NODE_ENTRIES` 8 changed hash_chain and cond_gather.

## Known issues

Failing tests are listed in `dv/known_issues.txt`, which `make test` reads so that they do not fail CI.
Every missed target and every missing feature is listed here.

- The coverage target is missed: 16.7% against at least 40% (`make test`, figures above). This revision raised it from 1.8% and accuracy from 45.1% to 97.7%, which now meets its target, with three changes found from the event counters and probes of the kernel analysis in `doc/testbench.rst`. The queue drops a waiting correlation entry, or cancels its presented request, once the core demands its line, because on ptr_array the requests waited about 229 cycles at the request port behind the 16 L1 MSHRs and 4,538 of 4,690 found their line already in the L1 or in flight. A friendly-producer chain's DTLB fault no longer decrements its entry, because on cond_gather the chains of negative indices faulted and left the entry of `b` at zero confidence for 1,327 of 1,685 friendly fills (coverage 10.3% before, 79.4% now). The reset value of theta_cov is now 32, because at 128 the index load `col` of csr_spmv (a prefetch coverage of about 17%) was never a friendly producer (coverage 0.6% before, 20.6% now). Four kernels stay at or near 0%, for causes measured on the design before this revision and not changed by it. On linked_list the demand fill of a node is the only fill that holds the next address, so every chain is late and the late counters hold back the demand beats. On bfs the stride engine also triggers on the neighbor load, which steps through one 64-byte record, so the stride requester falls to LOW early and never prefetches `queue`, and the friendly producer on `queue` gets no fill to start from (a stride trigger rule that ignores a miss in the entry's previous line was tried and removed, because it gave no correlation request in the measured region and the reference model did not predict 37 hop requests). On hash_chain 70% of the bucket-head loads hit, so a bucket request brings no fill for the hop to the chain node, and the friendly requester stays at LOW (361 shadow uses in 1,293 inserts against 10 in 16 needed to rise). On ptr_array the loop is bound by the L1 MSHRs (2.03 cycles per iteration), so the friendly requests that the queue no longer sends late cannot come early either (639 issued, 626 used, 0.4% coverage). On csr_spmv 7,486 friendly candidates still found the queue full behind the same MSHR wait (measured with theta_cov at 32 in a probe build before the demanded-entry rule).
- The reference model accepts more than one outcome where the block's timing is not visible at the ports, and so checks less there. Every event counter that it compares now has a lower and an upper bound (Chios-PF verification, Reference model). In the last CI run, on the model before these bounds, every one of the 86 tests of `make test` passed, the 65 directed tests and the 18 trace replays (each kernel with the correlation engine off, on and under noise) among them, at seed 1 at the default parameters. With the model of this revision, the model self-test, the 71 directed tests and the six replays with the correlation engine on were run at seed 1, and the replays with the engine off and under noise were not run. Two directed tests fail, `trigger_spent` and `decode_classes`, both listed in `dv/known_issues.txt` (see the item on the spent use count below). In the six replays the model predicted none of the correlation requests and drops exactly and only allowed them (table "Exact and allowed predictions of the replays" in Chios-PF verification, Reference model, measured by `make test TEST=top_trace KERNEL=<kernel>`), because every kernel roots a tree in each loop iteration, so each tree opens inside the idle bound of the tree before it, and the ports do not show which iteration roots the block's tree. No replay can be pinned for that reason. The replays of bfs, hash_chain and linked_list issue almost no correlation requests, so they check little of the correlation path. None of the cancelled requests of these runs (2 on cond_gather, 42 on csr_spmv, 466 on ptr_array) gave the model a sure late verdict. The model is looser than the specification in these places. Where a directed test pins the timing so that the model predicts the exact value, it is named with the item:
  - It knows a late drop for sure only for a candidate that is the only one it predicted in the probed page, that surely reached the queue and whose line was in the demand-line filter in the first cycle the probe was presented. Every other reporting candidate of a probed page may have been dropped late, counted when the probe is accepted. For 24 cycles after a late verdict it accepts either value of the counter, and it keeps the late-turn count as the set of values that it can have. `EV_LATE_HELD` must lie between the holds that the model is sure of and those plus every hold that it allows. At seed 1 the model was sure of all 15 holds of the directed test `late_held` and allowed no more, but on cond_gather it allowed 65 to 944 (831 counted) and on csr_spmv 30 to 6,648 (6,213 counted). `pinned_late_drop` pins a late drop: its single candidate is the only one of its page, and the model predicts the drop and the next request exactly.
  - It does not see when a demanded entry is dropped, because the ports show neither when an entry becomes ready nor which of several demanded entries goes first. A demand access of a candidate's filter hash under its context tag, sampled after the candidate was made, may have demanded it. Until such a candidate of a demand start is issued, cancelled or retired, its entry's late counter may be one above the model's upper bound, and a candidate that leaves unissued raises that bound. Only a cancelled request of the single candidate of its line that was surely demanded, with no flush, context or privilege event since the candidate was made, gives a sure late verdict. A request with cancel low is refused only for an access sampled no earlier than one cycle before the last DTLB hit that maps its line, because an earlier access may have been compared before the entry was inserted. It is also refused only when its entry cannot hold a hop continuation, which keeps an entry from being demanded: a request at L2, or one whose prediction carries none, whose successor lookup missed in a table set that no uncertain tree had written, and whose line has no hop candidate that could have handed one over. A cancelled correlation request that the model did not predict is accepted after any access of its filter hash in the 4,096 cycles before it. `pinned_demanded_cancel` pins one demanded entry, whose request is presented before the demand access, and the model predicts its cancelled drop exactly. No test pins several demanded entries at once, because the order in which they leave is not visible at the ports.
  - It allows a LOW requester to rise once it has made 241 candidates (one insert in 16 makes the 16th insert at the 241st) and its uses, summed over its whole stay at LOW, reach the threshold, because which candidates the block inserted and where each shadow window ends are not visible at the ports. The rise itself is not visible either, so the used count of the window that follows it is kept as a range, from none of the used events before the requester's first issue to all of those since the rise became possible. When the two ends give different classes at the end of that window, the lower class is kept and the higher one stays allowed, a possible MID as a possible rise and a possible HIGH for the whole next window. No directed test pins this yet. The sampling rule is exact in the specification, so a test whose chains the model predicts exactly could pin it, and none has been written.
  - It does not see the cycle in which a shadow candidate enters the filter, only that it lies within the candidate's match window. It therefore gives a shadow use to a demand miss from 18 cycles after the candidate's trigger, lets an access take the entry without a use only once the window has ended, and lets the entry live for 513 demand misses plus two for every cycle of the window. No directed test pins this yet. A test that keeps its demand accesses past the match window of each shadow candidate could, and none has been written.
  - After a tree recorded while the detector may be busy, the entry's old level and friendly flag stay possible until a tree that both record, and a friendly trigger may take any word that qualified between its candidate and its issue. `trigger_busy`, `tree_close_edges` and the three `pinned_` tests root every tree past the idle bound of the one before, so no tree is uncertain there. No test pins a friendly trigger, and none has been written.
  - A successor that such a tree replaced in a slot stays possible until the slot is replaced again, because the block may not have recorded the tree and may still hold the old successor. The chains of the old successor are allowed but not required. The tests named in the item above record no uncertain tree, so no successor stays possible there, but no test replaces a slot with trees that the model is sure of.
  - Any probation candidate on a page that hits keeps a restore possible, and a probation turn is assumed possible whenever the lowest possible confidence is zero. No directed test pins this yet, and none has been written.
  - A DTLB response that it gives to a candidate it only allows, while another candidate shares the page, makes only a possible decrement or restore, and the hit of a chain it only allows makes a restore possible, because the block may have run that chain as a probation chain. `pinned_tlb_fault` pins a fault of the only candidate of its page, and the model predicts the drop and the next request exactly.
  - A hop candidate whose filter hash matches a translated entry or a recent issue gets a tracker entry that is allowed but not required. `tree_close_edges` issues three hops that match no such entry, and the model predicts them and `EV_HOP_ISSUED` exactly. No test pins a hop whose hash matches, and none has been written.
- The reference model's request check is slow when the block issues many requests that it refuses. On the design before the demanded-entry rule, the ptr_array replay with this model had not ended after seven minutes, with the time spent in the model's request check, against 38 to 64 s on the design with the rule. The cond_gather and csr_spmv replays on that earlier design ended and failed as they should, with 23 and 245 requests refused because a demand access of their line should have cancelled them.
- Timing at 533 MHz is not met by the whole design of this revision, after three attempts at the clock. `make synth` gives a worst setup slack of -45.9 ps at the slow corner before placement (total -4,077 ps), from the DTLB response input, which the SDC delays by a quarter of the clock (469 ps), to the storage of the queue's verdict FIFO. The FIFO takes a fifth write lane for the demanded-entry drops in this revision, and the path through the response checks and the placement of five lanes into the FIFO is now about 250 ps longer than before. The best figure is that of the design before the demanded-entry rule, the same design otherwise, which had no negative setup slack before placement (smallest +58.7 ps into the source predictor). That run was the first whole-design synthesis after the chain executor's cross-context path was restructured (a shallow port grant, copies of the idle and EXEC1 states, and the table's set read beside the compare), which took that path from -254.1 ps to +103.9 ps. A first version of the demanded drop gave -294.7 ps, from the ingest's context register through the context kill to the dropped entry's verdict, and selecting that verdict from flops only, with the kill gating just the drop, removed that path. Registering the demanded lane before the FIFO, or a FIFO that does not compact its lanes, would shorten the remaining path, and neither has been tried.
- Storage of tables and queues is 3,469.5 bytes against about 3.2 KB (3,190 in the budget column) including the demand-line filter, the shadow filter, the late counters and the queue's 16 demanded bits (the storage table of `doc/microarchitecture.rst`, counted from field widths), after two attempts. The detector FIFO (rs2 kept in the immediate field), the start queue (no root index, one context tag and privilege for the queue) and the verdict FIFOs (one of 17 x 10 bits for both verdicts) were narrowed, and the shadow filter grew by 135 bits for its timers. The prefetch queue with its three filters is 119.9 bytes over its share, and the chain executor 95.1 bytes, and the verdict FIFO (21.25 bytes) has no share. A side table for the queue's triggers was tried and dropped, because all 16 entries can hold a trigger at once and the smaller table lost 747 triggers on ptr_array.
- The baseline engines now share their demand-lane registers, round-robin victim and trigger buffers with working and presented registers (`cpf_baseline_demand`, `cpf_baseline_victim`, `cpf_baseline_issue`), but the cells moved little in unit runs (stride and stream 28,685 to 27,901, spatial 21,070 to 21,297). The commit ingest keeps its committed register file (29,114 cells in the unit run), because every other form synthesized (a one-hot select, a binary index of the last writer, an inverted store) came out larger, and eight records a cycle need every bit to choose among eight lane values. The source predictor meets 533 MHz only because its inputs come straight from flops of the ingest. With the flow's default input delay on its own it misses by 295 ps.
- `make pnr` lays out the units one by one from one config and SDC, with the die sized by the unit's pins where they need more edge than the cells. Five units have been laid out and pass (table above). `cpf_sample_table` missed setup by 0.6 ps at one endpoint, and its net count after detailed routing (27,209) differs from global routing's (27,196), which the layout check counts as a failure. Whether the 13 extra nets are buffers added by the timing repair after global routing was not checked. The other units, the four above 40,000 cells among them, have not been laid out, so the layout sign-off is not done. This is listed after two attempts at the layout.
- The gate-level test of the netlist is a plain-Verilog testbench (`dv/tb/cpf_tb_gates_demand.sv`) that spells out the port records as field widths, because Icarus does not read the design package, and Verilator did not finish building the directed testbench with the netlist (stopped after 33 minutes with inlining off). It covers one trained demand-beat chain and the register writes and reads it needs, not the directed suite, and it has no reference model or bound checkers. Its record layouts are checked only by the RTL run passing. The netlist is simulated without cell delays, before placement. A run by hand of the reset check without the reset pulse, on the earlier netlist, left four of the five control outputs at X, so that check does see a missing reset. A copy of the netlist with two bits of the request port swapped (line bit 3 and the level bit) was run by hand through the demand test and failed it, with its request for line `0x1202460`.
- `make sweep` has not been run on this revision. On the previous revision every directed test and every trace replay passed at all nine parameter sets (table above), the replays with the correlation engine off and under noise ran at the default set only, and the `CT_ENTRIES` sets change nothing in the replays because the six traces never fill an 8-entry correlation table. The reference model records more trees than the block where the detector may be busy (25,302 against 6,351 over the six replays at 4/64/16), because a tree that it opens inside the detector's idle bound counts as uncertain, so the replays check only part of the correlation path.
- Mutants: rows 23 (the reset value of the extractor's line-buffer order flop) and 29 (the queue's tracker check without a live DTLB response) are the two waivers, argued and not proved. The order flop is read only while both line buffers are valid, and every write that makes a buffer valid also loads it. The tracker check result is used only with a DTLB hit of a live entry, where the original and the mutated check are equal. Each is judged by the directed test written for its line (`line_buffer_order`, `tracker_dup_dead_response`), and both also survived the whole directed suite. Rows 32 and 33 (out-of-range loop bounds) are proved equivalent with eqy, and two rows left the table earlier because their lines are gone.
- Formal: the whole-executor budget check stays bounded at depth 8 and the queue check at depth 10, after k-induction and PDR failed to decide either. Depth 8 does not cover a whole trigger (a budget of 13 without forks runs 25 cycles), so the bound on a whole trigger rests on the per-path and start-queue proofs, and depth 10 does not reach a full queue. The whole-executor ledger holds for one trigger only and has no simulation twin. The sample table proof covers the selection's progress bound only, because its unique cPCs and the single destination of every counted event rest on the 16 victim ranks being distinct, which neither engine decided.
- The arbiter's wait bound holds among requesters of equal priority only; priority between classes is strict.
- The specification does not fix the edge at which a spatial pattern written at a generation's eviction becomes visible to a trigger, and the reference model accepts either footprint within four cycles. The trigger of `spatial_replay` comes 32 generations after its pattern is written, outside those four cycles, so the model allows one footprint there.
- The specification bounds the time in which the detector becomes idle after a tree closes, instead of fixing it, so a trigger inside the bound may open a tree or be counted busy. The reference model accepts both, keeping each candidate's use count as a range. A tree it opens inside the bound is uncertain, and its requests are allowed but not required, so the model checks less of the correlation path in loops whose trees follow each other. `EV_TRIGGER_BUSY` is compared against the range that these outcomes allow. `trigger_busy` and `trigger_spent` root every tree far past the bound, so the model allows a single value of `EV_TRIGGER_BUSY` and `EV_TREE_RECORDED`, and the model self-test checks the bound on both sides.
- The block counts `EV_TRIGGER_BUSY` for loads of a candidate whose use count the root before them has spent, when they are sampled one or two commit cycles after that root. The specification's Detection rule makes such a load no trigger and gives no settle delay for the use count, so the reference model counts none. `trigger_spent` (a use count of 1 and five list loads one commit cycle apart after the root) expects 0 and sees 2. `decode_classes` fails on the same count, 2,035 against a model range of 1,799 to 2,033. Either the specification gains a settle delay for the use count, or the design applies the decrement to the next commit cycle.
- The tracker checker's age assertion fires when `tracker_age` is lowered while an entry is live, which the specification allows, so the directed tests do not lower it with entries live.
- The detector unit testbench runs three of the six combinations of `NODE_ENTRIES` and `COMMIT_WIDTH` (8, 16 and 32 nodes at width 8, and 16 nodes at width 4).
