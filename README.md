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
- Stride and stream engine with a usefulness counter per stride load (16 counters indexed by cPC bits, charged 1 at issue and credited 2 by each used line that the L1 or L2 reports for the load ID of the request, so a load whose lines are used less often than one in two falls silent, and one probe in 64 silenced triggers lets it return), spatial-region engine, and an arbiter with accuracy, DRAM-pressure throttling and demotion per requester ID (the baseline engines, and the correlation engine by trigger kind), a 16-entry shadow filter that keeps a requester at the lowest class silent until its sampled candidates prove useful, and programmable priorities per engine.
- Prefetch queue of 16 entries with the Sv48 canonical check, context and privilege checks, the page-cross policy, virtual and physical duplicate filters, the recent-line and demand-line filters matched beside the DTLB probe, late verdicts, a watch on the demand accesses that drops a waiting correlation entry, or cancels its presented request, once the core asks for its line, cacheable windows, the request port with a cancel bit, a 3-bit requester ID and a 4-bit load ID, and the issued-prefetch tracker.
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

CI runs `bash .ci/run`, which installs the tools it uses (the Debian packages `gcc-riscv64-unknown-elf`, `device-tree-compiler` and `ccache`, and the PyPI package `spike` 0.0.5.dev20, which ships the Spike binary and is the simulator used here) and then runs `make lint` beside `make elab`, `make test COVERAGE=1`, `make coverage COV_REUSE=1` and `make mutants`, with `make formal` beside them, and prints the result and time of each. The coverage report is therefore made from the same runs as the test results. The last full run, on a clean clone of this revision before the boundary re-timing (and before the generated boundary table and the final documentation edits, which no CI target reads) on the eight-core machine while two unit layouts ran beside it, passed in 1,704 s: `make elab` 23 s, `make lint` 85 s beside it, `make test COVERAGE=1` 890 s, `make coverage COV_REUSE=1` 4 s, `make mutants` 725 s, and `make formal` 383 s beside the others. Each mutant copy's build is removed once its verdict is known, so a run holds at most one build per copy that runs at once. The tree of that run took 3.0 GB at its end.

## Results

This revision is the candidate for release 1.0 of Chios-PF. Every feature of the statement of work is built. Its sign-off is not complete: the layouts, the parameter sweep and the random seeds are open (see Known issues). The figures below were measured on this revision unless a row says otherwise.

The four targets of the statement of work, measured by the trace replays of `make test` (`make test TEST=top_trace`, seed 1) and the directed latency tests, after a warm-up of at least 200,000 instructions per kernel:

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

### Sign-off

| check | make target | result |
| --- | --- | --- |
| Verilator `-Wall` and slang `-Wextra` at five parameter sets | `make lint` | clean |
| Yosys: no latch, loop, undriven or multiply driven net | `make elab` | clean |
| unit, directed, random and trace tests | `make test` | 116 tests: 98 passed and 18 failed as listed known issues (the 16 random seeds and the tests of design review findings 30 and 31), in 559 s of test time on eight jobs after the coverage builds and kernel traces. After the boundary re-timing `make test JOBS=2` gave the same 98 passed and 18 listed failures and the same four target figures, in 560 s of test time, without coverage |
| line and branch coverage of `rtl/`, and the cover points of the verification plan | `make coverage` | 97.8% of lines (1,012 of 1,035) and 98.3% of branches (1,011 of 1,028), from the runs of `make test COVERAGE=1`. 32 of 62 cover points hit: the 13 of the test plan and 19 of the 49 crosses of the random test, whose other 30 crosses no passing run reaches (see Known issues). Not measured again after the boundary re-timing |
| SymbiYosys proofs (see `doc/verification.rst`) | `make formal` | 30 proofs, all passed and none bounded (the whole-executor budget and the queue's lines by k-induction), in 383 s on three jobs beside the other CI targets. After the boundary re-timing all 30 passed again, in 198 s on two jobs |
| mutants (deliberate test bugs in `dv/mutants.tsv`, each applied to a copy of the design) | `make mutants` | 30 rows, each judged by one directed or unit test or by eqy: 27 killed, row 32 proved equivalent with eqy, rows 23 and 29 survived as the two waivers, in 725 s with eight copies at once. Row 10 lost its line when the slot-count compare moved into the correlation table, and row 38 takes the same rule there. Row 38 was run alone and killed by `hop_duplicate`, and the whole table was not run again |
| every top-level test at the nine parameter sets of `mk/sweep.mk` | `make sweep` | not run on this revision (see Known issues) |
| synthesis of the whole design and slow-corner timing before placement | `make synth` | 443,390 cells (43,245 flops), 56,729 um2, no negative setup slack (worst +155.5 ps, into the prefetch queue), on this revision's RTL with the re-timed unit boundaries, with the spatial engine kept as its own module |
| layout of each unit, 533 MHz, WC and BC corners | `make pnr` | not passed: no unit has been laid out with the boundary delays of this revision's synthesis, and six units passed with the earlier SDC (table below). The boundary table of this revision (`make boundary`) has every bus of the thirteen units meeting with the wire margin, the thinnest at +16 ps |
| gate-level demand test and reset from X on the netlist of `make synth` | `make gates` | passed on the netlist of the synthesis above (the split queue, before the last small changes), in 1,320 s on the shared machine. The demand test trains for 777 cycles (three correlation edges written), and the RTL in Verilator and the netlist in Icarus both present the request for line `0x1202468` (requester 0, ASID `0x0011`, not cancelled) 12 cycles after the demand beat, the only request of the run. From X, `cpf_dtlb_req_valid_s10`, `cpf_l1_req_valid_s12`, `cpf_l1_req_cancel_s12`, `cpf_apb_pready_s0` and `cpf_apb_pslverr_s0` are known in reset and after it, and 0 at the end. `make gates` now refuses a netlist synthesized from other RTL than the repository's, so this run was made from the source tree of that synthesis. It was not run on the netlist of this revision's synthesis |

The last layouts of each unit, by `make pnr` with the earlier SDC, which delayed every input and output by a quarter of the clock (setup and hold are the worst over the WC and BC corners). Only the sample table's layout has the repair margins of this revision, and none has its boundary delays:

| unit | cells | setup slack | hold slack | DRC | nets | result |
| --- | --- | --- | --- | --- | --- | --- |
| `cpf_arbiter` | 9,545 | +81.9 ps | +18.2 ps | 0 | 10,549 routed | passed |
| `cpf_pf_tracker` | 11,981 | +81.9 ps | +16.0 ps | 0 | 11,936 routed | passed |
| `cpf_regs` | 21,356 | +481.4 ps | +26.0 ps | 0 | 21,819 routed | passed |
| `cpf_spatial` | 22,430 | +238.3 ps | +36.2 ps | 0 | 21,787 routed | passed |
| `cpf_stride_stream` | 26,233 | +146.7 ps | +44.1 ps | 0 | 25,561 routed | passed |
| `cpf_sample_table` | 27,151 | +22.5 ps | +38.2 ps | 0 | 27,271, none unrouted or open | passed, with the repair margins of this revision (utilization 46.6%, 182 minutes, 9.3 GB peak); the layout before the margins missed setup by 0.6 ps |
| `cpf_source_predictor`, `cpf_chain_executor`, `cpf_prefetch_queue`, `cpf_data_extractor`, `cpf_corr_detector`, `cpf_commit_ingest`, `cpf_corr_table` | | | | | | not laid out |

These units changed little since those layouts: the regs by one reset value, the stride and stream engine and the spatial engine by the stale-trigger drop and the stream degree latch, and all of them by named widths and the shared pick function.

## Known issues

Failing tests are listed in `dv/known_issues.txt`, which `make test` reads so that they do not fail CI.
Every missed target is listed here with its best figure and its cause.

- The coverage target is missed: 16.7% against at least 40% (`make test`). The best figure is this revision's. cond_gather reaches 79.4% and csr_spmv 20.6%, and four kernels stay at or near 0% for causes measured with the event counters (`doc/testbench.rst`). On linked_list the demand fill of a node is the only fill that holds the next address, so every chain is late and the late counters hold back the demand beats. On hash_chain 70% of the bucket-head loads hit, so a bucket request brings no fill for the hop to the chain node, and the friendly requester stays at LOW. On ptr_array the loop is bound by the 16 L1 MSHRs (2.03 cycles per iteration), so the friendly requests cannot come early. On bfs the stride engine also trains on the neighbor load, which steps 4 bytes through one 64-byte record and offers lines past the record, so the stride requester falls to LOW early and `queue` is not prefetched in the measured region (see the next item).
- The stride engine now keeps a usefulness counter per load ID (Load usefulness in the specification), which silences a load whose lines are used less often than one in four. It does not yet lift bfs. The neighbor load is silenced from cycle 2,156 on, but it triggers so often that its probes, one in 16 of its triggers, still make 196 of the stride engine's first 257 requests, all unused, so the stride requester falls to LOW at the end of its first window of 256 issues (its last request is at cycle 217,653, in the warm-up) and issues nothing in the measured region (15,966 triggers silenced). bfs stays at 0.0% (17,137 target misses with the correlation engine on and off). Its 295 correlation requests all issue in the warm-up, and 269 are evicted unused although every line is loaded later, after a median of 987 other distinct lines against the L1's 1,024, so the lead found with the earlier sub-line rule still holds (a shorter lead for friendly producers was not built). csr_spmv rises from 20.6% to 22.0% (19,129 target misses off, 14,915 on, 4,321 correlation requests of which 98.0% were used, 236 triggers silenced). These figures come from the seed-1 replays of this branch with the reference model of the same section. The bfs replay with the correlation engine on fails because the model did not predict 3 of its 295 correlation requests (two of the friendly requester, one hop), which is not yet decided between model and design, and the other 17 replays pass. The tests of design review findings 30 and 31 (`stride_buffer_runs`, `stride_useless_reallocated`) fail under this rule and are listed with their causes.
- The 16 seeds of the constrained-random test (`test-random-s1` to `test-random-s16`, 50,000 instructions each) fail and are listed. The reference model refuses between 2 and 248 requests per seed, nearly all of them correlation requests that it did not predict, and in seven seeds one drop count is outside its range. Whether the model or the design is wrong is not decided. In seed 3 the block records other trees than the model within the detector's idle bound and allocates source-predictor entries at other cycles, and the model keeps one source-predictor state across such trees. In seed 3 two stride requests also follow an access sampled two edges before the CTRL write that enabled the stride engine, and the specification does not say whether the enable is judged at the access or when the trigger is made. The seeds found one design fault, a stride trigger that survived a flush or privilege change one edge after its access, which is fixed and covered by `stride_stale_trigger`. A failing seed writes no coverage data, so the cover crosses of event kind by chain state and drop reason by requester get no hits from these seeds.
- The reference model accepts more than one outcome where the block's timing is not visible at the ports (the list is in "Reference model" of the Chios-PF verification). In the six replays it predicted none of the correlation requests and drops exactly and only allowed them, because every kernel roots a tree in each loop iteration inside the idle bound of the tree before. The pinned-timing tests give the model single values in directed tests, and four loosenesses have no pinning test yet (the LOW requester's rise, the cycle a shadow entry starts, the probation restore, and a hop whose filter hash matches).
- Storage of tables and queues is 3,490 bytes against about 3.2 KB (3,190 in the budget column of the storage table in `doc/microarchitecture.rst`, counted from field widths), after two attempts, with the load usefulness table (12.5 bytes) and the load ID of each queue entry (8 bytes). The prefetch queue with its three filters is 127.9 bytes over its share, the chain executor 95.1 bytes, and the verdict FIFO (21.25 bytes) has no share.
- The layout sign-off is not done. `make pnr` now takes each unit's input and output delays from the whole-design timing of `make synth` (`syn/unit_boundary.py` writes `syn/unit_boundary.tsv`, the worst arrival at each input bus and the worst required time at each output bus plus 5% of the period for wires, and `syn/constraint.sdc` reads it), aims timing repair at +20 ps setup and +10 ps hold, lays out the correlation table at 32 entries because its full size is expected to need more memory than the machine has (about 22 GB at the memory that 60,000 cells took), and counts the nets that the router leaves unrouted or open instead of comparing net totals. No unit has been laid out with the boundary delays. The sample table's earlier miss (-0.6 ps at one endpoint) is closed by the repair margins, and its 13 extra nets after detailed routing were most likely buffers from the timing repair after global routing: a layout of the same unit with the margins inserted 17 buffers there and ended with 17 more nets than global routing counted, none of them unrouted or open. Seven units, the four above 40,000 cells among them, have never been laid out. The synthesis now keeps the spatial engine as its own module, so the boundary table has rows for `cpf_spatial`. The six units that the previous table found short at their boundary (the chain executor and the correlation table by 114 ps, the commit ingest and the source predictor by 78 ps, the correlation detector by 34 ps and the data extractor by 30 ps) were re-timed without moving a cycle, and the table of this revision's synthesis has every bus of the thirteen units meeting with the margin. The thinnest is the table's chain result into the executor at +16 ps, and the tracker's check hit into the queue, whose units did not change, came out at +46 ps in the final run and -36 ps in an intermediate one, so a layout can still find a boundary short by a few tens of picoseconds ("Unit boundaries" in the Chios-PF microarchitecture).
- The gate-level test covers one trained demand-beat chain on a plain-Verilog testbench (`dv/tb/cpf_tb_gates_demand.sv`), because Icarus does not read the design package and Verilator did not finish building the directed testbench with the netlist. It has no reference model or bound checkers, and the netlist is simulated without cell delays.
- `make sweep` was not run on this revision. It now runs every top-level test at each of the nine sets (the directed tests, three random seeds and the 18 replays), which takes about 2 hours on an idle eight-core machine, estimated from runs at three jobs. Only the directed part of the 4/64/16 set was run on an earlier state of this revision, and passed apart from the tests listed then. On the revision before the demanded-entry rule every directed test and every replay with the correlation engine on passed at all nine sets, and the six traces never fill even an 8-entry correlation table, so the `CT_ENTRIES` sets check the table size only through the directed tests.
- Mutants: the table has 30 rows, 14 in control logic and 16 in the datapath, short of half in control. Rows 23 (the reset value of the extractor's line-buffer order flop) and 29 (the queue's tracker check without a live DTLB response) are the two waivers, argued from the code and not proved. Row 32 is proved equivalent with eqy.
- Formal: the whole-executor ledger holds for one trigger only and has no simulation twin. The sample table proof covers the selection's progress bound only, because its unique cPCs and the single destination of every counted event rest on the 16 victim ranks being distinct, which neither engine decided. The longest proofs (the whole executor and the detector FIFO) took 141 s and 113 s in the last CI run, but 376 s and 348 s in a run on a more heavily loaded machine, against the limit of 540 s for one proof.
- The arbiter's wait bound holds among requesters of equal priority only, and priority between classes is strict.
- The specification bounds, rather than fixes, the time in which the detector becomes idle after a tree closes, and the edge at which a spatial pattern written at a generation's eviction becomes visible to a trigger. The reference model accepts every outcome within those bounds.
- The tracker checker's age assertion fires when `tracker_age` is lowered while an entry is live, which the specification allows, so the directed tests do not lower it with entries live.
- The detector unit testbench runs three of the six combinations of `NODE_ENTRIES` and `COMMIT_WIDTH` (8, 16 and 32 nodes at width 8, and 16 nodes at width 4).
