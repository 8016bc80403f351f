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

CI runs `bash .ci/run`, which installs the tools it uses (the Debian packages `gcc-riscv64-unknown-elf`, `device-tree-compiler` and `ccache`, and the PyPI package `spike` 0.0.5.dev20, which ships the Spike binary and is the simulator used here) and then runs `make lint` beside `make elab`, `make test COVERAGE=1`, `make coverage COV_REUSE=1` and `make mutants`, with `make formal` beside them, and prints the result and time of each. The coverage report is therefore made from the same runs as the test results. The last full run on this eight-core machine took 1,619 s while a layout, a synthesis and a parameter sweep ran beside it: `make elab` 23 s, `make lint` 80 s beside it, `make test COVERAGE=1` 776 s, `make coverage COV_REUSE=1` 3 s, `make mutants` 760 s, and `make formal` 518 s beside the others.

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
| unit, directed and trace tests | `make test` | 74 tests, 74 passed in the last CI run, none listed as a known issue. The ptr_array replay with the correlation engine on has been listed since, after the queue's demanded-entry rule (see Known issues). The tests ran for 432 s on eight jobs, after 344 s of coverage builds and kernel traces |
| SymbiYosys proofs (20, see `doc/verification.rst`) | `make formal` | 20 passed, two of them bounded (the whole executor at depth 8, the queue at depth 10), in 518 s on three jobs beside the other CI targets. The queue check is the longest proof (516 s) |
| line and branch coverage of `rtl/`, and the cover points of the verification plan | `make coverage` | 97.8% of lines (1,000 of 1,022), 98.3% of branches (1,029 of 1,047), 13 of 13 cover points, from the runs of `make test COVERAGE=1` |
| synthesis of the whole design and slow-corner timing of the netlist, before placement | `make synth` | 432,016 cells (43,117 flops), 55,629 um2, worst setup slack -254.1 ps, total negative slack -95,436 ps, the cells and flops of each unit in "Cells per unit" of the Chios-PF microarchitecture, and the worst path into each unit in the table below. Measured on the design with the shared baseline blocks, the storage reductions and the shadow filter's timers, and without any change to the chain executor's failing path. The run before it, on the design before those three changes, gave 436,702 cells and -271.9 ps |
| layout with the OpenROAD flow, unit by unit, 533 MHz, worst slack over the WC and BC corners | `make pnr` | `cpf_arbiter`: 9,545 cells, setup +81.9 ps, hold +18.2 ps, 10,549 nets routed, no DRC violation. `cpf_regs`: 21,356 cells, setup +481.4 ps, hold +26.0 ps, 21,819 nets routed, no DRC violation. `cpf_spatial`, laid out from the design before the shared baseline blocks: 21,584 cells, setup +288.1 ps, hold +42.3 ps, 20,961 nets routed, no DRC violation. `cpf_pf_tracker`, laid out from the design before the requester IDs: 12,406 cells, setup +83.7 ps, hold +23.5 ps, every net routed, no DRC violation. `cpf_stride_stream`: 26,233 cells, setup +146.7 ps, hold +44.1 ps, 25,561 nets routed, no DRC violation |
| gate-level checks of the netlist of `make synth`: a top-level demand test on the RTL and on the netlist, and the reset from X in Icarus | `make gates` | passed on the 432,016-cell netlist above, in about 13 minutes. The demand test trains for 777 cycles (three correlation edges written), and both the RTL and the netlist present the request for line `0x1202468` (requester 0, ASID `0x0011`, not cancelled) 12 cycles after the demand beat, the only request of the run. The netlist run took 361 s in Icarus, the compile included, and the RTL run 259 s, most of it the Verilator build. Reset from X passed (payload inputs stay at X, and the valid, select, ready and pressure inputs are driven idle when `rst_n` rises): `cpf_dtlb_req_valid_s10`, `cpf_l1_req_valid_s12`, `cpf_l1_req_cancel_s12`, `cpf_apb_pready_s0` and `cpf_apb_pslverr_s0` are known through reset and in the 16 cycles after it, and 0 at the end |
| mutants (the rows of `dv/mutants.tsv` for the units in CI, deliberate test bugs applied to copies) | `make mutants` | 28 rows, each judged by one directed or unit test or by eqy: 24 killed, rows 32 and 33 proved equivalent with eqy, rows 23 and 29 survived as the two waivers, in 760 s with eight copies at once |

The worst setup path into each unit, from the same `make synth` run (slow corner, before placement).
A path counts for the unit of its end point.
The flow keeps a module as its own level only above a minimum size, so `cpf_spatial`, `cpf_spatial_replay` and `cpf_reset_sync` are dissolved into the top level. The spatial engine appears as its table and its replay's issue block, and its own registers count under `cpf_top` with the output ports.

| instance | worst setup slack (ps) | start point | end point |
| --- | --- | --- | --- |
| `u_arbiter` | +588.3 | `u_commit_ingest/u_context/current_ctx[2]` | `u_arbiter/arbiter_regs_events[76]` |
| `u_chain_executor` | -254.1 | `u_chain_executor/g_context[1].u_context/state_q[1]` | `u_chain_executor/g_context[2].u_context/succ_q[25]` |
| `u_commit_ingest` | +570.6 | `u_commit_ingest/record_s1[423]` | `u_commit_ingest/u_cand_match/ingest_sample_tag_s2[18]` |
| `u_corr_detector` | +237.3 | `u_corr_detector/u_build/valid_d1[3]` | `u_corr_detector/u_fifo/count[4]` |
| `u_corr_table` | +245.1 | `u_commit_ingest/u_context/current_ctx[2]` | `u_corr_table/entry_probation_q[217]` |
| `u_data_extractor` | +43.8 | `u_commit_ingest/u_context/current_ctx[2]` | `u_data_extractor/buffer_old_q` |
| `u_pf_tracker` | +470.0 | `u_commit_ingest/u_context/current_ctx[1]` | `u_pf_tracker/flushed_backlog_q[3]` |
| `u_prefetch_queue` | +206.6 | `dtlb_cpf_rsp_s11[22]` | `u_prefetch_queue/u_verdict_fifo/storage_q[70]` |
| `u_regs` | +773.9 | `apb_cpf_paddr_s0[10]` | `u_regs/regs_apb_prdata_s0[14]` |
| `u_sample_table` | +234.9 | `u_sample_table/entry_total_q[91]` | `u_sample_table/entry_total_q[53]` |
| `u_source_predictor` | +58.7 | `u_commit_ingest/lane_valid_s2[1]` | `u_source_predictor/confident_q[1]` |
| `u_spatial.u_spatial_replay.u_issue` | +379.6 | `u_commit_ingest/u_context/current_ctx[2]` | `u_spatial.u_spatial_replay.u_issue/issue_parent_work[43]` |
| `u_spatial.u_spatial_table` | +772.4 | `u_spatial.u_spatial_table/tag_s2[8]` | `u_spatial.u_spatial_table/evict_key_s3[13]` |
| `u_stride_stream` | +277.0 | `u_commit_ingest/u_context/current_ctx[2]` | `u_stride_stream/stride_regs_events[87]` |
| `cpf_top` | +445.0 | `u_commit_ingest/u_context/current_ctx[2]` | `u_spatial.spatial_regs_events[85]` |

The parameter sweep below was measured on this design by the per-set targets of `make sweep`, with one Verilator build at a time on two compile jobs, on the eight-core machine while a CI run, a synthesis and a layout shared it (load average 15 to 20). The directed suite of 53 tests was run at each set by `make sweep-build-<set> SWEEP_TRACE_MODES=` and then `make -j2 sweep-directed-<set>`, with the next set's build beside the tests of the set before. The trace replays are the six kernels with the correlation engine on at seed 1, each checked by the port monitor and the reference model, run two at a time by `make -j2 sweep-traces-<set>`. A time column adds up the build time and the run time of every test of the set, as the sweep counts it, so it is above the wall-clock time when two tests ran at once.

| `COMMIT_WIDTH` | `CT_ENTRIES` | `NODE_ENTRIES` | directed passed / failed | directed time | trace replays passed / failed | replay time | result |
| --- | --- | --- | --- | --- | --- | --- | --- |
| 8 | 64 | 16 | 53 / 0 | 223 s | 6 / 0 | 906 s | passed (directed with the model before the change) |
| 8 | 8 | 16 | 53 / 0 | 202 s | not run | none | directed passed (model before the change) |
| 8 | 32 | 16 | 53 / 0 | 196 s | not run | none | directed passed (model before the change) |
| 8 | 128 | 16 | 53 / 0 | 303 s | not run | none | directed passed (model before the change) |
| 8 | 64 | 8 | 53 / 0 | 207 s | not run | none | directed passed (model before the change) |
| 8 | 64 | 32 | 53 / 0 | 369 s | not run | none | directed passed |
| 4 | 64 | 16 | 53 / 0 | 181 s | 6 / 0 | 641 s | passed |
| 4 | 8 | 8 | 53 / 0 | 140 s | not run | none | directed passed |
| 8 | 128 | 32 | 53 / 0 | 288 s | not run | none | directed passed |

The directed time adds the wall time of the set's Verilator build and the run time of each test, and the replay time adds the run time of each replay (the trace testbench build is given apart). The directed suite ran at 8/64/16, 8/8/16, 8/32/16, 8/128/16 and 8/64/8 with the reference model before the change to its DTLB-response verdicts (see Known issues), and at the other sets with the model of this revision. At 8/64/32 a first run was spoiled, because the model changed during its build and its tests relinked the binary while others ran it (five tests could not start), and the row gives the run after it, whose time includes the 105 s build of the first run and a 3 s relink. The replays at 8/8/16, 8/32/16, 8/64/8, 4/8/8 and 8/128/32 passed on an earlier revision of the design and the model and were not run on this one, and the replays at 8/128/16 and 8/64/32 have never been run. These were not reached in the time available. At 4/64/16 the replays first ran with the model before the change, when cond_gather failed on four requests that the model did not predict (see Known issues) and the other five passed. With the model of this revision all six passed (`make -j2 sweep-traces-cw4_ct64_ne16`, with its trace testbench build of 1,715 s beside a CI run and a synthesis), and cond_gather checked 10,896 requests against the model, none unpredicted. At the default set the replays ran with the model of this revision after a trace testbench build of 772 s, and checked 43,889 requests against the model, none unpredicted.

## Known issues

Failing tests are listed in `dv/known_issues.txt`, which `make test` reads so that they do not fail CI.
Every missed target and every missing feature is listed here.

- The coverage and accuracy targets are missed (figures above). The best figures over every measured round are 2.7% coverage (the design before the shadow filter counted only timely misses) and 50.1% accuracy (the design before the requester IDs, with 2.3% coverage and 1.27 noise). In the last round a shadow use counts only a demand miss that comes after the line could have been filled and within about 512 demand misses of the candidate, which raised accuracy from 25.7% to 45.1% and lowered noise from 0.889 to 0.188, and lowered coverage from 2.7% to 1.8%. The kernel analysis of `doc/testbench.rst` follows the correlation path of linked_list, bfs, hash_chain and ptr_array stage by stage with the event counters and the request log. On linked_list the demand fill of a node is the only fill that holds the next address, so every chain is late (3,136 late drops) and the late counters then hold back 23,482 demand beats. On bfs the path is lost before the correlation engine. The stride engine also triggers on the neighbor load, which steps through one 64-byte record, and its first 256 requests had 6 uses, so it falls to LOW and issues nothing after cycle 26,090, never prefetches `queue` and gives the friendly producer on `queue` no fill to start from. On hash_chain 70% of the bucket-head loads hit, so 550 of the 908 correlation requests were redundant and brought no fill for the hop to the chain node, and after cycle 204,600, in the warm-up, 2 correlation requests issued while the friendly requester was at LOW (LOW for 540,698 of the 621,249 cycles of the run, with 361 shadow uses of 1,293 entries against 10 of 16 needed to rise). On ptr_array the loop is bound by the 16 L1 MSHRs (2.03 cycles per iteration), and 4,538 of the 4,690 correlation requests found their line already in the L1 or in flight. A probe bound to the queue in a build outside the testbench found a request waiting at the request port for a free MSHR in 194,967 of the 224,495 cycles of the run, and the friendly requests waited 229 cycles in the queue on average, more than the 96 iterations (about 195 cycles) by which the stride prefetches of `p` run ahead. A stride trigger rule that ignores a miss in the line of the entry's previous access was tried on bfs. The stride requester then stayed out of LOW and friendly and hop chains ran, but 266 of their 294 requests, all in the warm-up, were evicted unused, no correlation request issued in the measured region, coverage stayed at 0.0%, and the reference model did not predict 37 of the hop requests, so the run failed and the rule is not part of the design.
- The reference model accepts more than one outcome where the block's timing is not visible at the ports, and so checks less there. With the model of this revision, on the design with the friendly fault rule and the theta_cov reset of 32, the 65 directed tests of `make test-mutant_top` and eight trace replays of `make test` (all six kernels with the correlation engine on, and cond_gather and csr_spmv under noise) were run at seed 1 at the default parameters. Every one of these runs passes, with no error of the reference model or the port monitor. The replays with the correlation engine off and the other four noise replays were not run with this revision. The replays of csr_spmv, hash_chain and ptr_array issue far fewer correlation requests than before the shadow rule, so they check less of the correlation path. None of the cancelled requests of these runs (2 on cond_gather, 42 on csr_spmv, 466 on ptr_array) gave the model a sure late verdict. The model is looser than the specification in these places:
  - It knows a late drop for sure only for a candidate that is the only one it predicted in the probed page, that surely reached the queue and whose line was in the demand-line filter in the first cycle the probe was presented. Every other reporting candidate of a probed page may have been dropped late, counted when the probe is accepted. For 24 cycles after a late verdict it accepts either value of the counter, and it keeps the late-turn count as the set of values that it can have. `EV_LATE_HELD` must reach the number of holds that the model is sure of, and it has no upper bound. At seed 1 the model was sure of all 15 holds of the directed test `late_held`, but only of 65 of the 404 holds on cond_gather and 7 of the 6,378 on csr_spmv, and of none on the other replays.
  - It does not see when a demanded entry is dropped, because the ports show neither when an entry becomes ready nor which of several demanded entries goes first. A demand access of a candidate's filter hash under its context tag, sampled after the candidate was made, may have demanded it. Until such a candidate of a demand start is issued, cancelled or retired, its entry's late counter may be one above the model's upper bound, and a candidate that leaves unissued raises that bound. Only a cancelled request of the single candidate of its line that was surely demanded, with no flush, context or privilege event since the candidate was made, gives a sure late verdict. A request with cancel low is refused only for an access sampled no earlier than one cycle before the last DTLB hit that maps its line, because an earlier access may have been compared before the entry was inserted. It is also refused only when its entry cannot hold a hop continuation, which keeps an entry from being demanded: a request at L2, or one whose prediction carries none, whose successor lookup missed in a table set that no uncertain tree had written, and whose line has no hop candidate that could have handed one over. A cancelled correlation request that the model did not predict is accepted after any access of its filter hash in the 4,096 cycles before it.
  - It allows a LOW requester to rise once it has made 241 candidates (one insert in 16 makes the 16th insert at the 241st) and its uses, summed over its whole stay at LOW, reach the threshold, because which candidates the block inserted and where each shadow window ends are not visible at the ports. The rise itself is not visible either, so the used count of the window that follows it is kept as a range, from none of the used events before the requester's first issue to all of those since the rise became possible. When the two ends give different classes at the end of that window, the lower class is kept and the higher one stays allowed, a possible MID as a possible rise and a possible HIGH for the whole next window.
  - It does not see the cycle in which a shadow candidate enters the filter, only that it lies within the candidate's match window. It therefore gives a shadow use to a demand miss from 18 cycles after the candidate's trigger, lets an access take the entry without a use only once the window has ended, and lets the entry live for 513 demand misses plus two for every cycle of the window.
  - After a tree recorded while the detector may be busy, the entry's old level and friendly flag stay possible until a tree that both record, and a friendly trigger may take any word that qualified between its candidate and its issue.
  - A successor that such a tree replaced in a slot stays possible until the slot is replaced again, because the block may not have recorded the tree and may still hold the old successor. The chains of the old successor are allowed but not required.
  - Any probation candidate on a page that hits keeps a restore possible, and a probation turn is assumed possible whenever the lowest possible confidence is zero.
  - A DTLB response that it gives to a candidate it only allows, while another candidate shares the page, makes only a possible decrement or restore, and the hit of a chain it only allows makes a restore possible, because the block may have run that chain as a probation chain.
  - A hop candidate whose filter hash matches a translated entry or a recent issue gets a tracker entry that is allowed but not required.
- The reference model's request check is slow when the block issues many requests that it refuses. On the design before the demanded-entry rule, the ptr_array replay with this model had not ended after seven minutes, with the time spent in the model's request check, against 38 to 64 s on the design with the rule. The cond_gather and csr_spmv replays on that earlier design ended and failed as they should, with 23 and 245 requests refused because a demand access of their line should have cancelled them.
- Timing at 533 MHz is not met by the whole design as last measured. `make synth` gives a worst setup slack of -254.1 ps at the slow corner before placement (-271.9 ps on the design before the shared baseline blocks), from a chain context's state register to another context's successor register, after two attempts at the clock (the retiming of the last revision, and the restructured executor, extractor, table and detector of this one). Unit-level runs of the same flow met in every restructured unit (correlation table +33 ps, data extractor +212 ps, chain executor +133 ps, queue +200 ps, arbiter +103 ps, detector +188 ps, sample table +240 ps), so the remaining paths cross unit boundaries. The cells went from 604,619 to 436,702, and to 432,016 on this design. By its end point the failing path belongs to the chain executor, but it leaves the executor for the correlation table's lookup and comes back. Every other unit has positive slack before placement, the smallest in the data extractor (+43.8 ps) and the source predictor (+58.7 ps), and seven of the fifteen worst paths per unit start at the current-context register of the commit ingest. That path was then restructured (a shallow port grant, copies of the idle and EXEC1 states for the port requests, and the table's set read beside the compare), and the executor and the chain lookup were proved equivalent to the earlier ones with Yosys equivalence and SAT checks. A synthesis of the executor and the table alone, with the flow script and SDC of `make synth` on a wrapper that is not part of the repository, moved the path from -262.4 ps to +137.3 ps, with the wrapper's remaining negative paths starting at an input that the SDC delays by 469 ps and that the design drives from a flop. `make synth` has not been run on the design with this change, so whether the whole design meets 533 MHz is not known.
- Storage of tables and queues is 3,467.5 bytes against about 3.2 KB (3,190 in the budget column) including the demand-line filter, the shadow filter and the late counters (the storage table of `doc/microarchitecture.rst`, counted from field widths), after two attempts. The detector FIFO (rs2 kept in the immediate field), the start queue (no root index, one context tag and privilege for the queue) and the verdict FIFOs (one of 17 x 10 bits for both verdicts) were narrowed, and the shadow filter grew by 135 bits for its timers. The prefetch queue with its three filters is 117.9 bytes over its share, and the chain executor 95.1 bytes, and the verdict FIFO (21.25 bytes) has no share. A side table for the queue's triggers was tried and dropped, because all 16 entries can hold a trigger at once and the smaller table lost 747 triggers on ptr_array.
- The baseline engines now share their demand-lane registers, round-robin victim and trigger buffers with working and presented registers (`cpf_baseline_demand`, `cpf_baseline_victim`, `cpf_baseline_issue`), but the cells moved little in unit runs (stride and stream 28,685 to 27,901, spatial 21,070 to 21,297). The commit ingest keeps its committed register file (29,114 cells in the unit run), because every other form synthesized (a one-hot select, a binary index of the last writer, an inverted store) came out larger, and eight records a cycle need every bit to choose among eight lane values. The source predictor meets 533 MHz only because its inputs come straight from flops of the ingest. With the flow's default input delay on its own it misses by 295 ps.
- `make pnr` lays out the units one by one from one config and SDC, with the die sized by the unit's pins where they need more edge than the cells. Five units have been laid out and pass: `cpf_arbiter`, `cpf_regs` and `cpf_stride_stream` of this design, `cpf_spatial` of the design before the shared baseline blocks, and `cpf_pf_tracker` of the design before the requester IDs. A run of `cpf_pf_tracker` on this design was stopped in detailed routing by the out-of-memory killer (6.1 GB) while eight other builds ran. The other units, the four above 40,000 cells among them, have not been laid out, so the layout sign-off is not done. This is listed after two attempts at the layout.
- The gate-level test of the netlist is a plain-Verilog testbench (`dv/tb/cpf_tb_gates_demand.sv`) that spells out the port records as field widths, because Icarus does not read the design package, and Verilator did not finish building the directed testbench with the netlist (stopped after 33 minutes with inlining off). It covers one trained demand-beat chain and the register writes and reads it needs, not the directed suite, and it has no reference model or bound checkers. Its record layouts are checked only by the RTL run passing. The netlist is simulated without cell delays, before placement. A run by hand of the reset check without the reset pulse, on the earlier netlist, left four of the five control outputs at X, so that check does see a missing reset. A copy of the netlist with two bits of the request port swapped (line bit 3 and the level bit) was run by hand through the demand test and failed it, with its request for line `0x1202460`.
- `make sweep` was run on this design with the directed suite at all nine parameter sets and the trace replays at 4/64/16 and the default set (table above). The replays at 8/8/16, 8/32/16, 8/64/8, 4/8/8 and 8/128/32 passed on an earlier revision and were not run again, and those at 8/128/16 and 8/64/32 have never been run. The cond_gather replay at 4/64/16 failed on four `REQ_CORR_FRIENDLY` requests from cycle 388,207 (line 0x300eb95 first) because the reference model was wrong. At cycle 387,389 it took a DTLB hit on page 0x200fc as the probe of a probation candidate of the friendly producer's table entry, a candidate that it only allowed, and restored the entry's confidence for sure, although a spatial candidate of the same page was queued and the block sent that entry no verdict. The model then saw the block's probation turn at the friendly fill of cycle 388,071 as confident chains, which it also only allowed, and took their DTLB faults as sure decrements to 0. In the block the restores and decrements of that turn left the entry at 1, so the friendly fill of cycle 388,194 started the chains of the four requests. The block's verdicts and confidence were read at the correlation table's verdict port by a display added to a copy of the table's checker. The model now gives only a possible decrement or restore for a response that it assigns to an allowed candidate while another candidate shares the page, and a possible restore for the hit of an allowed chain (listed above). With this model the six replays at 4/64/16 pass (`make sweep-traces-cw4_ct64_ne16`, table above). The directed runs at 8/64/16, 8/8/16, 8/32/16, 8/128/16 and 8/64/8 were made with the model before this change and were not repeated with it, and the replays with the correlation engine off and under noise passed with it at the default set only (`make test` in the last CI run). Over the six replays at 4/64/16 the model recorded 25,302 trees against the block's 6,351, because a tree that it opens inside the detector's idle bound counts as uncertain, so the replays check only part of the correlation path.
- Mutants: rows 23 (the reset value of the extractor's line-buffer order flop) and 29 (the queue's tracker check without a live DTLB response) are the two waivers, argued and not proved. The order flop is read only while both line buffers are valid, and every write that makes a buffer valid also loads it. The tracker check result is used only with a DTLB hit of a live entry, where the original and the mutated check are equal. Each is judged by the directed test written for its line (`line_buffer_order`, `tracker_dup_dead_response`), and both also survived the whole directed suite. Rows 32 and 33 (out-of-range loop bounds) are proved equivalent with eqy, and two rows left the table earlier because their lines are gone.
- Formal: the whole-executor budget check stays bounded at depth 8 and the queue check at depth 10, after k-induction and PDR failed to decide either. Depth 8 does not cover a whole trigger (a budget of 13 without forks runs 25 cycles), so the bound on a whole trigger rests on the per-path and start-queue proofs, and depth 10 does not reach a full queue. The whole-executor ledger holds for one trigger only and has no simulation twin. The sample table proof covers the selection's progress bound only, because its unique cPCs and the single destination of every counted event rest on the 16 victim ranks being distinct, which neither engine decided.
- The arbiter's wait bound holds among requesters of equal priority only; priority between classes is strict.
- The specification does not fix the edge at which a spatial pattern written at a generation's eviction becomes visible to a trigger, and the reference model accepts either footprint within four cycles.
- The specification bounds the time in which the detector becomes idle after a tree closes, instead of fixing it, so a trigger inside the bound may open a tree or be counted busy. The reference model accepts both, keeping each candidate's use count as a range. A tree it opens inside the bound is uncertain, and its requests are allowed but not required, so the model checks less of the correlation path in loops whose trees follow each other. The bound itself is checked only through the use counts, because `EV_TRIGGER_BUSY` is not compared.
- The tracker checker's age assertion fires when `tracker_age` is lowered while an entry is live, which the specification allows, so the directed tests do not lower it with entries live.
- The detector unit testbench runs three of the six combinations of `NODE_ENTRIES` and `COMMIT_WIDTH` (8, 16 and 32 nodes at width 8, and 16 nodes at width 4).
