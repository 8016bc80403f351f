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
- Correlation table of CT_ENTRIES entries (4-way), two successor slots with counters, confidence with probation, a late counter per entry that holds back the demand-beat triggers of an entry whose requests come too late, an early counter per entry, moved by the L1 used and unused-eviction feedback of its friendly-producer requests, that sends the friendly chains of an entry whose lines are evicted unused to the L2, alias protection, context tags and privilege.
- Source predictor (8 entries) loaded from the committed register file, learning from the two lowest matching commit lanes a cycle.
- Data extractor for demand beats, hop continuations and friendly-producer prefetch fills, with two line buffers back-pressured by the start queue, the 16-entry offset histogram and its 0.1 threshold, width and sign, and poison.
- Chain executor with an 8-entry start queue and four contexts, each with a two-stage 64-bit ALU, and a 13-operation budget per trigger split at forks.
- Stride and stream engine with a usefulness counter per stride load (16 counters indexed by cPC bits, charged 1 at issue and credited 2 by each used line that the L1 or L2 reports for the load ID of the request, so a load whose lines are used less often than one in two falls silent, and one probe in 64 silenced triggers lets it return), spatial-region engine, and an arbiter with accuracy, DRAM-pressure throttling and demotion per requester ID (the baseline engines, and the correlation engine by trigger kind), a 16-entry shadow filter that keeps a requester at the lowest class silent until its sampled candidates prove useful, and programmable priorities per engine.
- Prefetch queue of 16 entries with the Sv48 canonical check, context and privilege checks, the page-cross policy, virtual and physical duplicate filters, the recent-line and demand-line filters matched beside the DTLB probe, late verdicts, a watch on the demand accesses that drops a waiting correlation entry, or cancels its presented request, once the core asks for its line, cacheable windows, the request port with a cancel bit, a 3-bit requester ID and a 7-bit load ID (the stride load, or the root entry of a correlation request, which the L1 returns with its feedback), and the issued-prefetch tracker.
- APB3 registers and 37 event counters, one for every drop reason. The C header is `sw/include/cpf_regs.h`.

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
| `make test TEST=random SEED=7` | runs one seed of the constrained-random top-level test (`RANDOM_ARGS` passes its weights as plusargs, see `doc/verification.rst`) |
| `make lint` | Verilator `-Wall` and slang on the default build and the sweep's extreme parameter sets |
| `make elab` | Yosys reads the design and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make mutants` | runs the mutant table `dv/mutants.tsv` (deliberate test bugs, each applied to a copy of the design) |
| `make formal` | SymbiYosys proofs |
| `make coverage` | line, branch and cover-point coverage (`COV_REUSE=1` reports from the runs of `make test COVERAGE=1` and runs again only those whose build has changed) |
| `make sweep` | repeats the directed tests, a few random seeds and the 18 trace replays (correlation engine on, off and under noise) at the parameter sets of `mk/sweep.mk` (each parameter around the default, and two corners) |
| `make synth` | synthesizes the design with the OpenROAD flow (ASAP7), counts the cells and flops of each unit and times the netlist at the slow corner, for the whole design and into each unit |
| `make gates` | runs the top-level test `cpf_tb_gates_demand` (a gather loop trained through the commit port, then one demand beat, with the request's line, requester and fill-to-request latency checked against values computed from the stimulus and the 12-cycle limit) on the RTL in Verilator and on the netlist of the last `make synth` in Icarus with the ASAP7 cell models of the flow, and fails unless both pass with the same request and latency. It then starts the netlist with every flop and input at X in Icarus, drives reset and fails if a control output is unknown |
| `make boundary` | writes `syn/unit_boundary.tsv` (a generated file), the input and output delays of every unit's port buses, from the whole-design timing of the last `make synth` at the slow and fast corners |
| `make pnr` | lays out each unit of `PNR_UNITS` with the OpenROAD flow (ASAP7, 533 MHz, slow and fast corners) with the delays of `syn/unit_boundary.tsv` on its ports, and fails on negative setup or hold slack, a router DRC violation or a net that the router left unrouted or open |

CI runs `bash .ci/run`, which installs the tools it uses (the Debian packages `gcc-riscv64-unknown-elf`, `device-tree-compiler` and `ccache`, and the PyPI package `spike` 0.0.5.dev20, which ships the Spike binary and is the simulator used here) and then runs `make lint` beside `make elab`, `make test COVERAGE=1`, `make coverage COV_REUSE=1` and `make mutants`, with `make formal` beside them, and prints the result and time of each. The coverage report is therefore made from the same runs as the test results. The last full run, on a clean clone of this revision before its final documentation edits and before two reference-model functions were shared between the table write and the alternative edges (after which the model self-test, three directed tests, three random seeds and the csr_spmv replay were run again and passed with the same figures) on the eight-core machine while a unit layout ran beside it, passed in 683 s: `make elab` 8 s, `make lint` 37 s beside it, `make test COVERAGE=1` 331 s, `make coverage COV_REUSE=1` 1 s, `make mutants` 313 s, and `make formal` 155 s beside the others. Each mutant copy's build is removed once its verdict is known, so a run holds at most one build per copy that runs at once. After the early counter of friendly-producer chains was added, `make test` (without coverage), `make lint`, `make elab` and the proofs of the correlation table, the data extractor, the arbiter and the eleven proofs of the queue were run on it and passed, with the nine random seeds failing as listed. After a later model change that takes the way of a new key beside an unsure tree as unsure, random seed 16, `friendly_lead_pulled` and the bfs, csr_spmv and cond_gather replays were run again: the replays and the directed test pass with the same figures, and seed 16 is back to its 65 refusals listed in `dv/known_issues.txt`. The CI run, `make coverage`, `make mutants`, the other proofs, `make synth`, `make gates`, the layouts and the sweep were not run on it.

## Results

This revision is the candidate for release 1.0 of Chios-PF. Every feature of the statement of work is built. Its sign-off is not complete: the layouts of most units, the parameter sweep and nine random seeds are open (see Known issues). The figures below were measured on this revision unless a row says otherwise.

The four targets of the statement of work, measured by the trace replays of `make test` (`make test TEST=top_trace`, seed 1) and the directed latency tests, after a warm-up of at least 200,000 instructions per kernel:

| target | figure | measured | result |
| --- | --- | --- | --- |
| coverage: target-load demand misses removed by the correlation path, mean over the six kernels | at least 40% | 16.9% | missed |
| accuracy: correlation prefetches used before eviction | at least 60% | 97.6% of 16,650 requests | met |
| noise: correlation requests per 1,000 committed instructions after 50,000, with `NOISE=random_values` | fewer than 1 | 0.245 (cond_gather, the worst kernel) | met |
| latency: fill to request of a three-operation chain with a DTLB hit | at most 12 cycles | demand beat 12, friendly-producer fill 12, hop 12 | met |

Per kernel, from the same runs (seed 1, measured region only):

| kernel | target misses off / on | coverage | correlation requests issued / used | accuracy | score against Spike | noise per 1,000 |
| --- | --- | --- | --- | --- | --- | --- |
| bfs | 17,196 / 17,196 | 0.0% | 0 / 0 | none issued | none issued | 0.003 |
| cond_gather | 14,228 / 2,932 | 79.4% | 11,791 / 11,474 | 97.3% | 99.8% | 0.245 |
| csr_spmv | 19,131 / 15,015 | 21.5% | 4,217 / 4,144 | 98.3% | 84.5% | 0.020 |
| hash_chain | 18,177 / 18,177 | 0.0% | 3 / 2 | 66.7% | 100.0% | 0.237 |
| linked_list | 13,000 / 13,000 | 0.0% | 0 / 0 | none issued | none issued | 0.000 |
| ptr_array | 49,990 / 49,802 | 0.4% | 639 / 626 | 98.0% | 100.0% | 0.000 |

Target loads are chosen from the trace alone (the non-strided load PCs with the most misses in a prefetch-free L1 model, at most four), so the runs with and without the correlation engine count the same loads. `doc/testbench.rst` explains the figure of each kernel.

### Sign-off

| check | make target | result |
| --- | --- | --- |
| Verilator `-Wall` and slang `-Wextra` at five parameter sets | `make lint` | clean |
| Yosys: no latch, loop, undriven or multiply driven net | `make elab` | clean |
| unit, directed, random and trace tests | `make test` | 124 tests: 115 passed and 9 failed as listed known issues (nine random seeds, each refusing correlation requests only), in 784 s of test time on two jobs after the builds and kernel traces, run without coverage on the revision with the early counter (the 209 s on eight jobs of the last CI run was on the revision before) |
| line and branch coverage of `rtl/`, and the cover points of the verification plan | `make coverage` | 98.8% of lines (1,068 of 1,081) and 99.5% of branches (1,065 of 1,070), from the runs of `make test COVERAGE=1`. 53 of 60 cover points hit: the 13 of the test plan and 40 of the 47 crosses of the random test, whose other 7 no passing run reaches (see Known issues) |
| SymbiYosys proofs (see `doc/verification.rst`) | `make formal` | 30 proofs, 30 passed and none bounded (the whole-executor budget and the queue's lines by k-induction), in 155 s on three jobs beside the other CI targets |
| mutants (deliberate test bugs in `dv/mutants.tsv`, each applied to a copy of the design) | `make mutants` | 31 rows, all run by this target: 28 killed, row 32 proved equivalent with eqy, and rows 23 and 29 survived as the two waivers, in 313 s with 8 copies at once |
| every top-level test at the nine parameter sets of `mk/sweep.mk` | `make sweep` | not run on this revision (see Known issues) |
| synthesis of the whole design and slow-corner timing before placement | `make synth` | 445,634 cells (43,492 flops), 56,967 um2, no negative setup slack (the smallest slack into a unit is +63.9 ps, into the spatial engine). The boundary table of the same run (`make boundary`) finds two buses short of the 5% wire margin (see Known issues) |
| layout of each unit, 533 MHz, WC and BC corners | `make pnr` | not passed: five units laid out (table below), three passing and two failing on one path between them, and eight not laid out |
| gate-level demand test and reset from X on the netlist of `make synth` | `make gates` | passed on the netlist of the synthesis above, in 280 s. The demand test trains for 777 cycles (three correlation edges written), and the RTL in Verilator and the netlist in Icarus both present the request for line `0x1202468` (requester 0, ASID `0x0011`, not cancelled) 12 cycles after the demand beat, the only request of the run. From X, `cpf_dtlb_req_valid_s10`, `cpf_l1_req_valid_s12`, `cpf_l1_req_cancel_s12`, `cpf_apb_pready_s0` and `cpf_apb_pslverr_s0` are known in reset and after it, and 0 at the end |

The layouts, by `make pnr` with the delays of `syn/unit_boundary.tsv` on every port and the repair margins (setup and hold are the worst over the WC and BC corners). The last column names the RTL and the boundary table of each. "Before the probe change" is the revision before the stride engine's probe was made to offer its last candidate, a change that touched neither the arbiter, the tracker nor the spatial engine, and its table is that of the whole-design synthesis of that revision. "Before the re-timing" is the revision before the unit boundaries were re-timed and before the load ID entered the queue:

| unit | cells | setup slack | hold slack | DRC | nets | result | RTL and boundary table |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `cpf_arbiter` | 11,592 | +38.2 ps | +26.3 ps | 0 | 12,600, none unrouted or open | passed (utilization 26.7%, 18 minutes, 4.2 GB peak) | before the probe change |
| `cpf_pf_tracker` | 12,226 | -198.3 ps | +34.9 ps | 0 | 12,174, none unrouted or open | failed at one endpoint, the check hit that it returns to the queue in the cycle of the queue's check line (utilization 47.7%, 33 minutes, 4.7 GB peak) | before the probe change |
| `cpf_spatial` | 22,357 | +24.5 ps | +40.7 ps | 0 | 21,724, none unrouted or open | passed (utilization 46.3%, 43 minutes, 7.3 GB peak), the first layout of the engine as its own module with boundary delays | before the probe change |
| `cpf_sample_table` | 27,732 | +19.0 ps | +38.2 ps | 0 | 27,855, none unrouted or open | passed (utilization 47.3%, 45 minutes, 7.8 GB peak) | RTL the same as this revision's, table before the re-timing |
| `cpf_prefetch_queue` | 43,612 | -103.1 ps | +37.0 ps | 0 | 42,752, none unrouted or open | failed at 8 endpoints, all on the check line that it sends to the tracker (utilization 48.2%, 84 minutes, 19.9 GB peak) | before the re-timing |

The regs, the stride and stream engine, the source predictor, the chain executor, the data extractor, the correlation detector, the commit ingest and the correlation table have not been laid out on this revision. The regs and the stride and stream engine passed on an earlier revision with the earlier SDC, which delayed every port by a quarter of the clock.

## Known issues

Failing tests are listed in `dv/known_issues.txt`, which `make test` reads so that they do not fail CI.
Every missed target is listed here with its best figure and its cause.

- The coverage target is missed: 16.9% against at least 40% (`make test`). The best figure is this revision's. cond_gather reaches 79.4% and csr_spmv 21.5% (20.6% on the revision before), and four kernels stay at or near 0% for causes measured with the event counters (`doc/testbench.rst`). On linked_list the demand fill of a node is the only fill that holds the next address, so every chain is late and the late counters hold back the demand beats. On hash_chain 70% of the bucket-head loads hit, so a bucket request brings no fill for the hop to the chain node, and the friendly requester stays at LOW. On ptr_array the loop is bound by the 16 L1 MSHRs (2.03 cycles per iteration), so the friendly requests cannot come early. On bfs the correlation requests on `visited` come too early (next item).
- bfs stays at 0.0% with the control of the lead of friendly-producer chains built. The stride engine judges each load by its own used lines (Load usefulness in the specification), so `queue` is prefetched and friendly chains issue requests for the vertex records, which are right but come after a median of 987 other distinct lines against the L1's 1,024. Each correlation entry now has an early counter fed by the L1 feedback of its friendly requests, and an entry at 3 starts its friendly chains at L2 except one lookup in 16 (Correlation table in the specification). On bfs (seed 1, whole run) this turned 220 of the 259 friendly requests into L2 requests, 149 of them used, where the revision before had 300 correlation requests with 17 used and 266 evicted unused. A friendly trigger taken only from the first candidate of a baseline trigger was also measured and rejected: its 217 friendly requests were all evicted unused, because that candidate is 12 lines ahead against 13. The friendly requests still all issue in the warm-up and stop after 259 issues, which fits a fall of the friendly requester to LOW at the end of its first issue window, since the used events of lines that far ahead come after the window closes and the shadow filter's entries expire before the core reaches their lines (`doc/testbench.rst`). Bringing the chains into the L1 at the right time needs a nearer trigger than any baseline prefetch of `queue` gives, and no such trigger exists in the design. The tests of design review findings 30, 31, 33 and 34 pass on this revision.
- Nine of the 19 listed seeds of the constrained-random test fail (seeds 2, 4, 5, 11, 12, 14, 16, 31 and 42, 50,000 instructions each) and are listed in `dv/known_issues.txt`, each with its first refusal. Every refusal is a correlation request (requesters 0, 4 and 5) that the reference model did not predict, holds discarded or derives at the other level, and no baseline, queue or arbiter refusal and no drop count outside its range is left. Every cause found so far was in the reference model, or an outcome that the specification had left open and now states (trees rooted at a trigger counted busy, source-predictor states within the idle bound, a trap and its return in one commit cycle, the offset histogram's one allocation a cycle, candidate matching between a selection's scan and its settle, alias marks after an epoch, the sample table's lanes of one cycle, two source-predictor consumers a cycle, a victim ranked beside a verdict, a poisoned beat's lookup, the stride and stream enables read after the access, and DTLB status 3). The first refusal of seed 14 was traced to the model's alias marks after an epoch and is still refused after that fix, and the other eight are not traced to their rule, so their causes are not decided. Seeds 4, 12 and 16 passed with the model fixes until the stride probe was changed to offer its last candidate, which changes the stride lines that are queued and so the friendly triggers that are captured. Sixteen further seeds (101 to 116, at the default length) were run once on an earlier state of this revision's model, before the stride rule was merged: 3 passed, and the other 13 refused only correlation requests. They were not run on the final revision. A reading of the specification against the RTL found one design fault, fixed with a directed test: a hop attached to an L2 entry in the cycle its DTLB response passed left at L2 without its continuation (`hop_attach_response_cycle`). The cover crosses that no passing seed reaches are named in "Random test" of the Chios-PF verification (7 of 47).
- The reference model accepts more than one outcome where the block's timing is not visible at the ports (the list is in "Reference model" of the Chios-PF verification). In the six replays it predicted none of the correlation requests and drops exactly and only allowed them, because every kernel roots a tree in each loop iteration inside the idle bound of the tree before. The pinned-timing tests give the model single values in directed tests, including the LOW requester's rise, the cycle a shadow entry starts, the probation restore, a hop whose filter hash matches, a friendly-producer trigger, a slot replaced by trees that the model is sure of and the allocation cycle of a source-predictor entry.
- Storage of tables and queues is 3,506.75 bytes against about 3.2 KB (3,190 in the budget column of the storage table in `doc/microarchitecture.rst`, counted from field widths), after two attempts, with the load usefulness table (12.5 bytes), the load ID of each queue entry (8 bytes) and the early counters with their turn count (16.5 bytes). The prefetch queue with its three filters is 127.9 bytes over its share, the chain executor 95.1 bytes, and the verdict FIFO (21.25 bytes) has no share.
- The layout sign-off is not done. Five units have been laid out with the boundary delays (table in Sign-off), and the eight others not. The tracker check is a path through two units in one cycle: the queue's probe slot sends its line (`queue_tracker_check_pline_s11`), the tracker compares it with its 16 entries and returns the hit (`tracker_queue_check_hit_s11`). The synthesis gives each side 23 to 89 ps of boundary slack, and placement took more: the queue misses setup by 103.1 ps on the line and the tracker by 198.3 ps on the hit. This is the first attempt at both, and the path needs a flop at that boundary or the compare moved to one side, which changes a cycle of the check. The correlation table has not been laid out at its shipped 64 entries (83,760 cells in the synthesis), neither by its submodules nor with its storage in the register-file macro. The boundary table of the final synthesis finds two buses short of the wire margin: the ingest's control into the arbiter (`ingest_all_control_s2`, -30 ps) and the arbiter's ready into the spatial engine (`arbiter_spatial_ready_s8`, -36 ps). Both met in the synthesis of the revision before the probe change (+24 ps and +17 ps), which touched neither path, so these margins lie within the spread between synthesis runs and need re-timing. The re-timing of this revision closed the six boundaries that the previous table found short by 30 to 114 ps without moving a cycle ("Unit boundaries" in the Chios-PF microarchitecture).
- The gate-level test covers one trained demand-beat chain on a plain-Verilog testbench (`dv/tb/cpf_tb_gates_demand.sv`), because Icarus does not read the design package and Verilator did not finish building the directed testbench with the netlist. It has no reference model or bound checkers, and the netlist is simulated without cell delays.
- `make sweep` was not run on this revision. It runs every top-level test at each of the nine sets (the directed tests, three random seeds and the 18 replays), which takes about 2 hours on an idle eight-core machine, estimated from runs at three jobs. On the revision before the demanded-entry rule every directed test and every replay with the correlation engine on passed at all nine sets, and the six traces never fill even an 8-entry correlation table, so the `CT_ENTRIES` sets check the table size only through the directed tests.
- Mutants: the table has 31 rows, 15 in control logic and 16 in the datapath, short of half in control by one. Row 10 left the table when the slot-count compare moved from the chain executor into the correlation table, and two control rows were drawn. Rows 23 (the reset value of the extractor's line-buffer order flop) and 29 (the queue's tracker check without a live DTLB response) are the two waivers, argued from the code and not proved. Row 32 is proved equivalent with eqy.
- Formal: the whole-executor ledger holds for one trigger only and has no simulation twin. The sample table proof covers the selection's progress bound only, because its unique cPCs and the single destination of every counted event rest on the 16 victim ranks being distinct, which neither engine decided. The longest proofs took 49 s (the queue's sum invariant) and 43 s (the detector FIFO's lanes) in the last CI run, and earlier runs on a more heavily loaded machine took up to 376 s for one proof, against the limit of 1,800 s that `.ci/run` gives each proof.
- The arbiter's wait bound holds among requesters of equal priority only, and priority between classes is strict.
- The specification bounds, rather than fixes, the time in which the detector becomes idle after a tree closes, and the edge at which a spatial pattern written at a generation's eviction becomes visible to a trigger. The reference model accepts every outcome within those bounds.
- The tracker checker's age assertion fires when `tracker_age` is lowered while an entry is live, which the specification allows, so the directed tests do not lower it with entries live.
- The detector unit testbench runs three of the six combinations of `NODE_ENTRIES` and `COMMIT_WIDTH` (8, 16 and 32 nodes at width 8, and 16 nodes at width 4).
