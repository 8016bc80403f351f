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
- Correlation table of CT_ENTRIES entries (4-way), two successor slots with counters, confidence with probation, replacement that prefers the ways whose recent bit no lookup or edge has set since the set was last found all recent, a late counter per entry that holds back the demand-beat triggers of an entry whose requests come too late except one in 16 of that entry's own, an early counter per entry, moved by the L1 used and unused-eviction feedback of its friendly-producer requests, that sends the friendly chains of an entry whose lines are evicted unused to the L2 except one in 16 of its own, alias protection, context tags and privilege.
- Source predictor (8 entries) loaded from the committed register file, learning from the two lowest matching commit lanes a cycle.
- Data extractor for demand beats, hop continuations and friendly-producer prefetch fills, with two line buffers back-pressured by the start queue, the 16-entry offset histogram and its 0.1 threshold, width and sign, and poison.
- Chain executor with an 8-entry start queue and four contexts, each with a two-stage 64-bit ALU, and a 13-operation budget per trigger split at forks.
- Stride and stream engine with a usefulness counter per stride load (16 counters indexed by cPC bits, each with its own probe count, charged 1 at issue and credited 2 by each used line that the L1 or L2 reports for the load ID of the request, so a load whose lines are used less often than one in two falls silent, and one probe in 64 of its own silenced triggers lets it return), spatial-region engine, and an arbiter with accuracy, DRAM-pressure throttling and demotion per requester ID (the baseline engines, and the correlation engine by trigger kind), a 16-entry shadow filter that keeps a requester at the lowest class silent until its sampled candidates prove useful (about one candidate in 16, chosen by a 7-bit shift register per requester, so the candidates of several loads or entries are sampled in turn, and entered in round-robin order between requesters), and programmable priorities per engine.
- Prefetch queue of 16 entries with the Sv48 canonical check, context and privilege checks, the page-cross policy, virtual and physical duplicate filters, the recent-line and demand-line filters matched beside the DTLB probe, late verdicts, a watch on the demand accesses that drops a waiting correlation entry, or cancels its presented request, once the core asks for its line, cacheable windows, the request port with a cancel bit, a 3-bit requester ID and a 7-bit load ID (the stride load, or the root entry of a correlation request, which the L1 returns with its feedback), and the issued-prefetch tracker.
- APB3 registers and 37 event counters, one for each drop reason and event. The C header is `sw/include/cpf_regs.h`.
- A reset of the block alone changes its outputs only after a rising edge of `clk`, so the L1, the DTLB and the APB master can keep running. The fall of `rst_n` is therefore timed like a data input, and a reset source that is not synchronous to `clk` must register its fall first (Clock and reset in the specification).

The specification is `doc/interface.rst`, the design is described in `doc/microarchitecture.rst`, the test plan is `doc/verification.rst` and the trace testbench is described in `doc/testbench.rst`.
The design review findings and the tests of each are in `doc/design_review.rst`.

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
| `make boundary` | writes `syn/unit_boundary.tsv` (a generated file) from the whole-design timing of the last `make synth`. Every net between two units is timed with a wire of a tenth of the period (188 ps), each pair of buses that a net joins gets one cut point midway in its slack, the driver delivers 94 ps before the cut and the receiver starts 94 ps after it, and every unit is then timed alone against the table. A bus with negative slack in either timing is listed as short (Unit boundaries in the Chios-PF microarchitecture) |
| `make pnr` | lays out each unit of `PNR_UNITS` with the OpenROAD flow (ASAP7, 533 MHz, slow and fast corners) with the delays of `syn/unit_boundary.tsv` on its ports, timed from the clock pin of one of the unit's own flops so that the far side of every port sees the unit's clock insertion delay, and fails on negative setup or hold slack, a router DRC violation, a net that the router left unrouted or open, or a step whose constraints no longer time every port from that pin |

CI runs `bash .ci/run`, which installs the tools it uses (the Debian packages `gcc-riscv64-unknown-elf`, `device-tree-compiler` and `ccache`, and the PyPI package `spike` 0.0.5.dev20, which ships the Spike binary and is the simulator used here) and then runs `make lint` beside `make elab`, `make test COVERAGE=1`, `make coverage COV_REUSE=1` and `make mutants`, with `make formal` beside them, and prints the result and time of each. The coverage report is therefore made from the same runs as the test results. The last full run, on a clean clone of this revision before the model's loop over further victims was shared (a change of form, after which the model self-test, three random seeds and three directed tests were run again) and before the documents were last edited, passed in 1,034 s: `make elab` 11 s, `make lint` 47 s beside it, `make test COVERAGE=1` 581 s, `make coverage COV_REUSE=1` 4 s, `make mutants` 402 s and `make formal` 186 s beside the others. The test, coverage, formal and mutant figures of Sign-off are from that run. Each mutant copy's build is removed once its verdict is known, so a run holds at most one build per copy that runs at once.

## Results

This revision is a candidate for release 1.0 of Chios-PF. Every feature of the statement of work is built. Its sign-off is not complete: the layouts of most units, the correlation table at its shipped size and the parameter sweep are open, the unit boundaries are short on nine units, and three of the listed random seeds fail on causes not yet decided (see Known issues). The figures below were measured on this revision unless a row says otherwise.

The four targets of the statement of work, measured by the trace replays of `make test` (`make test TEST=top_trace`, seed 1) and the directed latency tests, after a warm-up of at least 200,000 instructions per kernel:

| target | figure | measured | result |
| --- | --- | --- | --- |
| coverage: target-load demand misses removed by the correlation path, mean over the six kernels | at least 40% | 17.0% | missed |
| accuracy: correlation prefetches used before eviction | at least 60% | 95.0% of 17,256 requests | met |
| noise: correlation requests per 1,000 committed instructions after 50,000, with `NOISE=random_values` | fewer than 1 | 0.245 (cond_gather, the worst kernel) | met |
| latency: fill to request of a three-operation chain with a DTLB hit | at most 12 cycles | demand beat 12, friendly-producer fill 12, hop 12 | met |

Per kernel, from the same runs (seed 1, measured region only):

| kernel | target misses off / on | coverage | correlation requests issued / used | accuracy | score against Spike | noise per 1,000 |
| --- | --- | --- | --- | --- | --- | --- |
| bfs | 17,196 / 17,196 | 0.0% | 0 / 0 | none issued | none issued | 0.003 |
| cond_gather | 14,228 / 2,932 | 79.4% | 11,791 / 11,474 | 97.3% | 99.8% | 0.245 |
| csr_spmv | 19,131 / 15,015 | 21.5% | 4,217 / 4,144 | 98.3% | 84.5% | 0.020 |
| hash_chain | 18,177 / 18,035 | 0.8% | 609 / 155 | 25.5% | 100.0% | 0.237 |
| linked_list | 13,000 / 13,000 | 0.0% | 0 / 0 | none issued | none issued | 0.000 |
| ptr_array | 49,990 / 49,802 | 0.4% | 639 / 626 | 98.0% | 100.0% | 0.000 |

Target loads are chosen from the trace alone (the non-strided load PCs with the most misses in a prefetch-free L1 model, at most four), so the runs with and without the correlation engine count the same loads. The testbench description in the Chios-PF documents explains the figure of each kernel.

### Sign-off

| check | make target | result |
| --- | --- | --- |
| Verilator `-Wall` and slang `-Wextra` at five parameter sets | `make lint` | clean |
| Yosys: no latch, loop, undriven or multiply driven net | `make elab` | clean |
| unit, directed, random and trace tests | `make test` | 144 tests (the model self-test, two unit testbenches, 98 directed tests, 25 random seeds and 18 trace replays): 141 passed and random seeds 16, 17 and 110 failed as listed known issues, in 412 s of test time on eight jobs |
| line and branch coverage of `rtl/`, and the cover points of the verification plan | `make coverage` | 98.9% of lines (1,082 of 1,094) and 99.5% of branches (1,093 of 1,098), from the runs of `make test COVERAGE=1` without the three failing seeds. 56 of 60 cover points hit: the 13 of the test plan and 43 of the 47 crosses of the random test, whose other 4 no passing seed reaches (named in Random test of the Chios-PF verification) |
| SymbiYosys proofs (see the Chios-PF verification) | `make formal` | 30 proofs, 30 passed and none bounded (the whole-executor budget and the queue's lines by k-induction), in 186 s on three jobs beside the other CI targets |
| mutants (deliberate test bugs in `dv/mutants.tsv`, each applied to a copy of the design) | `make mutants` | 30 rows, 15 in control logic and 15 in the datapath, all run by this target: 28 killed, row 32 proved equivalent with eqy, and row 23 survived as the one waiver, in 402 s |
| every top-level test at the nine parameter sets of `mk/sweep.mk` | `make sweep` | not run on this revision (see Known issues) |
| synthesis of the whole design and slow-corner timing before placement | `make synth` | 453,378 cells (44,104 flops), 57,865 um2, no negative setup slack (the smallest slack into a unit is +72.0 ps, inside the data extractor's offset histogram) |
| unit boundary delays with a 188 ps wire between units | `make boundary` | not met: 233 buses of 13 units written from the synthesis above, and buses of eight units are short. The worst are the loop between the data extractor, the chain executor and the correlation table (-410 ps beyond the wire), the detector's edge into the table (-188 ps), the ingest's control broadcast (-57 ps) and the arbiter's ready to the spatial engine (-3 ps). The sample table, the source predictor, the stride and stream engine, the tracker and the regs have no short bus |
| layout of each unit, 533 MHz, WC and BC corners | `make pnr` | not passed: against the shared-cut table, the arbiter passes and the tracker and the stride and stream engine fail, and ten units are not laid out (table below) |
| gate-level demand test and reset from X on the netlist of `make synth` | `make gates` | passed on the netlist of the synthesis above. The demand test trains for 777 cycles (three correlation edges written), and the RTL in Verilator and the netlist in Icarus both present the request for line `0x1202468` (requester 0, ASID `0x0011`, not cancelled) 12 cycles after the demand beat, the only request of the run. From X, `cpf_dtlb_req_valid_s10`, `cpf_l1_req_valid_s12`, `cpf_l1_req_cancel_s12`, `cpf_apb_pready_s0` and `cpf_apb_pslverr_s0` are known in reset and after it, and 0 at the end |

The layouts, by `make pnr` with the delays of the shared-cut table on every port and the repair margins (setup and hold are the worst over the WC and BC corners). They were made with the table written from the synthesis of the revision before the recent bits, the per-entry turn counts and the port reset, whose RTL of these three units is the same as this revision's:

| unit | cells | setup slack | hold slack | DRC | nets | result |
| --- | --- | --- | --- | --- | --- | --- |
| `cpf_arbiter` | 13,128 | +45.8 ps | +23.8 ps | 0 | 14,138, none unrouted or open | passed (utilization 28.8%, 18 minutes, 4.7 GB peak) |
| `cpf_pf_tracker` | 12,335 | -29.4 ps | +24.8 ps | 0 | 12,255, none unrouted or open | failed at 52 endpoints, on the path from `extractor_tracker_lookup_valid_s1` through the tracker to `tracker_extractor_entry_s1`, which crosses two boundaries and keeps only its synthesis delay inside the tracker (first attempt) |
| `cpf_stride_stream` | 28,206 | -212.8 ps | +38.7 ps | 0 | 27,531, none unrouted or open | failed at 150 endpoints, on the candidate register into `stream_arbiter_candidate_s8`, whose clock arrives 199.5 ps after the edge in the layout while the table's cut assumes an ideal clock (first attempt) |

The other ten units have not been laid out against this table. The layouts of earlier revisions (the arbiter, tracker, regs, sample table, spatial engine and stride and stream engine passed) were made with delays that gave each side of a boundary the whole slack of its paths, so they do not bound the paths between units and are not counted.

## Known issues

Failing tests are listed in `dv/known_issues.txt`, each with the failure that its log must show and its decided cause, and `make test` fails a listed test that fails otherwise.
Every missed target is listed here with its best figure and its cause.

- The coverage target is missed: 17.0% against at least 40% (`make test`). cond_gather reaches 79.4% and csr_spmv 21.5%, and four kernels stay at or near 0% for causes measured with the event counters (testbench description, Kernel results). On linked_list the demand fill of a node is the only fill that holds the next address, so every chain is late and the late counters hold back the demand beats. On hash_chain most bucket-head loads hit, so a bucket request brings no fill for the hop to the chain node, and the friendly requester stays at LOW. Since each late entry runs one in 16 of its own demand beats, hash_chain issues 609 correlation requests of which 155 are used (3 and 2 before), and reaches 0.8%. That change was not traced further. On ptr_array the loop is bound by the 16 L1 MSHRs, so the friendly requests cannot come early. On bfs the friendly requests on `visited` come too early (next item).
- bfs stays at 0.0% after two measured rounds. The stride engine judges each load by its own used lines, so `queue` is prefetched and friendly chains issue requests for the vertex records, which are right but arrive about one L1 life before their use. Each correlation entry now has an early counter fed by the L1 feedback of its friendly requests, and an entry at 3 starts its friendly chains at L2 except one lookup in 16 (Correlation table in the specification). In the bfs replay (`make test TEST=top_trace KERNEL=bfs`, whole run) 220 of the 259 friendly requests went to L2 and 149 of them were used, against 17 used of 300 correlation requests without the counter. A friendly trigger taken only from the nearest candidate of a baseline trigger was measured and rejected, because that candidate is 12 lines ahead against 13. Every friendly request still issues in the warm-up and none in the measured region, since the friendly requester falls to LOW at the end of its first issue window and its shadow entries expire before their lines are used (design review finding 38). Bringing the chains into the L1 in time needs a trigger nearer than any baseline prefetch of `queue`, and the design has none.
- The early counter has three open design review findings (36 to 38), each with a directed test that asserts the outcome of the finding's fix and fails as listed, because the fix is not applied: feedback that returns after its entry was reallocated moves the new owner's counter (`early_owner_inherited`), the counter follows the order of the last events rather than the share of used lines (`early_phase_evictions`), and the shadow filter judges L2 candidates by the life of an L1 line (`early_shadow_expiry`). Finding 39 is closed by a sentence of the specification and `early_event_allocation`.
- Random test: all 25 listed seeds pass (50,000 instructions each: 1 to 17, 31, 42, 55, 106, 108, 109, 110 and 112). Seeds 16, 17 and 110, which failed on the revision that added the recent bits and the per-entry turn counts, were traced to faults of the reference model: views of the offset histogram dropped at the view limit (now kept as key sets with count ranges), a hop candidate that becomes a track-only entry beside a translated entry of its own line, and floating-point loads, which teach and alias candidates like integer loads. No design fault was found. The further seeds 101 to 116 at 150,000 instructions are run outside `make test` (Random test in the Chios-PF verification gives each verdict): 13 pass, and 108, 110 and 112 fail. The cause of 108 is decided in the reference model (an entry whose second successor only a tree that the model is unsure of added, so the model splits the hop budget that the block gives whole to the first successor), and those of 110 and 112 are not. The model still judges a `THETA` write that completes in the scan cycle of the last sample entry by the old value, which can refuse a request that the block may make.
- The reference model accepts more than one outcome where the block's timing is not visible at the ports (Where the model is looser, in the Chios-PF verification). In the six replays it predicts none of the correlation requests and drops exactly and only allows them, because every kernel roots a tree in each loop iteration inside the idle bound of the tree before. The pinned-timing tests give the model single values, among them the LOW requester's rise, the cycle a shadow entry starts, the probation restore, a hop whose filter hash matches, a friendly-producer trigger, a slot replaced by trees that the model is sure of, the allocation cycle of a source-predictor entry and the early counter (`friendly_lead_pulled`).
- Storage of tables and queues is 3,601 bytes against about 3.2 KB (3,190 in the budget column of the storage table of the Chios-PF microarchitecture, counted from field widths), with the load usefulness table, the load ID of each queue entry, the early counters, and the recent bit and the two turn counts of every correlation table entry. The correlation table is 80 bytes over its share, the prefetch queue with its three filters 127.9 bytes, the chain executor 107.1 bytes, and the verdict FIFO (21.25 bytes) has no share.
- The layout sign-off is not done (table in Sign-off). The unit boundary table now keeps a tenth of the period for the wire of every path between two units, and it is not met: the loop between the data extractor, the chain executor and the correlation table is short by up to 410 ps beyond the wire, the detector's edge into the table by 188 ps, the ingest's control broadcast by 57 ps and the arbiter's ready to the spatial engine by 3 ps (`make boundary`). Those boundaries need re-timing in the RTL before their units can pass. The table also bounds neither the growth in placement of a path that runs through a unit from an input to an output nor the clock insertion delay of a layout, which is why the tracker (-29.4 ps) and the stride and stream engine (-212.8 ps) fail, each on its first attempt. Of the earlier findings, the source predictor failed by 31.3 ps on an internal path in a die whose size its pins set, and the commit ingest cannot be laid out with the present constraints, because its lane registers capture the commit port directly and the port's minimum input delay does not count the clock latency of the flops that launch it, so hold repair runs out of buffers. The correlation table has not been laid out at its shipped 64 entries (88,700 cells in the synthesis), and its lookup compares every entry with the request, because a set read before the compare made the chain port's result about 180 ps later in the whole-design synthesis.
- The gate-level test covers one trained demand-beat chain on a plain-Verilog testbench (`dv/tb/cpf_tb_gates_demand.sv`), because Icarus does not read the design package and Verilator did not finish building the directed testbench with the netlist. It has no reference model or bound checkers, and the netlist is simulated without cell delays.
- `make sweep` was not run on this revision. It runs every top-level test at each of the nine sets, which takes about 2 hours on an idle eight-core machine. The six traces never fill even an 8-entry correlation table, so the `CT_ENTRIES` sets check the table size only through the directed tests.
- Mutants: row 23 (the reset value of the extractor's line-buffer order flop) is the one waiver, argued from the code and not proved. Row 32 is proved equivalent with eqy.
- Formal: the whole-executor ledger holds for one trigger only and has no simulation twin. The sample table proof covers the selection's progress bound only, because its unique cPCs and the single destination of every counted event rest on the 16 victim ranks being distinct, which neither engine decided.
- Review of the repository against the house style, not yet acted on: about a third of the RTL comments are bare labels where the style asks for three quarters; some state and pointer flops load every cycle from a next-state expression rather than under an enable; the successor form, the RV64 decode and the event sources use bare bit positions; every table is a flop array and no RAM sits behind a wrapper; `cpf_pkg.sv` has about 640 lines of logic; the APB slave does not read PENABLE, which the specification states as an integration rule. The reference model does not follow the order in which the baseline engines' lane buffers are served, so it does not compare `EV_ENGINE_FULL` and uses that counter only to bound the predictions that were neither issued nor explained.
- The offset histogram allocates over two cycles (victim chosen, then entry written), so a load of the evicted key in the second cycle still counts into the old entry and is lost. The specification states this (Triggering and extraction), and random seed 106 at 150,000 instructions shows it.
- The arbiter's wait bound holds among requesters of equal priority only, and priority between classes is strict.
- The directed test `shadow_turns_meet` checks the shadow sampling of two LOW requesters by bounds that follow from the rule, because the specification fixes the cycle of only the first candidate of a trigger. Those bounds also hold for a fixed input order that keeps the loser's state, so the test does not tell the round-robin shadow pointer from that order. The arbiter's bound checker compares the pick and the pointer with its own copy of the rule in every cycle, and the arbiter proof checks the pick and the wait of seven cycles.
- The specification bounds, rather than fixes, the time in which the detector becomes idle after a tree closes, and the reference model accepts every outcome within that bound. The specification fixes the edge from which a spatial footprint stored at a generation's eviction is seen by a trigger, but the reference model takes a footprint stored in the few cycles before a trigger as possibly seen.
- The detector unit testbench runs three of the six combinations of `NODE_ENTRIES` and `COMMIT_WIDTH` (8, 16 and 32 nodes at width 8, and 16 nodes at width 4).
