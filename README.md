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

CI runs `bash .ci/run`, which installs the tools it uses (the Debian packages `gcc-riscv64-unknown-elf`, `device-tree-compiler` and `ccache`, and the PyPI package `spike` 0.0.5.dev20, which ships the Spike binary and is the simulator used here) and then runs `make lint` beside `make elab`, `make test COVERAGE=1`, `make coverage COV_REUSE=1` and `make mutants`, with `make formal` beside them, and prints the result and time of each. The coverage report is therefore made from the same runs as the test results. The last full run, on a clean clone of this revision before the documents were last edited, passed in 1,111 s: `make elab` 14 s, `make lint` 55 s beside it, `make test COVERAGE=1` 633 s, `make coverage COV_REUSE=1` 3 s, `make mutants` 420 s and `make formal` 219 s beside the others. The test, coverage, formal and mutant figures of Sign-off are from that run. Each mutant copy's build is removed once its verdict is known, so a run holds at most one build per copy that runs at once.

## Results

This revision is a candidate for release 1.0 of Chios-PF. Every feature of the statement of work is built. Its sign-off is not complete: the unit boundaries of the chain executor, the correlation table and the data extractor are short, so those units cannot pass a layout against the boundary table, the tracker's layout fails by 10.3 ps, eight units have not been laid out, the parameter sweep has not been run, and the coverage target is missed (see Known issues). The figures below were measured on this revision unless a row says otherwise.

The four targets of the statement of work, measured by the trace replays of `make test` (`make test TEST=top_trace`, seed 1) and the directed latency tests, after a warm-up of at least 200,000 instructions per kernel:

| target | figure | measured | result |
| --- | --- | --- | --- |
| coverage: target-load demand misses removed by the correlation path, mean over the six kernels | at least 40% | 17.1% | missed |
| accuracy: correlation prefetches used before eviction | at least 60% | 95.0% of 17,327 requests | met |
| noise: correlation requests per 1,000 committed instructions after 50,000, with `NOISE=random_values` | fewer than 1 | 0.245 (cond_gather, the worst kernel) | met |
| latency: fill to request of a three-operation chain with a DTLB hit | at most 12 cycles | demand beat 12, friendly-producer fill 12, hop 12 | met |

Per kernel, from the same runs (seed 1, measured region only):

| kernel | target misses off / on | coverage | correlation requests issued / used | accuracy | score against Spike | noise per 1,000 |
| --- | --- | --- | --- | --- | --- | --- |
| bfs | 17,192 / 17,192 | 0.0% | 0 / 0 | none issued | none issued | 0.003 |
| cond_gather | 14,228 / 2,879 | 79.8% | 11,873 / 11,553 | 97.3% | 99.8% | 0.245 |
| csr_spmv | 19,130 / 15,046 | 21.3% | 4,198 / 4,123 | 98.2% | 83.4% | 0.018 |
| hash_chain | 18,177 / 18,025 | 0.8% | 617 / 165 | 26.7% | 100.0% | 0.237 |
| linked_list | 13,000 / 13,000 | 0.0% | 0 / 0 | none issued | none issued | 0.000 |
| ptr_array | 49,990 / 49,802 | 0.4% | 639 / 626 | 98.0% | 100.0% | 0.000 |

Target loads are chosen from the trace alone (the non-strided load PCs with the most misses in a prefetch-free L1 model, at most four), so the runs with and without the correlation engine count the same loads. The testbench description in the Chios-PF documents explains the figure of each kernel.

### Sign-off

| check | make target | result |
| --- | --- | --- |
| Verilator `-Wall` and slang `-Wextra` at five parameter sets | `make lint` | clean |
| Yosys: no latch, loop, undriven or multiply driven net | `make elab` | clean |
| unit, directed, random and trace tests | `make test` | 151 tests (the model self-test, two unit testbenches, 105 directed tests, 25 random seeds and 18 trace replays): 148 passed and `early_owner_inherited`, `early_phase_evictions` and `early_shadow_expiry` failed as listed known issues, in 436 s of test time on eight jobs |
| line and branch coverage of `rtl/`, and the cover points of the verification plan | `make coverage` | 99.1% of lines (1,113 of 1,123) and 99.5% of branches (1,114 of 1,120), from the runs of `make test COVERAGE=1` without the three failing tests. 57 of 60 cover points hit: the 13 of the test plan and 44 of the 47 crosses of the random test, whose other 3 no listed seed reaches (named in Random test of the Chios-PF verification) |
| SymbiYosys proofs (see the Chios-PF verification) | `make formal` | 30 proofs, 30 passed and none bounded (the whole-executor budget and the queue's lines by k-induction), in 219 s on three jobs beside the other CI targets |
| mutants (deliberate test bugs in `dv/mutants.tsv`, each applied to a copy of the design) | `make mutants` | 30 rows, 15 in control logic and 15 in the datapath, all run by this target: 28 killed, row 32 proved equivalent with eqy, and row 23 survived as the one waiver, in 420 s |
| every top-level test at the nine parameter sets of `mk/sweep.mk` | `make sweep` | not run on this revision (see Known issues) |
| synthesis of the whole design and slow-corner timing before placement | `make synth` | 456,054 cells (44,399 flops), 58,089 um2, no negative setup slack (the smallest slack into a unit is +93.8 ps, inside the prefetch queue) |
| unit boundary delays with a 188 ps wire between units | `make boundary` | not met: 241 buses of 13 units written from the synthesis above, and ten buses of five units are short. The chain executor's round trip through the correlation table is short by 311 ps beyond the wire (`table_executor_result_s3`) and 214 ps (`executor_table_lookup_s3`), the extractor's start valid into the executor by 188 ps, its lookup valid into the table by 73 ps, its start by 72 ps and the table's result to the extractor by 21 ps. The arbiter (ready to the spatial engine through the executor's candidate) and the extractor (friendly key to word mask) are each short by 10 ps when timed alone. The other eight units have no short bus (Unit boundaries in the Chios-PF microarchitecture) |
| layout of each unit, 533 MHz, WC and BC corners | `make pnr` | not passed for the block: against the table above, the stride and stream engine, the sample table, the registers and the spatial engine pass, the tracker fails by 10.3 ps (table below), and the other eight units are not laid out |
| gate-level demand test and reset from X on the netlist of `make synth` | `make gates` | passed on the netlist of the synthesis above. The demand test trains for 777 cycles (three correlation edges written), and the RTL in Verilator and the netlist in Icarus both present the request for line `0x1202468` (requester 0, ASID `0x0011`, not cancelled) 12 cycles after the demand beat, the only request of the run. From X, `cpf_dtlb_req_valid_s10`, `cpf_l1_req_valid_s12`, `cpf_l1_req_cancel_s12`, `cpf_apb_pready_s0` and `cpf_apb_pslverr_s0` are known in reset and after it, and 0 at the end |

The layouts, by `make pnr` with the delays of `syn/unit_boundary.tsv` on every port, timed from the clock pin of one of the unit's own flops, and the repair margins (setup and hold are the worst over the WC and BC corners). The stride and stream engine and the sample table were laid out with the table of the synthesis before the re-timed chain lookup was merged, whose rows of these two units differ from this revision's by at most 17 ps of input delay. Their routed layouts were timed again in OpenSTA with this revision's table and gave the same worst setup and hold slack at both corners:

| unit | cells | setup slack | hold slack | DRC | nets | result |
| --- | --- | --- | --- | --- | --- | --- |
| `cpf_stride_stream` | 27,974 | +74.8 ps | +9.9 ps | 0 | 27,277, none unrouted or open | passed (utilization 45.6%, 39 minutes, 8.7 GB peak) |
| `cpf_sample_table` | 26,897 | +25.0 ps | +17.1 ps | 0 | 27,015, none unrouted or open | passed (utilization 46.4%, 40 minutes, 7.8 GB peak) |
| `cpf_regs` | 23,983 | +28.8 ps | +33.9 ps | 0 | 24,279, none unrouted or open | passed (utilization 47.0%, 24 minutes, 6.7 GB peak) |
| `cpf_spatial` | 21,556 | +97.7 ps | +22.4 ps | 0 | 20,908, none unrouted or open | passed (utilization 45.6%, 39 minutes, 7.5 GB peak) |
| `cpf_pf_tracker` | 11,465 | -10.3 ps | +14.5 ps | 0 | 11,383, none unrouted or open | failed at 10 endpoints, on the path from `extractor_tracker_lookup_valid_s1` through the tracker to `tracker_extractor_entry_s1`, which the table gives only its synthesis delay inside the tracker (second attempt, -29.4 ps at the first) |

The other eight units have not been laid out against this table. The layouts of earlier revisions were made with other port constraints and are not counted.

## Known issues

Failing tests are listed in `dv/known_issues.txt`, each with the failure that its log must show and its decided cause, and `make test` fails a listed test that fails otherwise.
Every missed target is listed here with its best figure and its cause.

- The coverage target is missed: 17.1% against at least 40% (`make test`). cond_gather reaches 79.8% and csr_spmv 21.3%, and four kernels stay at or near 0% for causes measured with the event counters (testbench description, Kernel results). On linked_list the demand fill of a node is the only fill that holds the next address, so every chain is late and the late counters hold back the demand beats. On hash_chain most bucket-head loads hit, so a bucket request brings no fill for the hop to the chain node, and the friendly requester stays at LOW. Since each late entry runs one in 16 of its own demand beats, hash_chain issues 617 correlation requests of which 165 are used (3 and 2 before), and reaches 0.8%. That change was not traced further. On ptr_array the loop is bound by the 16 L1 MSHRs, so the friendly requests cannot come early. On bfs the friendly requests on `visited` come too early (next item).
- bfs stays at 0.0% after two measured rounds. The stride engine judges each load by its own used lines, so `queue` is prefetched and friendly chains issue requests for the vertex records, which are right but arrive about one L1 life before their use. Each correlation entry now has an early counter fed by the L1 feedback of its friendly requests, and an entry at 3 starts its friendly chains at L2 except one lookup in 16 (Correlation table in the specification). In the bfs replay (`make test TEST=top_trace KERNEL=bfs`, whole run) 220 of the 259 friendly requests went to L2 and 149 of them were used, against 17 used of 300 correlation requests without the counter. A friendly trigger taken only from the nearest candidate of a baseline trigger was measured and rejected, because that candidate is 12 lines ahead against 13. Every friendly request still issues in the warm-up and none in the measured region, since the friendly requester falls to LOW at the end of its first issue window and its shadow entries expire before their lines are used (design review finding 38). Bringing the chains into the L1 in time needs a trigger nearer than any baseline prefetch of `queue`, and the design has none.
- The early counter has three open design review findings (36 to 38), each with a directed test that asserts the outcome of the finding's fix and fails as listed, because the fix is not applied: feedback that returns after its entry was reallocated moves the new owner's counter (`early_owner_inherited`), the counter follows the order of the last events rather than the share of used lines (`early_phase_evictions`), and the shadow filter judges L2 candidates by the life of an L1 line (`early_shadow_expiry`). Finding 39 is closed by a sentence of the specification and `early_event_allocation`.
- Random test: all 25 listed seeds pass (50,000 instructions each: 1 to 17, 31, 42, 55, 106, 108, 109, 110 and 112), and so do the further seeds 101 to 116 at 150,000 instructions, which are run outside `make test` because of their time (Random test in the Chios-PF verification). Every seed that failed on this revision or the one before was traced to its cause: faults of the reference model (views of the offset histogram dropped at the view limit, a hop candidate that becomes a track-only entry beside a translated entry of its own line, floating-point loads, which teach and alias candidates like integer loads, a tracker allocation under the old context, the continuations of several hop candidates of one line, the hop budget of an entry whose second successor only an unsure tree added, and a late hold of a demand start that only an alternative tree gives) and two gaps of the specification, now closed (the histogram load in the cycle after its entry is replaced, and the length of the sample table's selection). No design fault was found. The model still judges a `THETA` write that completes in the scan cycle of the last sample entry by the old value, which can refuse a request that the block may make.
- The reference model accepts more than one outcome where the block's timing is not visible at the ports (Where the model is looser, in the Chios-PF verification). In the six replays it predicts none of the correlation requests and drops exactly and only allows them, because every kernel roots a tree in each loop iteration inside the idle bound of the tree before. The pinned-timing tests give the model single values, among them the LOW requester's rise, the cycle a shadow entry starts, the probation restore, a hop whose filter hash matches, a friendly-producer trigger, a slot replaced by trees that the model is sure of, the allocation cycle of a source-predictor entry and the early counter (`friendly_lead_pulled`).
- Storage of tables and queues is 3,601 bytes against about 3.2 KB (3,189 in the budget column of the storage table of the Chios-PF microarchitecture, counted from field widths), with the load usefulness table and its probe counts, the load ID of each queue entry, the early counters, the recent bit and the two turn counts of every correlation table entry, and the start queue's head register. The correlation table is 80 bytes over its share, the prefetch queue with its three filters 127.9 bytes, the chain executor's start queue 107.1 bytes, the stride table with the load usefulness table 20.9 bytes, and the verdict FIFO (21.25 bytes) has no share.
- The layout sign-off is not done (table in Sign-off). The unit boundary table keeps a tenth of the period for the wire of every path between two units, and after two rounds of re-timing in the RTL it is still not met on the chain executor's round trip through the correlation table. The first round moved the source predictor's read into each chain context and the whole ALU add into the second stage, and the second registered the start queue's head and the extractor's start lookup and counted the path ends as one-bit flags, which took the worst bus from -410 ps to -311 ps beyond the wire (`table_executor_result_s3`, `make boundary`). The detector's edge into the table, the ingest's control broadcast and the arbiter's grant were re-timed in the same rounds and are no longer short. What is left needs either a context that starts on every lookup by index and uses a registered hit a cycle later, which changes when a context is idle in the specification, or a registered table answer, which would make a three-operation chain 15 cycles against the limit of 12. The chain executor, the correlation table and the data extractor therefore cannot pass a layout, and the arbiter and the extractor are each 10 ps short alone on a path that runs through them. The table also does not bound the growth in placement of a path that runs through a unit from an input to an output, which is why the tracker fails by 10.3 ps on its second attempt (from `extractor_tracker_lookup_valid_s1` to `tracker_extractor_entry_s1`), and OpenSTA captures an output at the late arrival of the reference clock pin, about 10 ps more than a strict early and late reading would allow. Eight units (the commit ingest, the detector, the source predictor, the prefetch queue, the arbiter and the three short ones) have no layout against this table. Of earlier findings not tried again, the source predictor failed by 31.3 ps on an internal path in a die whose size its pins set, and the commit ingest ran out of hold buffers when its port delays did not count the launching flops' clock latency, which the reference pin now does. The correlation table has not been laid out at its shipped 64 entries (87,424 cells in the synthesis), and its lookup compares every entry with the request, because a set read before the compare made the chain port's result about 180 ps later in an earlier whole-design synthesis.
- The gate-level test covers one trained demand-beat chain on a plain-Verilog testbench (`dv/tb/cpf_tb_gates_demand.sv`), because Icarus does not read the design package and Verilator did not finish building the directed testbench with the netlist. It has no reference model or bound checkers, and the netlist is simulated without cell delays.
- `make sweep` was not run on this revision. It runs every top-level test at each of the nine sets, which takes about 2 hours on an idle eight-core machine. The six traces never fill even an 8-entry correlation table, so the `CT_ENTRIES` sets check the table size only through the directed tests.
- Mutants: row 23 (the reset value of the extractor's line-buffer order flop) is the one waiver, argued from the code and not proved. Row 32 is proved equivalent with eqy. Row 6 left the table when its line left the register block, and row 40 was drawn in its place by `scripts/mutants.py draw`.
- Formal: the whole-executor ledger holds for one trigger only and has no simulation twin. The sample table proof covers the selection's progress bound only, because its unique cPCs and the single destination of every counted event rest on the 16 victim ranks being distinct, which neither engine decided.
- Review of the repository against the house style, not yet acted on: about a third of the RTL comments are bare labels where the style asks for three quarters; some state and pointer flops load every cycle from a next-state expression rather than under an enable; the successor form, the RV64 decode and the event sources use bare bit positions; every table is a flop array and no RAM sits behind a wrapper; `cpf_pkg.sv` has about 640 lines of logic; the APB slave does not read PENABLE, which the specification states as an integration rule. The reference model does not follow the order in which the baseline engines' lane buffers are served, so it does not compare `EV_ENGINE_FULL` and uses that counter only to bound the predictions that were neither issued nor explained.
- The offset histogram allocates over two cycles (victim chosen, then entry written), so a load of the evicted key in the second cycle still counts into the old entry and is lost. The specification states this (Triggering and extraction), and random seed 106 at 150,000 instructions shows it.
- The arbiter's wait bound holds among requesters of equal priority only, and priority between classes is strict.
- The directed test `shadow_turns_meet` checks the shadow sampling of two LOW requesters by bounds that follow from the rule, because the specification fixes the cycle of only the first candidate of a trigger. Those bounds also hold for a fixed input order that keeps the loser's state, so the test does not tell the round-robin shadow pointer from that order. The arbiter's bound checker compares the pick and the pointer with its own copy of the rule in every cycle, and the arbiter proof checks the pick and the wait of seven cycles.
- The specification bounds, rather than fixes, the time in which the detector becomes idle after a tree closes, and the reference model accepts every outcome within that bound. The specification fixes the edge from which a spatial footprint stored at a generation's eviction is seen by a trigger, but the reference model takes a footprint stored in the few cycles before a trigger as possibly seen.
- The detector unit testbench runs three of the six combinations of `NODE_ENTRIES` and `COMMIT_WIDTH` (8, 16 and 32 nodes at width 8, and 16 nodes at width 4).
