Chios-PF verification
======================

The directed testbench drives ``cpf_top`` through its ports only.
Every expected value is computed by the test from the rules of the Chios-PF interface specification, and nothing is read from inside the design.
A passive port monitor checks the correctness rules of the specification in every test, and the C reference model predicts every request and checks the drop counts.
The trace-driven testbench instantiates the same monitor and model.

Environment
-----------

.. list-table::
   :header-rows: 1

   * - file
     - content
   * - ``dv/tb/cpf_tb_monitor.sv``
     - passive port monitor, one input per ``cpf_top`` port, parameter ``COMMIT_WIDTH``
   * - ``dv/tb/cpf_tb_refmodel.sv``
     - reference model scoreboard over DPI, parameters ``COMMIT_WIDTH``, ``CT_ENTRIES`` and ``NODE_ENTRIES``
   * - ``dv/model/cpf_model*.c``
     - the transaction-level reference model
   * - ``dv/tb/cpf_tb_directed.sv``
     - top module: DUT, monitor, reference model, environment models, clock, reset, watchdog, program and trigger helpers
   * - ``dv/tb/cpf_tb_directed_tests.svh``
     - the directed tests, included in the top module and selected by ``+TEST=<name>``
   * - ``dv/tb/cpf_tb_directed_revision.svh``
     - tests of the late counter, the requester IDs, the shadow filter, extractor back-pressure and continuation attach
   * - ``dv/tb/cpf_tb_directed_baseline.svh``
     - tests of the spatial engine, the classifier threshold, the accuracy window and the queue and extractor duplicate paths
   * - ``dv/tb/cpf_tb_directed_demanded.svh``
     - tests of the demanded-entry rule of the queue
   * - ``dv/tb/cpf_tb_directed_core.sv``
     - commit and demand driver (records queued, up to ``COMMIT_WIDTH`` lanes and two demand lanes a cycle)
   * - ``dv/tb/cpf_tb_directed_l1.sv``
     - request acceptor (ready always, never or random), physical memory, fill snoop driver with automatic prefetch fills, and the requester of every prefetched line for its fill beats, merged demand beats and feedback events
   * - ``dv/tb/cpf_tb_directed_dtlb.sv``
     - DTLB model: one-cycle response unless a test sets a longer delay, in order, hit by default, per-page miss, fault and mapping
   * - ``dv/tb/cpf_tb_directed_apb.sv``
     - APB3 master tasks
   * - ``dv/tb/cpf_tb_directed_pkg.sv``
     - register offsets, RV64 encoders, cPC and tag hashes, address layout
   * - ``dv/tb/cpf_tb_directed_regs.c``
     - DPI view of the C register header, so the register tests compare against its offsets, masks and reset values

The top module drives the L1 and L2 feedback ports from one queue per level, one event a cycle.
The DTLB model translates a virtual page by adding 0x8000 to the page number unless a test maps the page itself, so a request that carries a virtual line is caught.
The build uses ``--x-initial unique --x-assign unique`` and every run passes ``+verilator+rand+reset+2 +verilator+seed+<SEED>``.
The watchdog ends a test after 400,000 cycles (``+WATCHDOG=<cycles>`` changes it).

Running
-------

``make test TEST=<name> SEED=<n>`` builds ``build/directed/cw<COMMIT_WIDTH>_ct<CT_ENTRIES>_ne<NODE_ENTRIES>/Vcpf_tb_directed`` and runs one test.
Each test prints ``<name>: PASS`` or ``<name>: FAIL <reason>`` and exits non-zero on failure, and its full log is kept in the same folder as ``<name>.log``.
The build adds the bound checkers listed in ``dv/chk/cpf_chk.f`` when that file exists.
Tests that measure a figure also print a line ``<name> measured ...``.
The first failed check decides the verdict, also in a test that resets the block again for each of its phases.
The three latency tests also print ``CPF_RESULT test=latency trigger=<demand|hop|baseline> latency=<N>``, which ``make test`` reads for the latency target.

At the end of every test that has not already failed, the testbench waits 100 cycles and reads all 37 event counters over APB.
The test then fails when the monitor counted an error, or when the reference model saw an unpredicted request, a register read that disagrees with the map, or a drop count that does not match.

Port monitor
------------

The monitor models the two-flop reset synchronizer and starts checking inputs at the third rising edge after ``rst_n`` rises.
It expects idle outputs from the first rising edge after ``rst_n`` falls until the release.
It keeps its own copy of ``CTRL`` and the window registers from completed APB writes, the current ASID and privilege from the commit stream, the outstanding DTLB probes and the translations that hit.
It counts its errors in ``error_count`` and prints one summary line at the end of simulation, and every directed test fails when the count is not zero.

.. list-table::
   :header-rows: 1

   * - rule
     - how it is checked
   * - outputs idle in reset
     - at every edge and mid-cycle while the synchronized reset is asserted: no probe, no request, no cancel, PREADY and PSLVERR low, PRDATA zero
   * - request handshake
     - concurrent assertions: valid held and payload stable while ready is low, cancel only with valid, cancel held until the handshake, cancel low in the cycle valid rises
   * - windows and enables
     - an issued line's physical page must lie in an enabled window and its engine must be enabled, under the setting in force when it is accepted
   * - held writes
     - a ``CTRL`` or window write may wait only while a request is presented, no new request may be presented while it waits, and a request presented after the write entered its access phase must satisfy the new setting
   * - context
     - the request ASID, and the ASID and privilege of the probe that translated it, must be current, allowing the four-edge settle of a context event
   * - flush and context events
     - a request presented before an event took effect must carry cancel when it is accepted later, where the event is a flush record or a context or privilege at the end of the commit cycle that differs from the one at its start
   * - DTLB
     - every issued line must come from a hit with its page under its own ASID and a current context, at most four probes outstanding, a response only for an outstanding probe and never in the cycle of its probe
   * - duplicates
     - a line issued after another entry of the same line was translated means the queue held the line twice
   * - APB master
     - an access phase follows a setup phase, address, direction and write data are stable, and zero wait states except on held writes
   * - commit lanes
     - valid lanes are packed from lane 0
   * - requester IDs
     - a presented request, a prefetched fill beat and every feedback event carry a requester ID below 6, a presented stride request carries a load ID below 16, and a presented request of the stream or spatial engine carries load ID 0 (the root index of a correlation request is checked by the reference model)

Entries translate in probe order but can issue out of it, because an entry that waits for a recheck after a held write lets younger entries pass, and a dropped entry leaves its hit behind.
The monitor therefore takes the newest hit of the page under the request's ASID and a current context as the request's own.
That hit is never older than the true one, so the duplicate check can miss a duplicate but never reports a false one.

The commit port has no ready signal, so there is nothing to check there for back-pressure, and the monitor only records the context it carries.
Poison, the Sv48 canonical form and the virtual address of a request cannot be seen at the request port, so those rules are checked by the tests that create the case.

Reference model
---------------

The reference model is written in C from the interface specification and is stepped by ``cpf_tb_refmodel`` on the port transactions of every cycle in which the block is out of reset, in the order commit, demand, fill, feedback, pressure, APB, DTLB response, DTLB probe and request.
It predicts the candidates of every engine with the virtual line, engine, ASID and privilege that the queue would insert, applies the insertion checks in the specified order, and records each DTLB response against the predictions of its page.
Each request accepted with cancel low must match a live prediction through a DTLB hit of its ASID.
A cancelled request must follow a flush, context or privilege event sampled at least two edges before its acceptance, or, for a correlation request, a demand access of its filter hash that the model compared with a live prediction of its line at least three cycles before the acceptance (for a line that the model did not predict, any such access in the 4,096 cycles before).
A reset of the block resets the model and keeps its error counts.

The model keeps the stride engine's load usefulness table, a counter and a probe count for each of its 16 entries, as the specification gives it.
An issued stride request is charged to the counter of the load ID it carries at the port, and a used event is credited to the load ID of the event.
A stride trigger is judged in the model three edges after its access, when the events and APB writes that reach cycle t+2 are known, and its candidates keep the access cycle for the match window and the discard rule.
A flush or context event sampled at edge t+1 drops the trigger unjudged, and one sampled at edge t+2 or later leaves the judgement standing, because the event is in force only from the next cycle (Chios-PF interface specification, Settle delays).
A trigger is judged before it enters its lane buffer, so a full buffer has no part in the judgement, and the model keeps each entry's probe count as a single value, moved only by the triggers of that entry, and compares ``EV_LOAD_SILENCED`` exactly.

The model keeps the early counter of each correlation table entry as a lower and an upper bound, as it does for the late counter, and the entry's own late-turn and early-turn counts as the sets of values they can have.
An allocation sets both counts to 0.
An L1 unused-eviction or used event of ``REQ_CORR_FRIENDLY`` moves both bounds of the entry that its load ID names, and the model applies it after the fill beats of its own edge, so a beat sampled at the next edge sees it (Chios-PF interface specification, Correlation table).
A friendly-producer lookup of an entry whose upper bound is 3 is early.
When the model is sure that the lookup starts chains and that the counter is 3, the lookup starts at L2 unless the entry's early-turn count can only be 15, at the entry's level when it can only be 15, and at either level otherwise, and the count advances.
Further lookups of the same entry that the model follows for one beat are alternatives of the block's one lookup, so they only add values to the count.
A correlation request must carry the index of the root entry of its prediction as its load ID, or any index of that entry's set when the model is unsure which way the block gave the root's key.
The model prints its early-counter events and the early lookups it was sure or unsure of at the end of a test. On the revision that added these prints, the ten random seeds 1, 3, 6 to 10, 13, 15 and 55 each gave 3 to 19 early-counter events and no early lookup, so the L2 starts of early entries are reached only by the directed tests of the early counter.
In the replays of bfs, csr_spmv and cond_gather (seed 1) of the revision that keeps every continuation of the hop candidates of one line in the model's tracker entry, the model counted 39, 8,544 and 12,888 early-counter events and was sure of no early lookup, allowing 387, 1,442 and 3,086 lookups at either level, because the entries there are written by trees that it is unsure of, so the replays check the early rule only within those bounds.

The model does not copy the timing of the queue, the arbiter, the extractor or the engine buffers.
A prediction stays live for 128 cycles in which the queue side is idle (no presented request, no presented probe and no probe outstanding), so a prediction that the block dropped for capacity is retired without an error.
A confidence decrement for a non-canonical candidate of the model is not seen at any port, because the block judges only the chains it had room to start.
An entry that such a decrement brings to zero therefore still starts chains in the model, and their predictions are accepted but not required and send no verdict.
At the end of a test the model compares its counts with the 37 event counters read over APB.

.. list-table::
   :header-rows: 1

   * - check
     - fails when
   * - unpredicted request
     - an issued line matches no live prediction of its requester and ASID (a stride request also of its load ID), or matches one of a probation chain, one discarded by a flush or context event, one of a requester at the LOW class that cannot yet have risen through shadow uses, one certainly held in the demand-line filter when it was probed, a correlation request whose entry was certainly demanded (a demand access of its filter hash sampled at least three cycles before the acceptance and no earlier than one cycle before the last DTLB hit that maps its line) and certainly held no hop continuation, or one whose level does not follow from the pressure and the requester's accuracy class (an L1 request of an entry queued at L2 is accepted when a hop candidate of its line could have attached to it and raised it)
   * - window and enable
     - an issued line lies outside every enabled window, or its engine was disabled, under the registers of its cycle
   * - cancel
     - a cancelled transfer follows no flush, context or privilege event sampled two or more edges before it, and, for a correlation request, no demand access of its filter hash
   * - load ID
     - a stride request carries a load ID of 16 or more, a correlation request carries another load ID than the index of its prediction's root entry, or a stream or spatial request carries a load ID other than 0
   * - registers
     - an APB access ends with PRDATA or PSLVERR other than the register map gives
   * - counters read
     - any of the 37 counters was not read after the last reset
   * - ``EV_ISSUED``
     - the counter differs from the issued transfers at the port, allowing for the report delay
   * - ``EV_TLB_MISS``, ``EV_TLB_FAULT``
     - the counter exceeds the miss or fault responses (status 3 counted as a fault), or trails them by more than the responses whose entry may have been dropped before them, by a discard event from the cycle before its probe was first presented, by the demand-line filter or by a hash in the recent-line filter in that cycle
   * - ``EV_TREE_RECORDED``
     - the counter is below the trees that the model is sure of, or above the trees that it recorded
   * - ``EV_TRIGGER_BUSY``
     - the counter is below the triggers that are surely busy, or above those plus every trigger that may have found the detector busy and every extractor job that may have found both line buffers holding unfinished jobs
   * - ``EV_LOAD_SILENCED``
     - the counter differs from the stride triggers that the model silenced
   * - ``EV_LATE_HELD``
     - the counter is below the holds that the model is sure of, each a demand lookup of an entry whose late counter is certainly saturated while its late-turn count cannot be 15, or above those plus every hold that it allows
   * - ``EV_HOP_ISSUED``
     - the counter is below the L1 correlation requests that carry the own continuation of the only candidate of their line, or above the L1 correlation requests that can carry a continuation, a refused one included
   * - capacity
     - predictions that were neither issued nor explained by a check exceed 13 for each ``EV_START_FULL``, ``EV_TRACKER_FULL`` and ``EV_QUEUE_FULL`` plus 32 for each ``EV_ENGINE_FULL``

The other counters are printed beside the model's counts for information, because their values depend on the timing of the FIFOs and buffers.
Each compared counter is printed with the range that the model allows.
The model also gives a range for ``EV_PROBATION``, ``EV_SHADOW`` and ``EV_SHADOW_USE``, which only the pinned-timing tests compare.

A tree is sure when its root follows the idle bound of the tree before it (Chios-PF interface specification, Detection), lies outside the four cycles after an abort and the settle of an epoch, and the detector FIFO cannot have dropped one of its records.
The idle bound counts a started group of four records ahead of the closing record as a whole cycle, and a trigger sampled at the bound itself may still find the detector busy.
A trigger is surely busy when it arrives inside a sure tree, or in a later lane of a cycle whose earlier lane surely triggered, with a use count that is surely nonzero.
A load in the root's cycle or in the two commit cycles after it sees the use count from before the root's decrement, so the loads that follow a root that spent the last use are surely busy after a sure root and possibly busy after a root that the model only allows.

The scoreboard also prints how many correlation requests and drops the model predicted exactly and how many it only allowed.
A request is exact when it matches the only prediction allowed for its line, made from a candidate that the model is sure the block made.
A drop is exact when the model is sure of the candidate and of its reason: a discard by a flush or context event, a sure late verdict, a probation, DTLB or window drop whose response the model resolved, or a disabled engine, context, Sv48 or first-page check at insertion.
Capacity, duplicate and throttling drops are explained only by their counters, so they are never exact.

.. list-table:: Exact and allowed predictions of the replays
   :header-rows: 1

   * - kernel
     - correlation requests exact
     - correlation requests allowed
     - correlation drops exact
     - correlation drops allowed
   * - bfs
     - 0
     - 264
     - 0
     - 265,456
   * - cond_gather
     - 0
     - 20,026
     - 0
     - 80,893
   * - csr_spmv
     - 0
     - 8,644
     - 0
     - 52,852
   * - hash_chain
     - 0
     - 930
     - 0
     - 325,504
   * - linked_list
     - 0
     - 0
     - 0
     - 477,510
   * - ptr_array
     - 0
     - 1,072
     - 0
     - 174,462

The figures were measured by ``make test TEST=top_trace KERNEL=<kernel>`` (correlation engine on, seed 1, default parameters) on the same revision as the early-counter figures above, before the model kept the old key of a histogram entry for one cycle, and count the whole replay, warm-up included.
Every kernel roots a tree in each iteration of its loop, so each tree opens inside the idle bound of the tree before it, and the ports do not show which iteration roots the block's tree.
The model is therefore sure of at most one tree in each replay (the first), and every entry that an uncertain tree writes is uncertain too.
The pinned-timing tests below give the model single values by rooting each tree past the idle bound of the one before.

Where the model is looser
~~~~~~~~~~~~~~~~~~~~~~~~~

The model accepts more than one outcome where the block's timing is not visible at the ports, and so checks less there.
Where a directed test pins the timing so that the model predicts the exact value, it is named with the item.

* It knows a late drop for sure only for a candidate that is the only one it predicted in the probed page, that surely reached the queue and whose line was in the demand-line filter in the first cycle the probe was presented. Every other reporting candidate of a probed page may have been dropped late, counted when the probe is accepted. For 24 cycles after a late verdict it accepts either value of the counter, and it keeps each entry's late-turn count as the set of values that it can have. A lookup that the block may make before it writes a new entry, which then misses in the block, keeps 0 among the values. `EV_LATE_HELD` must lie between the holds that the model is sure of and those plus every hold that it allows. At seed 1 the model allowed 0 to 16 holds in the directed test `late_held` (15 counted), because it is not sure of the three late drops that saturate the counter there, and in the replays of the table above it allowed 0 to 604 on cond_gather (531 counted) and 0 to 6,272 on csr_spmv (5,850 counted). `pinned_late_drop` pins a late drop: its single candidate is the only one of its page, and the model predicts the drop and the next request exactly.
* It does not see when a demanded entry is dropped, because the ports show neither when an entry becomes ready nor which of several demanded entries goes first. A demand access of a candidate's filter hash under its context tag, sampled after the candidate was made, may have demanded it. Until such a candidate of a demand start is issued, cancelled or retired, its entry's late counter may be one above the model's upper bound, and a candidate that leaves unissued raises that bound. Only a cancelled request of the single candidate of its line that was surely demanded, with no flush, context or privilege event since the candidate was made, gives a sure late verdict. A request with cancel low is refused only for an access sampled no earlier than one cycle before the last DTLB hit that maps its line, because an earlier access may have been compared before the entry was inserted. It is also refused only when its entry cannot hold a hop continuation, which keeps an entry from being demanded: a request at L2, or one whose prediction carries none, whose successor lookup missed in a table set that no uncertain tree had written, and whose line has no hop candidate that could have handed one over. A cancelled correlation request that the model did not predict is accepted after any access of its filter hash in the 4,096 cycles before it. `pinned_demanded_cancel` pins one demanded entry, whose request is presented before the demand access, and the model predicts its cancelled drop exactly. No test pins several demanded entries at once, because the order in which they leave is not visible at the ports.
* It allows a LOW requester to rise once it has made 218 candidates and its uses, summed over its whole stay at LOW, reach the threshold, because which candidates the block inserted and where each shadow window ends are not visible at the ports. The rise itself is not visible either, so the used count of the window that follows it is kept as a range, from none of the used events before the requester's first issue to all of those since the rise became possible. When the two ends give different classes at the end of that window, the lower class is kept and the higher one stays allowed, a possible MID as a possible rise and a possible HIGH for the whole next window. The 218 candidates are the fewest that reach the 16th insert: the sample state starts at all ones and takes its 16th value with bits 6:3 set at the 218th step, and a kept turn or a second candidate of the requester in one cycle only adds candidates. The model follows the sampling exactly instead while the requester entered LOW with no candidate of it live in the model and every LOW candidate of any requester, made by a chain that the model is sure of under the current context, comes more than 128 free cycles after the one before, so that each reaches the arbiter alone. It takes every such candidate as made by the block, because no capacity drop is likely while the block is idle between them. It then steps the sample state, counts the inserts and the sure uses of each shadow window, and at the 16th insert it either raises the requester to MID or restarts the window, and the used events until that candidate's match window ends count only towards the upper end. Any other candidate, or a match that is not surely a use or surely none, returns the requester to the looser rule. A lone candidate enters whenever its state is eligible, so the pointer does not change the outcome there. `pinned_shadow_rise` and `pinned_shadow_window` pin the rise at the 218th and at the 472nd candidate (the state runs on from the first window), and the model predicts it and the request after it exactly.
* It does not see the cycle in which a shadow candidate enters the filter, only that it lies within the candidate's match window. It therefore gives a shadow use to a demand miss from 18 cycles after the candidate's trigger, lets an access take the entry without a use only once the window has ended, and lets the entry live for 513 demand misses plus two for every cycle of the window. While it follows a requester exactly (item above), a match of an inserted entry is sure when it comes more than 161 free cycles after the trigger (the match window and the 33 cycles in which the fill count must reach 2), within 505 demand misses and before 16 further inserts, and any other match of an inserted entry returns the requester to the looser rule. `pinned_shadow_rise` and `pinned_shadow_window` demand each used line 180 cycles after its trigger, one of them first with a hit that takes the entry, and the model predicts `EV_SHADOW_USE` (10 and 19) exactly.
* After a tree recorded while the detector may be busy, the entry's old level and friendly flag stay possible until a tree that both record, and a friendly trigger may take any word that qualified between its candidate and its issue. `trigger_busy`, `tree_close_edges` and the `pinned_` tests root every tree past the idle bound of the one before, so no tree is uncertain there. `pinned_friendly_trigger` pins friendly triggers: the offset histogram does not change between the stride candidates and their fills, and the model predicts both friendly requests exactly.
* A trigger that it counts busy inside a tree that it is not sure the block opened may root the block's tree instead (Chios-PF interface specification, Detection). It follows each such tree beside its own, at most 32 at once, takes a use of the trigger's candidate as possibly spent by each, and also follows a later lane of a cycle whose earlier trigger is not sure, and keeps the edges that they would write apart from its table, at most 1,024. A chain through an entry or successor that only such a tree writes is allowed but not required: a demand or hop start of a producer that only such a tree writes (one chain for each PC tag when such trees wrote the producer under two, because the block may hold either entry alone), a friendly trigger of a producer that only such a tree marks friendly, and at each entry of a chain every successor that such a tree wrote with other fields (for example the immediate of another loop iteration), each with the whole budget. A demand start of a producer that only such a tree writes may also be held back in the block, because the late counter of the block's entry follows the late verdicts of chains whose root the model does not hold, so each such lookup allows one more `EV_LATE_HELD`. Random seed 110 read 4 there at 150,000 instructions before the model allowed this, and the model self-test checks the allowed hold. A full set in which such a tree would allocate makes the model's victim uncertain, and the trees count towards the upper bound of `EV_TREE_RECORDED`. The tests named in the item above root every tree past the idle bound, so no such tree is followed there, and no test pins one.
* It keeps up to 16 further states of source-predictor entries, each a prediction and a confident bit trained like an entry: the entry of an edge that only such a tree writes, and the entry that the model's own tree allocates, as it would stand when allocated in any later cycle up to the idle bound, because the block writes its edges at a pace that the ports do not show. The entry that an allocation evicts is also kept as such a state when a tree that the model is unsure of makes the allocation or made one of the eight before it, because the block may not have made that allocation and may still hold the entry. A predicted operand also takes the prediction of every confident state of its consumer, and the chains of those states are allowed but not required. `pinned_source_allocation` pins the allocation cycle: the register that the entry predicts changes only after the idle bound of the tree that allocates it, so every allocation cycle gives the same state, and the model predicts the unconfident path and the request after confidence returns exactly.
* A chain also runs at the other level when such a tree wrote its entry's key at that level after the last tree that both record, and its candidates are allowed at either level.
* It rewrites its candidates when the scan of a selection ends, while the block matches commit records against the new ones from that cycle at the earliest and from the 51st edge after the epoch's end at the latest (Chios-PF interface specification, Settle delays). A tree opened in between is followed a second time against the old candidates as such a tree, and so is a trigger of an old candidate (of its learned tag, or of any tag when it has learned none) that arrives while the model's own tree is one it is unsure the block opened. The offset histogram is kept as views for the same reason, the model's own and one for every later cycle up to the settle at which the block may switch to the new candidates, and each view counts, halves and replaces its entries by the rule of the specification (Chios-PF interface specification, Triggering and extraction). A selection whose old and new candidates hold the same friendly producers makes no view. Views that hold the same keys and wait on the same loads are kept as one, whose counters are ranges that hold the counts of both, because the block's entry indices are not visible at the ports. A range halves for sure when its lowest count would pass 15 and possibly when its highest would. A word qualifies for sure when it does at the lowest count of its counter and the highest of the others, and possibly when it does at its highest and their lowest. A load that misses takes, each in a view of its own, every entry whose lowest total is not above the highest total of any other, so a tie may go either way, and a view that does not know which entry the block allocated in the cycle before also lets that entry be taken. A friendly trigger records the words that every view qualifies for sure and may take any word that a view possibly qualifies, and it is only possible when some view qualifies no word for sure or the views share none. At most 256 views are kept. A view beyond that is merged into the nearest view that matches loads against the same candidates, whose ranges of the keys that both hold then widen to hold its counts, and the triggers of the merged view are only possible from then on. A key that the nearest view does not hold becomes a ghost, which takes every later load of its key as possibly counted and gives triggers that are allowed and not required until its context tag is invalidated. When no view matches loads against the same candidates, as at a scan end with 256 views, the two nearest views of the other kind are merged to make room. At most 64 ghosts are kept and a new one replaces the oldest, so only that limit can still refuse a trigger that the block may capture. Random seed 16 first merges a view past the limit at cycle 4,878 of its 50,000 instructions. The model self-test checks a load that only the views on the old candidates count, an entry that the model replaces while a view keeps it, a view that halves on its own, the merge and its ghost, a victim whose range reaches below the lowest total and two views of the same keys kept as one, and no directed test pins this.
* It applies an alias mark when the aliasing load commits, but the block's table takes the marks one a cycle from four cycles after the load, so a lookup of a marked entry within twelve cycles of the mark may still start chains, which are allowed. A new entry written within the settle window after a mark of its cPC may hold the mark or not, and its chains are allowed. An edge that later hits an entry allocated after the mark leaves it unmarked, and one allocated within the settle window of the mark possibly marked. A mark that comes within the settle window after the model allocated an entry is possible on it only, because the block writes the edge up to its idle bound later. A demand lookup that matches two entries, all but one of which only trees that the model is unsure of wrote, may find that one alone in the block, so its chain is allowed and the lookup's mark is possible only. An edge write into a marked entry that only such trees wrote leaves the mark possible, because the block may not hold the entry and then allocates it at that write. The model self-test checks both, and no directed test pins them.
* A load that aliases a new candidate after the selection scan ends and before the new candidates settle may be matched by the block against the old candidates, which do not mark it when the old table does not hold the cPC with another learned tag or holds it aliased already. The model then takes the alias mark as possible only, so the lookups of a marked entry may start chains (allowed, not required) and a friendly trigger of the entry is allowed, until a load with the other tag after the settle makes the mark sure. The candidate itself is only possibly aliased in that case whatever the old candidates hold, because every candidate starts the epoch unaliased in the block when it matched the load against the old table. A tag that a new candidate learns from a load in that interval is only possibly learned for the same reason, and the two possible tags stay with the candidate through later selections, so a load of the other one after a settle is a possible trigger, so the first load after the settle with another tag may have taught the block that tag instead, and the candidate stays only possibly aliased until a load of the earlier tag follows. A load of either possible tag after the settle may then root a tree in the block, which the model follows beside its own with the possibly aliased candidates taken as targets, and a demand lookup that finds the model's marked entry of the key, written by a tree it is unsure of, also runs the chains of the edges that such trees wrote near or after the last sure mark, and so do a tracker continuation or friendly trigger that names that entry and the demand lookup beside a tracker hit that the model is unsure of. A demand lookup that finds an unmarked entry that such a tree wrote also runs the chains of the alternative edges of its cPC, because the block may hold an entry of another PC tag in its place. A child load of the model's own tree that only a possible tag or a possibly unmarked candidate makes a target gives the block's tree more paths than the model's, so the model follows its tree a second time from that load as such a tree, which takes every later such load as a target as well and is the same tree of the block, so it does not raise the upper bound of `EV_TREE_RECORDED`. The model self-test checks both cases and that second tree, and no directed test pins this.
* A friendly trigger may take any word that qualified from the oldest live duplicate candidate of its line to its issue, because the queue keeps the first of the duplicates, and when that older candidate found no trigger the tracker entry is only possible, so its beat also runs the demand chain as an allowed one. Beside a marked entry that a tree the model is unsure of wrote, a friendly producer that only alternative trees wrote near or after the last sure mark of its cPC gives an allowed trigger, from the newest of them when they hold both PC tags. A baseline request whose line a hop candidate also reached keeps its friendly trigger possible beside the continuation, because the hop attaches only while the entry is untranslated. A beat that hits a tracker entry that the block may not hold also runs its demand chain, as an allowed one. The block may hold no tracker entry for a request whose continuation only such a tree gives or names an entry that only trees the model is unsure of wrote, and a friendly trigger kept beside a continuation that the block may not have merged survives a flush and later merges. A beat whose tracker entry holds a friendly trigger that the model is unsure the block captured also runs its demand chain as an allowed one, and a trigger captured from an entry that only trees the model is unsure of wrote is such a trigger, because the block may not hold that entry. A key that such a tree, or a tree recorded while the detector may be busy, evicted gives the key's next entry a confidence from the lowest of the evicted entry's range up to 3, because the block may still hold the older entry, and the verdicts of its chains, which the model followed only through alternative edges, may have raised it. For the same reason a lookup of an entry that such a tree wrote, whose key alternative edges also hold, starts a chain that is not a probation chain at zero confidence, as an allowed one.
* A successor that such a tree replaced in a slot stays possible until the slot is replaced again, because the block may not have recorded the tree and may still hold the old successor. The chains of the old successor are allowed but not required. A successor that such a tree added to a free slot may be missing in the block, which then runs the entry's other successor alone with the whole budget, so the model also runs that successor alone as an allowed chain and takes the chain of the added successor as allowed. The other successor's share of the split stays required, because a larger budget only adds requests. The duplicate hop candidates of one line that such a doubt leaves continue from the same entry with different budgets, so the tracker entry of the issued line keeps each of their continuations beside the one that it takes, and the entry is only possible when that continuation comes from a candidate that the model is unsure of while another candidate of the line, which the block may have issued instead, carries none. Random seed 108 refused a hop request at cycle 24,841 of 150,000 instructions before the model allowed this, because the block held the entry of cPC 0x04a with its first successor only. The model self-test checks the lone successor, the kept budgets and the possible tracker entry. `trigger_busy`, `tree_close_edges` and the `pinned_` tests record no uncertain tree, so no successor stays possible there. `pinned_slot_replaced` replaces slot 1 of a gather root with trees that the model is sure of, and the model predicts the chain and its fork through the new successor exactly and allows nothing through the old one.
* Any probation candidate on a page that hits keeps a restore possible, and a probation turn is assumed possible whenever the lowest possible confidence is zero. `pinned_probation_restore` pins both: its entry is at zero confidence from its allocation, the fourth lookup is its turn, and its candidate is the only one of its page, so the model predicts the probation drop, `EV_PROBATION` and the request after the restore exactly.
* A DTLB response that it gives to a candidate it only allows, while another candidate shares the page, makes only a possible decrement or restore, and the hit of a chain it only allows makes a restore possible, because the block may have run that chain as a probation chain. `pinned_tlb_fault` pins a fault of the only candidate of its page, and the model predicts the drop and the next request exactly.
* An edge write that allocates over a full set ranks its victim by the confidences from before any verdict for that set that reaches the table in the same cycle or later (Chios-PF interface specification, Same-cycle collisions), and the ports show neither cycle. A verdict reaches the table from one to 17 edges after the model applies it, and the write falls after the closing record and before the idle bound. When a verdict applied up to 16 edges before the model's write, or after it and more than one edge before the idle bound, gives another victim, the model keeps its own victim but takes the other way and the new entry as uncertain and keeps the old victim's successors as alternative edges, so the chains of either victim are allowed and not required. The model self-test checks both bounds, and no directed test pins this.
* It does not see the cycles in which the block sets the recent bits. The block makes the demand, hop and friendly lookups of a beat up to four edges after the model, an executor lookup up to 64 edges after it and an edge write between the closing record and the idle bound. The model therefore keeps for each entry its own bit, the cycle by which a lookup has surely set the bit in the block, and whether the block's bit may differ after a clear near a lookup. An edge write sets the bit before every later edge write, so that bit is sure. An allocation over a full set ranks its victim over every set of recent bits that the block may hold at its write. A bit set by a lookup that may fall after the write may be clear, and one of an entry that a tree the model is unsure of wrote may take either value. A lookup that the model makes after its write and before the idle bound adds its way's bit as possibly set. Every other victim of these is taken as for a verdict, the other way and the new entry becoming uncertain. Where the block may clear the other three bits and the model does not, or the model clears them and a lookup may have set one after the block's clear, those bits are unsure until a lookup after the idle bound. A lookup of a chain that the model only allows makes a clear bit possible. The model self-test checks the victim among the ways that are not recent, the clear of a set whose ways are all recent, a lookup on either side of the write, and the second allocation in a set that nothing looks up. ``table_dead_set_lockout`` pins the victims of a set whose other ways nothing looks up any more, and the model predicts every request of that test exactly.
* An early-counter event for an entry that a tree the model is unsure of wrote, in a set where such a tree evicted an entry, for an invalid entry, or within 64 cycles of the model's allocation of the entry only widens the counter's bounds. The block writes the edge up to the idle bound later, which is 56 cycles at most (``NODE_ENTRIES`` 32 and a full detector FIFO), and the event may then be cleared by its allocation or counted for the new owner (Chios-PF interface specification, Same-cycle collisions), so the model allows every value between the two. ``early_event_allocation`` samples such an event five edges after the closing record and prints the model's bounds, 0 to 1 after it and 2 to 3 after two later events. An allocation over an entry of such a set keeps the old upper bound. An early lookup that the model is not sure starts chains, of an entry whose counter is not surely 3, of a beat that can be discarded by a flush or context event sampled at its edge or the edge before, or of a beat whose tracker entry it is unsure of, starts its chains at either level, allowed and not required, and leaves the entry's early-turn count either unchanged or advanced. A friendly start from an entry that only such a tree writes does the same when any way of its set has an upper bound of 3, and its requests may carry any index of that set, so every way with an upper bound of 3 keeps its count either unchanged or advanced. A key that the model allocates in a set holding an entry of such a tree may sit in a lower way in the block, which need not hold that entry, so the requests rooted at it may carry any index of the set and its early counter is kept as bounds. Random seed 16 refused eleven of its first twenty correlation requests for their load ID before the model allowed this. ``friendly_lead_pulled`` roots every tree past the idle bound and the model predicts the level of each of its friendly requests as a single value.
* A candidate that never issues is counted as a duplicate, and not against the capacity counters, when one of the 32 issues before its probe was first presented had its filter hash, because the recent-line filter drops it ``EV_DUP_FILTER`` on a hash match with another line as well. ``friendly_lead_pulled`` at seed 2 drops a stride line this way, on the hash of a friendly request issued 263 cycles before its probe.
* It allows, and does not require, the candidates of a chain that starts while ``CTRL.enable`` or the correlation engine enable is clear, because chains run whatever the enables are and the arbiter reads the enable only in the cycle it groups the candidate, which the ports do not show. A write that sets the enable before then lets the candidate through. The request check still refuses a correlation request accepted while the enable is clear. The model self-test checks this, and no directed test pins it.
* A hop candidate whose filter hash matches a translated entry or a recent issue gets a tracker entry that is allowed but not required. The entry is required, and the candidate's drop exact, when the candidate is the only one of its page and surely reached the queue at L1, and the matching line was issued before the candidate was made with fewer than 32 issues since, or was translated before the candidate was made by an entry that is still live with no demand access of its hash, flush, context event or ``CTRL`` or window write since. `tree_close_edges` issues three hops that match no such entry, and the model predicts them and `EV_HOP_ISSUED` exactly. `pinned_hop_hash_match` pins a hop behind an issued twin and one beside a translated twin, and the model predicts both drops, the hops from their own lines and `EV_HOP_ISSUED` exactly. A translated entry of the candidate's own line also counts when a response before the candidate's own translated it. The request of that entry, to which the model hands the candidate's continuation, then allocates a tracker entry that is only allowed when a fill has consumed the candidate's entry before it. The model self-test checks this case, and no directed test pins it. Two hop candidates of one line that carry other continuations can both become track-only, or one can issue while the other hands its continuation over, and the tracker keeps the continuation of whichever allocates first. The model therefore keeps each such continuation in the line's tracker entry beside the first, and a request that brings a continuation the entry already holds keeps the others. It keeps up to 32 continuations beside the entry's own and prints the number lost past that at the end of a test. The bfs replay reaches this case (a friendly chain and its fork reach one adjacency line at two neighbour offsets, and with the lone run of an entry's other successor at four continuations), and the model self-test checks it with two and with four hops of one line.

Parameter sweep
---------------

``make sweep`` repeats every top-level test of ``make test`` at nine parameter sets: the directed suite, the first three seeds of the random test, and the 18 trace runs (each kernel with the correlation engine on, off and under noise).
Each parameter is swept around the default with the others at their defaults, and two corners are added, so every supported value is run once and the smallest and largest tables meet.

.. list-table::
   :header-rows: 1

   * - ``COMMIT_WIDTH``
     - ``CT_ENTRIES``
     - ``NODE_ENTRIES``
     - reason
   * - 8
     - 64
     - 16
     - default
   * - 8
     - 8, 32, 128
     - 16
     - correlation table size
   * - 8
     - 64
     - 8, 32
     - tree size
   * - 4
     - 64
     - 16
     - commit width
   * - 4
     - 8
     - 8
     - smallest set
   * - 8
     - 128
     - 32
     - largest set

With the correlation engine off, ``CT_ENTRIES`` does not reach a trace run, but ``COMMIT_WIDTH`` does, so the off runs are kept at every set and give each set its own baseline for the coverage figure.
``SWEEP_SETS``, ``SWEEP_TRACE_MODES`` (``on off noise``) and ``SWEEP_RANDOM_SEEDS`` on the command line change the sets, the modes and the random seeds, and ``SWEEP_BUILD_JOBS`` (2) sets the compile jobs of each Verilator build, which run beside the ``JOBS`` sets that the sweep builds at once.

Each set is built into ``build/directed/<set>/`` and ``build/tb/<set>/``, where ``<set>`` is ``cw<COMMIT_WIDTH>_ct<CT_ENTRIES>_ne<NODE_ENTRIES>``, and the exit status, log and run time of each test go to ``build/sweep/<set>/``.
``make sweep`` starts from an empty ``build/sweep/``.
The target of one set (``make sweep-cw8_ct64_ne8``) keeps the results already in the set's folder and runs only the tests that have none, so the directed suite of every set can be run first (``SWEEP_TRACE_MODES=`` on the command line) and the trace runs added set by set.
The replay target of one set (``make sweep-traces-cw8_ct64_ne8``) builds only the trace testbench and runs only the trace runs, and its line counts only those, with the directed column at 0/0.
The directed target of one set (``make sweep-directed-cw8_ct64_ne8``) likewise builds only the directed testbench and runs only the directed suite and the random seeds, with the trace column at 0/0.
The build target of one set (``make sweep-build-cw8_ct64_ne8``, with ``SWEEP_TRACE_MODES=`` for the directed testbench alone) makes the set's binaries and adds the build time to the set's folder, so that the next set can be built while the tests of one set run (``make -j2 sweep-directed-<set>`` in the background), keeping one Verilator build at a time.
A change of the design, the testbench or the model rebuilds the set's binaries but does not run the kept tests again, so the set's folder must be deleted after such a change to run it again from the start.

The sweep prints one line per set and a closing line ``sweep: N sets passed, M failed``, and it exits non-zero when a set fails.

.. list-table::
   :header-rows: 1

   * - column
     - content
   * - directed, traces
     - tests passed of the tests run, with the random seeds counted as directed tests
   * - known
     - failing tests that are listed in ``dv/known_issues.txt`` and also fail at the default set, or are listed and the default set has no result for them
   * - time
     - seconds spent in the set's builds and tests, added up over every run of the set, so it is not a wall-clock time when tests ran in parallel
   * - failing
     - every failing test, marked ``(known)`` or ``(not run)``

A set passes when every test of it passes or is a known failure.
A listed test that fails at a set and passes at the default set fails the set.

At ``CT_ENTRIES`` 8 the three chains of ``sp_replacement`` (twelve producers) do not fit in the table.
The test then moves the PCs of the first chain into one set and those of the other two chains into another, so the third chain replaces the second.
The replacement in the source predictor is checked as at the other sizes, and the trigger of the second chain is expected to give no request.

Synthetic programs
------------------

The tests train the block through the ports with three loops, all in user mode under ASID 0x0011 unless a test says otherwise.
Training first sets ``epoch_length`` to eight demand misses per selected load and ``use_count`` to 15, presents one epoch of misses, then sets ``epoch_length`` to 65,535 so that the candidates stay selected, and commits the loop 200 or 300 times at four records a cycle.

.. list-table::
   :header-rows: 1

   * - program
     - loop
     - chain from a producer beat
   * - gather
     - ``ld a0,0(a1)``, ``slli a2,a0,3``, ``add a3,a2,a4``, ``ld a5,0(a3)``, ``addi a1,a1,64``, ``bne a1,a6``, with ``a4`` written once before the loop
     - three operations, request for ``a4 + 8 * word``
   * - list
     - optional ``ld a5,0(a0)``, then ``ld a0,8(a0)``, ``bne a0,zero``
     - one operation a hop, each request carrying a hop continuation
   * - table walk
     - ``ld t0,0(a0)``, ``slli t1,t0,6``, ``add a0,t1,a4``, ``bne t0,zero``
     - three operations a hop, self-feeding

A trigger is a demand beat of the root load whose line holds the chosen word at the beat's offset.

Tests
-----

Each test reads the event counters through APB at the end and checks the ones it names.
Latency is counted from the edge that samples the fill beat to the edge that raises ``cpf_l1_req_valid_s12``, which is one less than the edge that first samples it high.

.. list-table::
   :header-rows: 1

   * - test
     - drives
     - checks
     - specification section
   * - ``reset_alone``
     - reset while idle, an APB read set up during reset
     - every register at its header reset value, the read completes at the third edge after release
     - Clock and reset, Registers
   * - ``reset_mid_traffic``
     - asynchronous reset mid-cycle with chains, queue entries and a presented request
     - request still presented between the fall of ``rst_n`` and the next edge, outputs idle from that edge and through reset, counters zero, registers at reset, no request from pre-reset training
     - Clock and reset
   * - ``first_access_after_reset``
     - commit, demand, fill and APB inputs sampled at the second and third edges after release
     - only the third-edge demand misses count (a tree trigger becomes busy only for that load), the APB read at the first sampled edge has no wait state
     - Clock and reset
   * - ``reset_short_pulse``
     - every writable register away from its reset value, then ``rst_n`` low for 0.5 ns inside one low phase of ``clk``
     - no checker fires, every register reads its reset value after the release
     - Clock and reset, Registers
   * - ``reset_withdraw_edge``
     - ``rst_n`` falls 0.7 ns after an edge with a request and a probe presented against low ready and a ``CTRL`` write held by the request, then again in the access phase of a ``THETA`` read and of a ``THETA`` write
     - no output moves before the next edge (edge r), every output is idle from edge r to the release, the held write completes at the fourth edge after the release and takes effect, nothing is requested or probed after the reset, the read and the write complete at edge r without PSLVERR, the read with the value presented and the write with no effect
     - Clock and reset, Registers
   * - ``regs_reset``
     - reads of every offset after reset
     - header and specification agree on the map, reset values, PSLVERR and zero data on unmapped offsets, PSLVERR and no change on writes to ``ID`` and ``EVENT27``
     - Registers
   * - ``regs_rw``
     - all-ones, zero and three patterns to every RW register
     - read-back equals the written value masked by the header's fields, ``COUNTER_CLEAR`` reads zero
     - Registers
   * - ``latency_demand``
     - gather trained, one demand beat, idle block, ready high
     - request for the computed line within 12 cycles
     - Fill-to-request latency
   * - ``latency_hop``
     - table walk trained, a demand beat, then the prefetch fill of its hop
     - continuation request within 12 cycles of the hop fill
     - Fill-to-request latency, Execution
   * - ``latency_baseline``
     - gather with a friendly root, stride misses, the fill of a stride prefetch
     - correlation request within 12 cycles of the baseline fill
     - Fill-to-request latency, Triggering
   * - ``dr10_latency``
     - the three latency cases in one run
     - all three figures within 12 cycles
     - Fill-to-request latency
   * - ``dr1_asid``
     - list trained under two ASIDs, a hop of A in flight across a switch to B, a late beat of A, a supervisor beat on B's user entry
     - no request after the switch, ``EV_CONTEXT`` counted, a beat of B still triggers
     - Triggering, Correctness rules
   * - ``dr2_window_hold``
     - R1 presented with ready low, candidates behind it, a write disabling window 0
     - the write waits until R1 leaves and completes within two edges of it, nothing issues after it, ``EV_WINDOW`` counted
     - Registers, Queue, translation and issue
   * - ``dr3_phys_dup``
     - two virtual pages mapped to one physical page, two targets on one physical line
     - one request for the line, ``EV_DUP_QUEUE`` counted
     - Queue, translation and issue
   * - ``dr5_confidence``
     - gather with base zero: first-page results, DTLB misses, then non-canonical results and DTLB faults
     - first page and misses leave the entry issuing, non-canonical and fault drops reach zero confidence, exactly one probation chain in 16 triggers, its line never issued, the next trigger issues
     - Correlation table, Queue, translation and issue
   * - ``dr7_merged_target``
     - beats of p->val and then p->next for one line
     - only the second beat triggers
     - Fill snoop, Triggering
   * - ``dr8_tracker``
     - 16 hops demoted to L2, 17 L1 hops the L1 drops, 16 more after ``tracker_age``
     - demoted hops allocate nothing, the 17th allocation is refused and counted, entries age out
     - Queue, translation and issue, Arbitration
   * - ``tracker_age_lowered``
     - two table-walk hops with ready high and no automatic fills, each followed by the prefetch beat of its line, and for the second ``tracker_age`` written below 16 between 40 and 76 cycles after its request and the beat 20 cycles after the write
     - the first beat continues the walk, the second continues nothing, checked directly and by the reference model
     - Writes in operation, Issued-prefetch tracker
   * - ``dr12_demotion``
     - list hop at DRAM pressure 3, then an L1 fill of its line
     - request at L2, ``EV_HOP_DEMOTED`` once, no continuation
     - Arbitration
   * - ``corner_overwrite``
     - gather with ``lui a0`` between the root and its consumer
     - no edge written, no request
     - Detection
   * - ``corner_self_feeding``
     - list of 20 nodes, automatic fills
     - exactly 13 hop requests for one trigger
     - Execution
   * - ``corner_abort``
     - three partial trees cut by a trap, a flush and an ASID switch
     - ``EV_TREE_ABORT`` at least three, no edge, no request
     - Detection
   * - ``corner_base_change``
     - gather trained, then a new ``a4`` value committed, then retraining
     - no request with the old base, ``EV_SOURCE_UNCONFIDENT`` counted, requests with the new base after retraining
     - Execution
   * - ``corner_alias``
     - a second load PC with the root's cPC and another tag
     - no chain from the aliased entry, ``EV_ALIAS`` counted
     - Training, Triggering
   * - ``flush_ctx_inflight``
     - a hop in flight and queued chains behind a stalled port, then a flush, then a context switch
     - presented request cancelled, nothing issued after the event takes effect, no continuation, ``EV_FLUSHED`` counted
     - Commit port, Prefetch request
   * - ``priv_change``
     - list trained in S-mode, work in flight, a U-mode record under the same ASID
     - nothing issued after the change takes effect, a later S-mode beat starts nothing
     - Commit port, Correctness rules
   * - ``hop_duplicate``
     - list with p->val at offset 0 and p->next at offset 8
     - the chain continues for at least three hops
     - Queue, translation and issue
   * - ``dtlb_miss_fault``
     - one target page missing, one faulting
     - no request, one ``EV_TLB_MISS`` and one ``EV_TLB_FAULT``, a later trigger issues
     - DTLB probe, Queue, translation and issue
   * - ``friendly_fault_kept``
     - a friendly gather root with stride prefetches in the tracker, the fills of three stride lines whose targets fault, the fills of two more stride lines, then demand-beat triggers whose targets fault
     - ``EV_TLB_FAULT`` 3 and no request for the friendly faults, both later friendly fills issue as ``REQ_CORR_FRIENDLY`` with no ``EV_ZERO_CONFIDENCE``, and exactly three demand-beat faults take the entry from 3 to zero confidence
     - Response checks
   * - ``queue_full_ready_low``
     - 40 triggers while ready is low for 1,000 cycles
     - ``EV_QUEUE_FULL`` counted, no line twice, issued plus dropped equals chain starts, ``EV_ISSUED`` equals the port count
     - Queue, translation and issue
   * - ``noise``
     - gather trained, then random loaded values with a demand beat for every root load
     - fewer than one request per 1,000 instructions after the first 50,000
     - Correlation table

Random test
-----------

The random test (``+TEST=random``, file ``dv/tb/cpf_tb_directed_random.svh``) runs in the directed testbench and is checked by the same port monitor, reference model and bound checkers.
Every choice is drawn from the xorshift generator of ``dv/tb/cpf_tb_rng.svh``, seeded by ``+SEED=<n>``, so a seed always gives the same run.
``make test`` runs the 25 seeds of ``RANDOM_SEEDS`` in ``mk/random.mk`` (1 to 16, then 17, 31, 42 and 55, which reach cover crosses that the first 16 miss, and 106, 108, 109, 110 and 112, which reach cases of the reference model that the others do not) as ``test-random-s<n>``, each with ``RANDOM_LIST_ARGS`` (50,000 instructions), and ``make test TEST=random SEED=<n>`` runs one seed at the default length.
``RANDOM_ARGS`` passes weights to both, ahead of ``RANDOM_LIST_ARGS``, so its plusargs win.

Each seed builds two to four loop kernels at their own PCs and data regions and commits short runs of them in random order, so their loads stay hot and the tables train.
A stride kernel and a gather through ``mul`` build no chain, so when a seed draws only those, its first kernel is drawn again from the gather, pointer and list kinds without an unsupported operation.

.. list-table::
   :header-rows: 1

   * - kernel
     - loop
   * - gather
     - root load of any width and sign, a shift by an immediate or by a register (W form or not) or an unsupported ``mul``, an ``add`` (sometimes ``addw``) of the base, target load of any width and sign, pointer step by a random stride
   * - pointer
     - load from an array of pointers, then one to four dependent loads at random offsets, the last of any width and sign
   * - list
     - self-feeding ``ld a0,off(a0)`` over a shuffled list, sometimes with a value load before it
   * - stride
     - load of any width and sign by a random positive or negative stride, sometimes with an ``addiw`` of the value

A kernel can run at two PCs that share every cPC (bits 2 and 12 flipped) and differ in PC tag.
Noise records are mixed in: ``mul``, stores, floating-point loads, branches, no-ops and shifts with a non-RV64 immediate pattern.
Every load and store gives a demand access, a filled miss gives a demand beat (merged with a prefetch's requester when the line was prefetched), and a prefetched line that is hit gives ``DEMAND_PREFETCH_HIT`` and a used event.
Filled misses and issued L1 requests get their beats, of all sources, at random delays, so fills come out of request order, and an issued L2 request can get a used or unused L2 event.
The other ports change at random: request ready, DTLB ready and response delay, DTLB misses and faults (status 3 included), poisoned beats, DRAM pressure, used and unused feedback at both levels, and APB writes of ``CTRL``, ``THETA``, ``EPOCH``, ``EXTRACT``, ``CONF``, ``ARBITER``, ``BASELINE`` and the windows.
Three in four DTLB status changes hit the page of the latest probe and the others a random kernel page, and all of them are cleared together at the same rate.
Flushes, traps, context switches over ten ASIDs (more than the ASID map holds) and privilege changes without an event record land at whatever lane the commit queue gives them, and the lanes a cycle change every run.
The block is reset in mid-traffic, and a commit record, a demand access, a fill beat and a feedback event are sampled at the first edge after the reset while an APB read set up in reset completes.
``COUNTER_CLEAR`` is not written, because a clear is only defined while the block is idle.

.. list-table:: Plusargs
   :header-rows: 1

   * - plusarg
     - default
     - meaning
   * - ``RANDOM_INSNS``
     - 150000
     - committed instructions of the run
   * - ``W_FLUSH``, ``W_TRAP``, ``W_SWITCH``, ``W_PRIV``
     - 8, 5, 5, 4
     - events per 10,000 records
   * - ``W_NOISE``
     - 1500
     - noise records per 10,000 records
   * - ``W_APB``, ``W_RESET``
     - 40, 5
     - register writes and resets per 1,000 kernel runs
   * - ``W_UNSUPPORTED``, ``W_ALIAS``
     - 2000, 2500
     - kernels per 10,000 with an unsupported operation, and with an aliasing second PC
   * - ``W_TLB_MISS``, ``W_TLB_FAULT``
     - 30, 30
     - page status changes per 10,000 kernel runs
   * - ``W_TLB_READY``, ``W_PRESSURE``, ``W_FEEDBACK``
     - 200, 50, 300
     - changes of DTLB ready and delay, of DRAM pressure, and random feedback events per 10,000 cycles (``W_FEEDBACK`` also gives the L2 events of ten times as many per 10,000 L2 requests)
   * - ``P_MISS``, ``P_FILL``, ``P_POISON``, ``P_READY``
     - 40, 90, 3, 70
     - percent of accesses that miss, of misses and requests that are filled, of beats that are poisoned, and the starting request ready rate
   * - ``P_EARLY``
     - 0
     - percent of the L1 friendly-producer requests that the L1 reports evicted unused as soon as they issue. At 0 no draw is made, so the seeds keep their stimulus
   * - ``RANDOM_TRACE``
     - off
     - prints every context change, probe, response, request, fill, demand access and register write

At the end the test lets the block go idle, reads the counters and prints one ``random measured seed <n>`` line with its instructions, issued and cancelled requests, chain starts, resets, register writes and events, and one with every nonzero counter summed over its resets (the counters read before a reset are read with traffic running).
A seed fails when it issues no request or starts no chain, besides the checks of every test.
``+RANDOM_TRACE`` with a short ``RANDOM_INSNS`` is the usual way to study a failing seed, because a seed gives the same run up to the instruction count at which it is cut.

``RANDOM_ARGS=+P_EARLY=100`` was run once, on the revision that added the weight, at seeds 1, 2, 3, 6, 7 and 8 to bring early lookups into the random test.
Seeds 3, 6 and 7 passed with no early lookup.
Seed 1 gave 83 early-counter events and 13 early lookups, all allowed at either level, and refused two friendly requests at L2 that the model never predicted. Their fill hit a tracker entry that the block filled with a friendly trigger naming entry 34, where the model's trigger of the same cPC names entry 35 and the model holds no trigger for that line.
Seed 8 refused two friendly requests at L2 of a lookup whose trigger names entry 32 in the block and entry 35 in the model, and seed 2, then a listed known issue, refused correlation requests of requester 0.
These are refusals of the kind listed for seeds 14 and 31 (a friendly producer that the block holds in another way of its set than the model) and not of the early rule, whose level the model allowed in every early lookup, but their cause is not decided and the runs are not in ``RANDOM_SEEDS``.

Seeds 101 to 116 were run at 150,000 instructions (``make test TEST=random SEED=<n> RANDOM_ARGS=+RANDOM_INSNS=150000``), which took 19 to 59 s a seed in the last run, and they are not in ``RANDOM_SEEDS`` because of that time.
All 16 pass on this revision.
Three of them failed on earlier revisions, two for faults of the reference model and one for a gap in the specification.
Seed 108 refused a hop request at cycle 24,841 (0x401e08 at L1, requester 5, load ID 42): the model split the hop budget of an entry whose second successor only a tree that the model is unsure of had added, while the block ran the first successor with the whole budget. Seed 110 ended on a drop-count mismatch, because the model counted no possible late hold for a demand start that only an alternative tree gives.
Seed 112 refused a request at cycle 28,719 (0x405512 at L1, requester 0, load ID 33) while the specification did not give the length of a selection. The block ends its epochs every 51 cycles when their count is reached sooner, because its selection runs for 50 cycles after the epoch end, while the model let an epoch end with the scan of the last sample entry, so their candidate tables drifted apart. The specification now gives that length (Sample table), and the model follows it.

A seed that fails stops at ``$fatal`` and writes no coverage data, so the cover points that only the random seeds reach stay at zero in ``make coverage`` while the seeds fail.

Cover points
------------

Each cover point is reached by the test named beside it.

.. list-table::
   :header-rows: 1

   * - cover point
     - test
   * - held window write waiting behind a presented request
     - ``dr2_window_hold``
   * - cancelled transfer after a flush, a context switch and a privilege change
     - ``flush_ctx_inflight``, ``priv_change``
   * - queue full with ready low
     - ``queue_full_ready_low``
   * - two virtual lines on one physical line
     - ``dr3_phys_dup``
   * - probation chain passing and restoring confidence
     - ``dr5_confidence``
   * - tracker full and tracker entry aged out
     - ``dr8_tracker``
   * - hop demoted to L2
     - ``dr8_tracker``, ``dr12_demotion``
   * - chain ended by its budget
     - ``corner_self_feeding``
   * - non-first MSHR target triggering
     - ``dr7_merged_target``
   * - APB access in progress at reset release
     - ``reset_alone``
   * - flush, trap, context switch and privilege change, each with every chain context idle, with a start queued, with a context in EXEC1 and with one in EXEC2 (``cover_<event>_chain_<state>``)
     - random seeds
   * - drop by requester (``cover_<reason>_<requester>``): ``EV_THROTTLED`` and ``EV_DISABLED`` at the arbiter for all six requesters, ``EV_CONTEXT`` and ``EV_QUEUE_FULL`` for all six, ``EV_NONCANONICAL`` and ``EV_FIRST_PAGE`` for the three correlation requesters, ``EV_PAGE_CROSS`` for the stride engine (stream and spatial candidates never leave their trigger's page, so the engine has no page-crossing drop to count)
     - random seeds

The counters carry no requester, so a drop is put on a requester only when every candidate offered to the arbiter or inserted in the queue in the four cycles before it came from that requester.
The drops decided after translation (``EV_TLB_MISS``, ``EV_TLB_FAULT``, ``EV_WINDOW``, ``EV_DUP_FILTER``, ``EV_LATE``, ``EV_PROBATION``, ``EV_FLUSHED``) and ``EV_DUP_QUEUE``, which is also decided at the response, are not crossed with the requester.

A drop is put on a correlation requester only in a window in which no other requester offered a candidate, and the stride, stream and spatial engines offer candidates in most cycles of the random test, so the drop crosses of requesters 4 and 5 are rare.
On an earlier revision, the passing listed seeds of ``make test COVERAGE=1`` (seeds 1 to 16, 31 and 55, before seeds 17, 106, 108 and 112 were listed) reached 43 of the 47 crosses.
Four were not reached there. To look for them, seeds 17 to 24 and 101 to 116 were run once with coverage data at 50,000 instructions, and the 17 of them that passed wrote data (seeds 18, 23, 106, 108, 109, 110 and 112 stopped at a refusal):

* ``cover_disabled_corr_friendly`` needs friendly-producer chains offered while the correlation engine is disabled and no baseline engine offers, which takes a ``CTRL`` write that clears the baseline enables too while prefetches with friendly triggers are in flight. Seeds 17 and 24 reach it, so seed 17 is listed.
* ``cover_disabled_stride`` needs stride candidates offered after a ``CTRL`` write clears the stride enable, with no stream or spatial candidate in the four cycles before. The same demand accesses train all three engines, and the stride engine reads its enable two cycles after the access, so its candidates of a disabled cycle are rare. None of those seeds reaches it.
* ``cover_throttled_stride`` needs the stride requester at a class whose action under pressure is drop, and the load usefulness counters keep the useless stride loads silent, so the stride class stays high and its candidates come beside stream and spatial ones. None of those seeds reaches it.
* ``cover_throttled_corr_hop`` needs a hop candidate dropped by throttling in a window with no other offer, and hop candidates are few and come while baseline candidates are offered. None of those seeds reaches it, as before on seeds 1 to 60.

``W_APB=400`` with ``W_PRESSURE=400`` reaches ``cover_disabled_stream`` in three of seeds 1 to 8, and neither weight was raised by default because that would change the run of every listed seed.
In the last ``make coverage`` run, on this revision with every listed seed passing, the random seeds reach 44 of the 47 crosses. ``cover_throttled_stride`` is reached, and ``cover_disabled_stride``, ``cover_throttled_corr_hop`` and ``cover_disabled_stream`` are not.

Design review findings
----------------------

.. list-table::
   :header-rows: 1

   * - finding
     - covered by
   * - 1, fills start chains across address spaces
     - ``dr1_asid``, monitor context rule
   * - 2, a request checked against a window leaves after the window is disabled
     - ``dr2_window_hold``, monitor held-write rule
   * - 3, the queue holds one physical line twice
     - ``dr3_phys_dup``, monitor duplicate rule
   * - 4, detector FIFO overflow aborts the tree
     - not covered here (detector unit test and trace runs)
   * - 5, zero confidence is permanent
     - ``dr5_confidence``, ``noise``
   * - 6, base register written before the loop
     - ``latency_demand`` and every gather test, ``corner_base_change``
   * - 7, a demand fill names the wrong load
     - ``dr7_merged_target``
   * - 8, tracker entries that never clear
     - ``dr8_tracker``
   * - 9, every candidate marked aliased
     - every training run (trees recorded), ``corner_alias``
   * - 10, fill found through the tracker misses the clock
     - ``latency_demand``, ``latency_hop``, ``latency_baseline``, ``dr10_latency``
   * - 11, storage over budget
     - not covered here (synthesis flop count)
   * - 12, a demoted hop waits for a fill
     - ``dr12_demotion``, ``dr8_tracker``
   * - 13, alias protection lapses
     - ``corner_alias`` covers the candidate-table case only
   * - 18, a request checked under the old window leaves after the write
     - ``dr2_window_hold``, ``dr2_window_second_entry``
   * - 19, random-value chains that land in valid data are not silenced
     - ``shadow_recover``, ``requester_throttle``, ``noise``
   * - 20, the late counter blocks hops
     - ``hop_after_late``, ``late_held``
   * - 21, a continuation lost behind its issued sibling
     - ``hop_duplicate``, ``hop_sibling_issued``, ``hop_filter_collision``, ``hop_hash_collision``
   * - 22, the insertion cycle misses the clock
     - not covered here (synthesis), ``latency_demand``, ``latency_hop``, ``latency_baseline``
   * - 30, runs of 14 to 17 lines keep their usefulness
     - ``stride_buffer_runs``, ``stride_two_loads``
   * - 31, replacement restores usefulness
     - ``stride_useless_reallocated``
   * - 32, a break without an open test
     - ``stride_two_breaks``
   * - 33, no test opens at stride_distance 0
     - ``stride_distance_zero``, ``stride_probe_return``
   * - 34, an aliased outlier silences a useful stream
     - ``stride_alias_outlier``
   * - 35, early lookups in a period that divides 16 keep one entry from its turn
     - ``early_turn_per_entry``, and ``late_turn_per_entry`` and ``late_turn_alternate`` for the late-turn count
   * - 36, a new owner inherits the unused evictions of the old owner's lines
     - ``early_owner_inherited``, listed as a known issue
   * - 37, unused evictions after a phase make a useful entry early
     - ``early_phase_evictions``, listed as a known issue
   * - 38, shadow entries of L2 starts expire before their lines are used
     - ``early_shadow_expiry``, listed as a known issue
   * - 39, an early-counter event beside a hidden allocation of its entry
     - ``early_event_allocation``

Coverage-hole tests
-------------------

Five further tests reach the classifier, the replacement rules and the late window check.
``decode_classes`` trains one group of instruction classes after each reset and learns each root until it has recorded two trees.
For every supported operation and for ``flw`` and ``flh``, two loaded values each give one request, whose address comes from an RV64 evaluator in the test.
The values of an operation are chosen so that a wrong shift width, immediate extension or W-form rule moves at least one of its requests to another line or to an invalid address.
For AMO, LR/SC, CSR, floating-point compare and floating-point-to-integer instructions, and for multiply, divide and bit-manipulation instructions in the opcode spaces of the supported operations, the test checks that no edge is written and no request leaves.
``table_full_set`` fills one correlation set with four list producers, lowers one of them with a DTLB fault, and shows at the port that a fifth producer replaces the lowest-confidence entry and that a producer learned again at equal confidence replaces the oldest.
``sp_replacement`` trains nine consumers with predicted operands under three roots, and the root whose source-predictor entry was replaced ends its chain with ``EV_SOURCE_UNCONFIDENT`` while the other two still issue.
``asid_map_full`` runs eleven ASIDs through the eight-entry map: a recently used context keeps its entries, and a context whose tag was reallocated starts no chain after it returns.
``window_at_response`` maps DTLB hits to pages at, above and between enabled windows, and checks that base and limit are inclusive and that each hit outside every enabled window is dropped and counted ``EV_WINDOW``.

.. list-table::
   :header-rows: 1

   * - test
     - checks
     - specification section
   * - ``decode_classes``
     - request addresses follow RV64 semantics, unsupported classes write no edge and issue nothing
     - Commit port, Detection, Execution
   * - ``table_full_set``
     - lowest confidence is replaced first, then the oldest allocation
     - Correlation table
   * - ``sp_replacement``
     - the replaced consumer ends its path with ``EV_SOURCE_UNCONFIDENT``
     - Source predictor
   * - ``asid_map_full``
     - least-recently-used victim, and the evicted context starts no chain
     - Commit port
   * - ``window_at_response``
     - outside pages dropped and counted ``EV_WINDOW``, base and limit inclusive
     - Queue, translation and issue

Revision tests
--------------

These tests cover the requester IDs, the late and early counters with their turn counts, the recent bits of the correlation table, the shadow filter, extractor back-pressure and continuation attach.
Their expected values come from the rules of the specification, and the reference model checks every request and drop count as in the other tests.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``late_drop``
     - gather trained, a demand access to the target's line, then the trigger
     - no request, ``EV_LATE`` 1, a later trigger still issues
   * - ``late_held``
     - three late drops, then sixteen triggers of the same entry
     - ``EV_LATE`` 3, the first fifteen held (``EV_LATE_HELD`` 15), the sixteenth issues and the next one issues again
   * - ``requester_ids``
     - list walk with automatic fills, a merged demand beat, used and unused feedback on both levels
     - node 1 carries ``REQ_CORR_DEMAND`` and later nodes ``REQ_CORR_HOP``, every prefetched beat carries the requester of its request
   * - ``requester_throttle``
     - demand-beat triggers until 256 requests issue with no used feedback, then a demand trigger and the fill of a tracked node
     - every trigger that gave no request is counted ``EV_LATE``, the demand candidate issues nothing and is counted ``EV_SHADOW`` or ``EV_THROTTLED``, the hop issues with ``REQ_CORR_HOP``
   * - ``shadow_recover``
     - the demand-beat requester taken to LOW, then batches of sixteen candidates whose lines the core then misses more than 100 cycles later
     - nothing issues before the sixteenth ``EV_SHADOW``, after each batch the ``EV_SHADOW`` count that the sample state gives for lone candidates from all ones (4 after the first batch), the requester issues again after the sixteenth
   * - ``shadow_two_loads``
     - two stride loads whose load IDs differ take the stride requester to LOW at degree 1 (every other request of each load reported used, ``accuracy_low`` 255), then trigger in turn at degree 4 and distance 10 in runs of fresh pages, each candidate alone at the arbiter, ``accuracy_high`` 16 times the inserts of the second load in the first window, and every line of the second load demanded once by a miss after the last trigger that makes it, none of the first load's
     - the 16th insert at the 218th candidate with 12 inserts of the first load and 4 of the second (the candidate order has a period of 8), ``EV_SHADOW_USE`` 4, ``EV_SHADOW`` 16, ``EV_THROTTLED`` 202, and the first stride request for the candidate after the 16th insert
   * - ``shadow_turns_meet``
     - one load takes the stride and then the stream requester to LOW, each engine alone at degree 1, then two stride candidates and one stream candidate alone, then both engines at degree 4 in eight runs, every run after the falls on a fresh page within one block of 4,096 lines so that no two of its lines share a line hash (stream lines 1 to 4 ahead, which the load reads, stride lines 10 to 13 ahead, which it never reads), ``accuracy_high`` 16
     - ``EV_SHADOW`` 3 and no ``EV_THROTTLED`` for the lone candidates, the stream one being the first insert of its shadow window. The specification gives only the cycle of each engine's first candidate, so the runs at degree 4 are checked against bounds of the rule: 217 to 232 stream shadow candidates (``EV_SHADOW`` and ``EV_THROTTLED`` less the 320 of stride) up to the 16th insert, because each of the 15 eligible states of the stream requester loses at most once, ``EV_SHADOW`` 34 to 36 (15 of stream and 19 to 21 of stride, which holds at most once for each stream insert), ``EV_SHADOW_USE`` 1 to 15, the first stream request for the stream candidate after the 16th insert, and no stride request. A pick in fixed input order that keeps the loser's state can also meet these bounds, so the test does not check the order of the shadow pointer
   * - ``extractor_backpressure``
     - 32 demand beats on consecutive cycles
     - no ``EV_START_FULL``, every beat issued, counted ``EV_TRIGGER_BUSY`` or ``EV_QUEUE_FULL``, no line twice, requests in beat order
   * - ``hop_hash_collision``
     - two lists whose first nodes differ in VA bits 6 and 22 (one recent-line filter hash), the first translated and held at the port
     - the second node counted ``EV_DUP_QUEUE``, the first node's fill continues only its own list, and a beat of the second node's line continues the second list as ``REQ_CORR_HOP``
   * - ``hop_sibling_issued``
     - a gather request brings a list node's line, then the list's chain reaches it
     - one ``EV_DUP_FILTER``, no second request, the beat of the node's line continues the walk as ``REQ_CORR_HOP``
   * - ``hop_filter_collision``
     - as ``hop_sibling_issued`` with the gather line on the node's filter-hash twin
     - the twin's fill continues nothing, the node's own beat continues the walk
   * - ``hop_after_late``
     - a tracked walk node, then three late demand triggers of the same entry
     - one later demand trigger is held, the node's prefetch fill hops on for four nodes and ``EV_LATE_HELD`` stays 1
   * - ``hop_attach_response_cycle``
     - list trained, stride degree and distance 1, then four runs, each a stride candidate granted at DRAM pressure 3 (so queued at L2) whose probe is answered after a set DTLB delay, and with the pressure back at 0 the demand beat of a list head. In the first run the stride line lies away from the list, and the run measures when the list's candidate is inserted and when a passing response reaches the request port. In the other three the stride line is node 1's and the delay makes the response pass in the insertion cycle of the list's candidate, then one and two cycles after it
     - the first of the three runs meets the response cycle, and each gives one request for the line at L1 as ``REQ_STRIDE``, presented in the cycle after its response, with no probe for the list's candidate, ``EV_ISSUED`` 1, ``EV_HOP_ISSUED`` 1, ``EV_DUP_QUEUE`` 1 and ``EV_HOP_DEMOTED`` 0, and the line's fill then brings node 2's request as ``REQ_CORR_HOP`` at L1 (``EV_ISSUED`` and ``EV_HOP_ISSUED`` 2)
   * - ``dr2_window_second_entry``
     - R1 in window 0 presented with ready low, R2 in window 1 translated behind it, three window-1 responses delayed, then a write disabling window 1
     - R1 leaves, nothing of window 1 leaves, ``EV_WINDOW`` 4
   * - ``friendly_lead_pulled``
     - gather trained with a friendly root, one iteration a tree window, then stride prefetches of the root (reported used) whose fills carry index words. The first three friendly requests are evicted unused on the L1 port. Of the next seventeen, the 16th is reported used on the L1 port and the 17th evicted unused on the L2 port, and an unused eviction of a demand-beat request with the root's index and one of a friendly request with the root's index plus ``CT_ENTRIES`` are sent on the L1 port. The second of the next two friendly requests is evicted unused on the L1 port, and fifteen more follow. Last, the line of the 15th of those is reported used, and an L1 unused eviction of the first of the two is sampled at the edge of one friendly beat, with a second beat at the next edge. A poisoned friendly beat and fifteen more friendly requests follow
     - every friendly request carries ``REQ_CORR_FRIENDLY`` and the root entry index (its set x 4, the first way of the set), the first three at L1, the next fifteen at L2, the 16th at L1 and the 17th at L2, the next two at L1, then fourteen at L2 and the 15th at L1 (the lookups at counter 2 leave the early-turn count at 1), the beat of the eviction's edge at L1 and the next one at L2, no request of the poisoned beat and then fourteen at L2 and the 15th at L1 (a poisoned beat is no early lookup), and the model's prediction of all 54 friendly requests exact. It passes at seeds 1 to 10, and at seed 1 with ``CT_ENTRIES`` 8 and 128
   * - ``table_dead_set_lockout``
     - three list producers whose cPCs share one set, each trained one tree a window and raised to confidence 3 by two requests, then four rounds of a gather ``ld a0``, ``addi a3,a0,64``, ``ld a5,0(a3)`` whose load and add fall in the same set, each round one tree followed by a demand beat of the gather's load, and last a beat of each producer
     - one ``EV_TREE_RECORDED`` and two ``EV_EDGE_WRITTEN`` per round, no request after the first round (the add takes the load's way, the only one below confidence 3, and clears the recent bits of the other three), one request after each later round for the target's line as ``REQ_CORR_DEMAND`` at L1 with load ID set x 4 (the load takes the first producer's way, the oldest of the ways that are not recent), then no request of the first producer and one of each other, and the model's prediction of all 11 correlation requests exact. It passes at seeds 1 to 4, and at seed 1 with ``CT_ENTRIES`` 8 and 128
   * - ``late_turn_per_entry``
     - two list producers, each trained one tree a window and given one request, then three late drops of each (the first node demanded before the beat), then fifteen on-time beats of the first producer and one of the second, six times, and ten more beats of the second
     - every beat against its own entry's late counter and late-turn count: the first fifteen beats of each producer held, the 16th of each issues, and every later beat of the first issues because its verdict took the counter to 2, ``EV_LATE`` 6, ``EV_LATE_HELD`` 30 and ``EV_ISSUED`` 76, each request ``REQ_CORR_DEMAND`` at L1, and the model's prediction of all 78 requests, the 6 late drops and ``EV_LATE_HELD`` exact. It passes at seeds 1 to 4
   * - ``late_turn_alternate``
     - as ``late_turn_per_entry`` up to the late drops, then twenty on-time beats of each producer in turn
     - the first fifteen beats of each producer held and its 16th to 20th issue, ``EV_LATE_HELD`` 30 and ``EV_ISSUED`` 10, and the model's prediction exact. It passes at seeds 1 to 4
   * - ``early_turn_per_entry``
     - two friendly gathers whose roots differ in cPC bits 3:0 and lie alone in their sets, one iteration a tree window, stride prefetches of each root (reported used) whose fills carry index words, three friendly requests of each root evicted unused on the L1 port, then seventeen friendly lookups of each root in turn
     - every friendly request carries ``REQ_CORR_FRIENDLY`` and its own root's index (set x 4), the first three of each root at L1, then the 16th early lookup of each root at L1 and its other sixteen at L2, and the model's prediction of all 40 friendly requests exact. It passes at seeds 1 to 4
   * - ``early_owner_inherited``
     - the friendly gather of ``friendly_lead_pulled`` in process A, three friendly requests at L1 that are not reported, then eight context switches, one a commit cycle, which give A's context tag to process B, the same gather trained in B, and the three lines of A evicted unused on the L1 port before B's first friendly request, then sixteen friendly lookups of B
     - every request carries ``REQ_CORR_FRIENDLY`` and the root index (set x 4), so B's root has A's way, A's three at L1, and the model's prediction of all 19 exact. It measures B's lookups at L2 (15 of 16, the 16th at L1) and then asserts that none is at L2, the outcome of the allocation bit of design review finding 36, so it fails on this revision and is listed as a known issue
   * - ``early_phase_evictions``
     - the same gather, a phase of 30 friendly lookups whose L1 lines are reported used during the phase except every tenth, those three evicted unused 100 cycles after the phase, then a phase of 20 lookups whose L1 lines are reported used as they arrive
     - every request carries ``REQ_CORR_FRIENDLY`` and the root index, the first phase at L1, and the model's prediction of all 50 exact. It measures the second phase's lookups at L2 (15 of 20, the first L1 start at its 16th lookup) and then asserts that none is at L2, the outcome of the issue charge and used credit of design review finding 37, so it fails on this revision and is listed as a known issue
   * - ``early_shadow_expiry``
     - the same gather, three friendly requests evicted unused, then friendly lookups with no line used until ``REQ_CORR_FRIENDLY`` has issued 256, then 32 friendly fills, then 1,000 demand misses of lines whose line hash no candidate shares, and last a demand miss of every candidate's line
     - 256 friendly requests (238 of them at L2), no request after the 256th, a chain start for each of the 32 fills, each counted ``EV_SHADOW`` or ``EV_THROTTLED``, at least one ``EV_SHADOW``, and every request and drop predicted by the model. It measures ``EV_SHADOW_USE`` (0) and then asserts that it is not 0, the outcome of the longer life of an L2 start's shadow entry of design review finding 38, so it fails on this revision and is listed as a known issue
   * - ``early_event_allocation``
     - the set of ``table_dead_set_lockout`` with the gather's load a friendly producer, the first recording, then the second, whose key takes way 0 over the first producer, with an L1 unused eviction of ``REQ_CORR_FRIENDLY`` naming way 0 sampled five edges after the closing record, two more such events after 100 cycles, then a friendly fill of a stride prefetch of the load and a beat of each producer
     - the event five edges after the closing record, the model's early counter of way 0 from 0 to 1 after it and from 2 to 3 after the two later events, the friendly request with ``REQ_CORR_FRIENDLY`` and load ID set x 4 at either level and allowed by the model, no request of the first producer and one of each other, and the model's prediction of the 8 producer requests exact. At seed 1 the block starts the friendly chain at L2, so it counted the first event for the new owner

Demanded-entry tests
--------------------

These tests cover the demanded-entry rule of the queue (Queue, translation and issue, Demanded entries) and the edits it made to the request port's cancel, ``EV_LATE``, the loading of the request register, the late verdicts and the same-cycle order.
Most of them hold ``l1_cpf_req_ready_s12`` low after one gather request has been presented, so that later entries are translated and wait behind it, and then drive a demand access to the line of a waiting entry from a load PC that trains nothing.
A waiting entry that is never presented while the port is held, and is not transferred once ready is high again, was never presented.
A late verdict cannot be seen at the ports, so the tests that need one give the root entry three of them and then show through ``EV_LATE_HELD`` that its next demand trigger is held back (Correlation table, late counter).

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
     - rule
   * - ``demanded_entry_dropped``
     - three ready demand-beat entries behind the held request, each demanded once: lane 0 with a miss, lane 1 with a hit beside a miss of another line, lane 0 with a prefetch hit
     - ``EV_LATE`` rises by one for each, the held request stays presented without cancel, none of the three is ever transferred, the next trigger of the entry is held (three late verdicts), and only the held request is issued
     - Demanded entries, Late verdicts
   * - ``demanded_friendly_dropped``
     - a friendly gather root with stride prefetches in the tracker, then two friendly candidates behind the held request from the fills of two stride lines, and a demand access of the first candidate's line beside one of another line
     - ``EV_LATE`` 1, the demanded friendly entry is never transferred, the other one issues as ``REQ_CORR_FRIENDLY``
     - Demanded entries
   * - ``demanded_hop_kept``
     - a list node issued with its continuation, another walk's first node presented with ready low, the node's fill, then demand accesses of the presented line and of the waiting hop candidate's line in one cycle
     - no ``EV_LATE`` and no cancel, because both entries hold a continuation, both lines issue (the hop as ``REQ_CORR_HOP``), and the fill of the hop line continues the walk
     - Demanded entries (entries with a continuation)
   * - ``demanded_attach_kept``
     - gather and list trained, a walk's node 1 issued, a gather entry on node 2's line demanded while its probe waits 40 cycles, then the fill of node 1
     - the hop is counted ``EV_DUP_QUEUE`` and hands its continuation to the gather entry, which is then no longer demanded, so there is no ``EV_LATE``, the line issues once as ``REQ_CORR_DEMAND``, and its fill continues the walk
     - Demanded entries, Hop continuations
   * - ``demanded_request_cancel``
     - three rounds, each a gather request presented with ready low and then a demand access of its line (a miss, a hit on lane 1, a prefetch hit), in the first round after a demand access of another line
     - no cancel for the other line, cancel low up to edge t+2 and high from edge t+3 for a demand sampled at edge t and held until ready rises, one transfer with cancel high that the L1 model neither fills nor records, ``EV_LATE`` one a round and no ``EV_ISSUED``, then the next trigger held (three late verdicts)
     - Prefetch request, Demanded entries, Late verdicts
   * - ``demanded_cancel_entry_held``
     - a request presented with ready low and cancelled by a demand access, then 16 gather candidates eight cycles apart
     - the last candidate finds the queue full (``EV_QUEUE_FULL`` 1) because the cancelled request keeps its entry until it is accepted, then one cancelled transfer, the other 15 lines issued once, ``EV_LATE`` 1 and ``EV_ISSUED`` 15
     - Demanded entries (entry freed at acceptance)
   * - ``demanded_recheck_skipped``
     - ten ready gather entries behind a request presented with ready low, a held write that disables window 0, demand accesses of the six oldest entries over three cycles, and ready raised so that the write completes two cycles after the last of them
     - the demanded entries still waiting when the write completes are skipped by the recheck, so ``EV_LATE`` 6 and ``EV_WINDOW`` 4, and none of the ten is presented
     - Demanded entries (recheck), Held writes
   * - ``demanded_baseline_kept``
     - six misses one line apart with stride and stream enabled and ready low (stride lines 15 to 18, stream lines 6 to 10 of the page), a gather entry behind them, then demand hits on all ten lines
     - ``EV_LATE`` 1 for the gather entry only, every stride and stream line issued once with its own requester, no cancelled transfer, the gather line never transferred
     - Demanded entries
   * - ``demanded_probation_kept``
     - ``conf_init`` and ``probation_period`` 0, DTLB responses 20 cycles late, a probation entry demanded while its probe waits, then an ordinary entry demanded in the same way, then a trigger with prompt responses
     - the probation entry counts ``EV_PROBATION`` and not ``EV_LATE``, the ordinary entry is translated and then dropped ``EV_LATE`` without being presented, the last trigger issues (confidence restored and not lowered)
     - Demanded entries, Response checks
   * - ``demanded_one_per_cycle``
     - three rounds, each two ready entries behind the held request demanded in one cycle on both lanes, while ``EV_LATE`` is read over APB every three cycles, each round one cycle later against the reads
     - every round ends with ``EV_LATE`` 2 higher and no read more than 2 higher, at least one read between the two drops shows exactly 1, none of the six entries is ever transferred
     - Demanded entries (at most one a cycle)
   * - ``demanded_cancel_flush``
     - two late drops in the probe cycle, then a request presented with ready low, demanded, cancelled, and a flush before it is accepted
     - one transfer with cancel high, ``EV_FLUSHED`` 1, no ``EV_LATE`` and no ``EV_ISSUED``, and the next trigger issues (no late verdict, so the counter stayed at 2)
     - Demanded entries, Flush, context and privilege

Stride usefulness tests
-----------------------

The first five tests come from the design review of the stride step rule and usefulness test (findings 30 to 34), and the last three from the load usefulness table of the stride engine (Chios-PF interface specification, Load usefulness).
Each drives demand accesses of one or more load PCs with the stride engine alone enabled.
An access has the outcome ``DEMAND_MISS``, except in ``stride_distance_zero``, ``stride_alias_outlier``, ``stride_two_loads`` and ``stride_probe_return``, where an access of a line that a stride request of its load brought is a prefetch hit and the L1 reports the line used in the same cycle.
The expected values of the first five are the behaviour that each finding asks for, so a test whose finding is open can fail, and a failing one is listed in ``dv/known_issues.txt``.
Those of the last three follow from the counter rule: a load starts at 8, pays 1 for each issued request and earns 2 for each used line, and a trigger of a load at 0 issues only as the probe, one in 64 silenced triggers of its own entry, with its last candidate only.
The probe makes the candidate furthest ahead because at stride_distance 0 the first candidate of a trigger is the line that its own access has just demanded, so a probe of that line could never bring the load a used line.
The block and the reference model both keep a probe count for each entry, and no test of this section is listed in ``dv/known_issues.txt``.
``stride_two_loads`` and ``stride_probe_two_loads`` fail on a block with one probe count for every load, and both pass on this revision in the default configuration (``make test``).

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``stride_buffer_runs``
     - one load reads 20 buffers of 16 lines at stride 64 on new pages, with the L1 reporting each stride request used when its line lies in the buffer and evicted unused otherwise, then another load streams over 40 lines
     - at least one stride request in the page of the long stream
   * - ``stride_useless_reallocated``
     - eight runs of six accesses 128 bytes apart on new pages, each followed by one missing access of each of 16 other load PCs
     - no stride request in the pages of runs 2 to 7
   * - ``stride_two_breaks``
     - a run of six accesses 128 bytes apart, one outlier access, then a run of six on the next 64 KB page
     - requests for both candidates of the second to sixth access of the last run
   * - ``stride_distance_zero``
     - three runs of six accesses 128 bytes apart, 2 cycles apart, stride_distance set to 0, then a run of 80 accesses 40 cycles apart whose lines are reported used
     - the silenced triggers of the short runs, computed from the accept edges seen at the request port (a trigger sampled at edge t reads 8 less the load's requests accepted at edge t or before, held at 0), give the probe as access 64 less that count (access 61 at seeds 1 to 3), with a request for its line. The return is the first later access reported used, whose own trigger reads the raised counter, and every access from there on must have a stride request. ``EV_LOAD_SILENCED`` must be the short runs' count plus the return access less 2, with the run length of 80 in place of the return access when none comes (81 at seeds 1 to 3)
   * - ``stride_alias_outlier``
     - one load streams over 64 lines at stride 64 and its lines are reported used, and after every 10th access a load on another PC with the same cPC reads one fixed address
     - a stride request for each line from line 30 on
   * - ``stride_two_loads``
     - two loads with their own load IDs in rounds of four accesses of a load whose lines are evicted unused and one access of a stream whose lines are used, 200 rounds at stride 64 with page crossing allowed
     - at most 29 requests of the useless load (8, a pipeline margin of 8 and one line for each 64th of its 797 triggers), no ``EV_SHADOW`` or ``EV_THROTTLED``, and a request for every stream line from line 100 to the end
   * - ``stride_probe_return``
     - seven runs of ten accesses 128 bytes apart on new pages with their lines evicted unused (8 requests in run 0, each of its seven triggers reading at least 1, so the counter is 0 after it and the 54 triggers of runs 1 to 6 are silenced), then a stream of 120 lines at stride 64 whose lines are used
     - no request in runs 1 to 6, of stream lines 17 to 37 only line 26 (the probe, the stream's 15th access), and a request for every stream line from line 86 on, the first line from which every line is requested for any issue latency and for used events up to three accesses late
   * - ``stride_probe_two_loads``
     - ``stride_degree`` 4, ``stride_distance`` 1 and accuracy thresholds 0, two loads whose load IDs differ in bits 1 and 2 (strides 64 and 192 bytes) alternating on lane 0, 24 cycles apart, with no line used until both counters are 0 (8 accesses each), then 200 more accesses of each with every request of the first reported used 20 cycles after its acceptance and none of the second
     - each trigger judged from the ports (its load's counter from the requests and used events before it, and the entry's probe count from its own silenced triggers), requests at the first load's silenced triggers of the loop only at its 64th, then its furthest line at each of its 136 later triggers, requests of the second only at its 64th, 128th and 192nd, ``EV_LOAD_SILENCED`` 260 and the model's range 260 to 260

Mutants
-------

``make mutants`` applies each row of ``dv/mutants.tsv`` whose unit is listed in ``dv/mutants_units.txt`` to its own copy of the tree, runs the row's test there, and runs the same test once on the unmodified tree.
A row is killed when its test fails on the copy and passes on the unmodified tree.
A build error or a wall-clock time-out is never a kill, while the testbench watchdog is, and a test that fails on the unmodified tree fails the run.
A row whose test is ``eqy`` is judged by an eqy proof that its module is the same with and without the mutant (one SAT step per partition, then k-induction to depth 5 with yices for a partition that the SAT step does not decide within 20 s), and it passes only when every partition is proved.
A waived row survives its test and gives its argument in the note column, and at most two rows are waived.

``scripts/mutants.py draw COUNT SEED`` adds rows on lines drawn with ``shuf`` from the units in ``dv/mutants_units.txt``, half of them on control lines, and gives each line the first operator of its fixed list that matches.
``scripts/mutants.py run --record`` writes each row's verdict into the verdict column.
For a row judged by the directed suite, which runs in the order of ``MUTANT_ORDER`` in ``mk/mutants.mk`` (shortest first), or by all detector unit tests, it also names the test that failed as the row's test.
It then moves each row to the line that now holds its old text, and a row whose text is gone leaves the table with a comment line.
``scripts/mutants.py locate`` makes only that move.
The copies share the compiler cache of the tree, and each copy builds with ``JOBS`` divided by ``MUTANT_JOBS`` compiler jobs.

Mutant tests
------------

These tests check at the ports the behaviour that the surviving mutants of ``dv/mutants.tsv`` change.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``spatial_replay``
     - a spatial generation at line 0 touching lines 3, 5 and 7, then 32 one-line generations, then a trigger at line 0 of a fresh region
     - exactly the three footprint lines requested, each as ``REQ_SPATIAL``
   * - ``spatial_disabled``
     - the pattern of ``spatial_replay``, then triggers with the spatial enable clear, with ``CTRL.enable`` clear, and with both set
     - no request and no ``EV_DISABLED`` while disabled, the footprint once enabled again
   * - ``baseline_degree_zero``
     - a 128-byte stride and an ascending walk of one- and two-line steps on pages of their own, with ``stride_degree`` and ``stream_degree`` at 0, then again on new pages after both are written back to 2
     - no stride or stream request at degree 0, and at least one of each after the write
   * - ``stride_stale_trigger``
     - a trained stride load, then single triggers with a privilege change one edge later, a privilege change at the same edge, a flush one edge later and another privilege change at the same edge
     - no stride request and one ``EV_FLUSHED`` for a trigger sampled before the event, stride requests and no ``EV_FLUSHED`` for one sampled at its edge
   * - ``theta_cov_edge``
     - theta_cov 200, a root with 5 prefetch hits and 2 misses, then after a reset 6 and 1
     - no edge below the threshold, edges and a request above it
   * - ``accuracy_l1_used``
     - gather triggers until 256 requests issue, the L1 reports 70 of them used and the rest evicted unused (a trigger that gives no request must be counted ``EV_LATE``)
     - the class is MID: demoted to L2 at pressure 2 and at L1 at pressure 0
   * - ``tracker_alloc_overlap``
     - list triggers 1 to 4 cycles apart, so responses meet tracker allocations of other lines
     - every node requested once, no ``EV_DUP_QUEUE``
   * - ``tracker_dup_dead_response``
     - a tracked line, a gather target on another virtual page of it, then one more whose line the core has just accessed
     - the first counted ``EV_DUP_QUEUE``, the late one counted ``EV_LATE`` and not ``EV_DUP_QUEUE``
   * - ``tracker_miss_held``
     - six tracked list nodes, then 24 demand beats back to back followed by the fills of the tracked nodes, prefetch beats of untracked lines and more demand beats
     - only computed lines requested, each hop line at most once, no ``EV_TABLE_MISS``
   * - ``line_buffer_order``
     - a gather root trained as a friendly producer over all eight words, two stride prefetches with its trigger, and their two fills on consecutive cycles as the first fills after reset
     - every request of the first line leaves before any request of the second
   * - ``hop_alias_marked``
     - a list node issued with its continuation, a committed load that aliases the list load's cPC, then the node's fill
     - no request from the fill, ``EV_ALIAS`` 1
   * - ``accuracy_stride_used``
     - sixteen loads with their own load IDs in turn, each batch six accesses at stride 64 on its own page, with the L1 reporting the first 70 stride requests used and the others evicted unused. A load's first batch issues 4 lines and each later batch 6, so the window of 256 issues ends after 48 batches with load 0 at 12 and the other loads at 0, each batch reading a counter that covers its issues. Load 0 then makes both batches of the level checks
     - 4 or 6 requests in each batch of the window as the training rules give, and the stride class is MID: demoted to L2 at pressure 2, at L1 at pressure 0
   * - ``hop_two_continuations``
     - a list whose nodes hold a payload pointer at offset 0 and the next node at offset 8, trained in six rounds of four iterations, each closed by 128 filler records and a quiet gap so that every tree ends in its round, then one demand beat of a fresh list
     - the line of node 1 requested once, and after its fill exactly one of the payload line and the line of node 2

Pinned-timing tests
-------------------

These tests drive the block so that the reference model has a single allowed value where it otherwise accepts a range.
Each tree root follows the idle bound of the tree before it, so the model knows every tree and every entry it writes.
The list tests commit one list load a round as the root with five more list loads in its 128-record window, and the gather tests commit one loop iteration a window, twelve windows in all unless the test names others, each followed by 100 quiet cycles.
Every test checks its counters against values computed from the stimulus.
All but ``tree_close_edges`` then require the model's range of each counter they name, and in the gather tests of every compared counter, to be that single value.
The gather, hop and shadow tests also require the model to have predicted every correlation request and drop exactly, with none only allowed (the shadow tests count those made after the requester reached LOW).
``pinned_hop_hash_match`` leaves ``EV_TRIGGER_BUSY`` to the range checked at the end of every test, because its six extractor jobs exceed the two that the model counts as surely finding a free line buffer.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``trigger_busy``
     - ``use_count`` 3, four list rounds with the five inner loads 21 records apart
     - ``EV_TRIGGER_BUSY`` 10 and ``EV_TREE_RECORDED`` 3, no busy count in the fourth round or after the root that spends the last use
   * - ``tree_close_edges``
     - ``use_count`` 15, two list rounds whose windows end on a nop and a third whose window ends on a load of another PC, then a demand beat of a recorded producer
     - ``EV_EDGE_WRITTEN`` 5 a tree and ``EV_TREE_RECORDED`` 3, the first node requested
   * - ``trigger_spent``
     - ``use_count`` 1, one list round with the five inner loads 4 records apart, one commit cycle each
     - ``EV_TRIGGER_BUSY`` 2 (the two loads before the decrement reaches the candidate table) and ``EV_TREE_RECORDED`` 1
   * - ``pinned_late_drop``
     - a demand access of the target line, then the gather trigger, then a second trigger
     - ``EV_LATE`` 1 and no request for the first, a request for the second, one exact drop and one exact request
   * - ``pinned_demanded_cancel``
     - ready low, a gather request presented, a demand access of its line 30 cycles later, then ready high
     - the request presented with cancel, ``EV_LATE`` 1 and ``EV_ISSUED`` 0, one exact drop
   * - ``pinned_tlb_fault``
     - a gather trigger whose target page faults in the DTLB, then a second trigger
     - ``EV_TLB_FAULT`` 1 and no request for the first, a request for the second, one exact drop and one exact request
   * - ``pinned_stride_probe``
     - one stride load of 138 accesses at stride 64, 24 cycles apart with page crossing allowed, whose lines are never used
     - a request for the new line of each trigger up to access 9 and for the first line of the probes at accesses 73 and 137, no other request, ``EV_LOAD_SILENCED`` 126 and the model's range 126 to 126
   * - ``pinned_probation_restore``
     - ``conf_init`` 0 and ``probation_period`` 3, then five gather triggers, each followed by at least 200 quiet cycles
     - ``EV_ZERO_CONFIDENCE`` 3 for the first three, ``EV_PROBATION`` 1 and no request for the fourth (the probation turn), a request for the fifth, and one exact drop, one exact request and the model's ``EV_PROBATION`` range 1 to 1
   * - ``pinned_hop_hash_match``
     - two list rounds, then twice a list head beat whose node is issued (the second time held at the port with ready low) and the head beat of a second list whose node has the same filter hash (VA bits 6 and 22 flipped), then a demand beat of the second node's line
     - ``EV_DUP_FILTER`` 1 for the node behind the issued one and ``EV_DUP_QUEUE`` 1 for the node beside the held one, neither node requested, the hop request (``REQ_CORR_HOP``) from each node's own line, ``EV_HOP_ISSUED`` 4, four exact requests and two exact drops
   * - ``pinned_shadow_rise``
     - two list rounds, 256 demand-beat requests without used feedback (the requester falls to LOW), then 218 list head beats 200 cycles apart, the lines of the first ten inserted candidates demanded 180 cycles after their beats, then one more head beat
     - no request from the 218 beats, ``EV_SHADOW`` 16, ``EV_THROTTLED`` 202 and ``EV_SHADOW_USE`` 10, a ``REQ_CORR_DEMAND`` request for the last beat (the rise at the 16th insert, 10 x 16 >= 154), the model's ``EV_SHADOW`` and ``EV_SHADOW_USE`` ranges single values, and every drop and request since LOW exact
   * - ``pinned_shadow_window``
     - as ``pinned_shadow_rise`` with 472 head beats, nine inserted lines of the first window demanded and a tenth hit before its miss, and ten of the second window demanded
     - no request from the 472 beats, ``EV_SHADOW`` 32, ``EV_THROTTLED`` 440 and ``EV_SHADOW_USE`` 19 (no rise at the 16th insert, a rise at the 32nd), the request for the last beat, and the same exact ranges and tally
   * - ``pinned_friendly_trigger``
     - a gather whose root is selected as a friendly producer, eight demand misses of the root 64 bytes apart with the stride engine on, then two of the stride lines filled 200 cycles apart, each with its index word at offset 0
     - one ``REQ_CORR_FRIENDLY`` request for the target of each fill, ``EV_CHAIN_START`` 2, two exact requests
   * - ``pinned_slot_replaced``
     - the pinned gather, then one round with the shift by 4 at another PC and one with the shift by 5 at a third PC, then a gather trigger
     - ``EV_TREE_RECORDED`` 2 for the two rounds, requests for the targets of the shifts by 3 (slot 0 at count 2) and 5 (slot 1, replaced at count 0), none for the shift by 4, two exact requests
   * - ``pinned_source_allocation``
     - one gather round, a new base committed after the tree's idle bound, one round with the new base, a trigger, a second round and a second trigger
     - no request and ``EV_SOURCE_UNCONFIDENT`` 1 for the first trigger, a request for the second trigger's target with the new base, one exact request

Formal proofs
-------------

``make formal`` runs SymbiYosys on one small harness per unit (``formal/cpf_formal_<unit>.sv`` with its ``.sby`` file).
The harness instantiates the unit and constrains its inputs with assumptions, and every proved property is a one-expression assertion.
The commit ingest, correlation table and data extractor proofs read the unit's bound simulation checker (``dv/chk/cpf_<unit>_formal_chk.sv``) and prove its assertions, so each of these properties is written once and checked by both runs.
Their harnesses add only the reset, the input assumptions and the invariants that close the induction.
These checkers therefore write each assertion as one clocked expression, without the implications, sequences and default clocking block that SymbiYosys does not read.
The stride generator and spatial replay proofs share one candidate ledger (``formal/cpf_formal_issue_ledger.sv``), which is bound into the issue stage that both engines instantiate.
Proofs use k-induction (smtbmc with yices or bitwuzla) or PDR (abc), and a bounded check states its depth.
A proof that ends undecided or runs past its time limit is a failure.
The target prints ``formal <name>: PASS (prove, T s)``, ``PASS (bmc depth N, T s)`` or ``FAIL`` for each proof, with its wall-clock time, and closes with the totals.
A cut point that matches no wire or module also fails the proof.

The FIFOs and the start queue never look at their payload, so the harness pushes a running sequence number that tells every stored entry apart.
Order, loss and duplication then reduce to one comparison at the head and one at the occupancy.
The executor proofs replace the ALU result by a free value, which can only add behaviour.
Yosys flattens the design as it reads it, so a cut is made on the result wire of each context rather than on the ALU module.
The detector proof cuts the detector FIFO in the same way and assumes only what the FIFO's own proof establishes.

The data extractor checker gives every beat an origin: a live tracker entry hit by a clean beat, a clean demand beat whose root lookup matched exactly one entry, or none.
The origin follows the job on the extractor's own write enables through the second stage, the line buffers and the start register, so every start is compared with the beat it came from and not with any earlier one.
A tracker entry is live when it hits and its context tag and privilege are the current ones outside a flush, and a tracked job also needs its table read by index to hit an entry that is not alias-marked and has confidence or a probation turn.

Every trace starts in reset, and reset can be asserted again in any later cycle.
The harnesses assume the following of the neighbouring units:

.. list-table::
   :header-rows: 1

   * - proof
     - assumption
   * - regs
     - the APB master follows APB3 and holds address, direction and data until PREADY
   * - prefetch queue
     - the DTLB answers only an outstanding probe, one or more cycles after accepting it, and a control or window write reaches the configuration only when the queue acknowledges the hold
   * - executor, executor context
     - one trigger is followed, its start budget is at most 13, and only an idle context is loaded
   * - correlation detector
     - the detector FIFO holds at most 64 records, offers min(count, 4) of them to the node table, and accepts only offered lanes

.. list-table::
   :header-rows: 1

   * - proof
     - unit
     - properties
     - size proved
     - engine
     - result
   * - fifo_depth3, fifo_depth4
     - ``cpf_fifo``
     - pops in push order, occupancy equals accepted pushes minus pops, occupancy at most the depth, empty after clear
     - DEPTH 3 and 4, 4-bit payload
     - abc pdr
     - proved
   * - reset_sync
     - ``cpf_reset_sync``
     - output low whenever ``rst_n`` is low, released exactly at the second rising edge with ``rst_n`` high, output reset low after an edge that sampled ``rst_n`` low, never low while the output is high, and equal to it while ``rst_n`` is high
     - full
     - smtbmc yices
     - proved
   * - regs
     - ``cpf_regs``
     - PREADY only in the access phase, PSLVERR only with PREADY and exactly for unmapped offsets and writes to read-only registers, no wait state outside the write hold, PRDATA zero on writes and errors, ID value, outputs idle in reset; hold request only in the access phase of a CTRL or window write, PREADY low until the acknowledge and high without error with it, ``cfg_changed`` exactly one cycle later, configuration changed only by a completed write, CTRL fields applied, counter clear wins over an increment, every increment added
     - full
     - smtbmc yices
     - proved
   * - executor_start_queue
     - ``cpf_executor_start_queue``
     - head in push order, nothing lost or duplicated, accepted pushes are the first min(requests, free) ports, room only with RESERVE slots free, empty after clear
     - 8 entries, 5 push ports, RESERVE 3, 5-bit payload (the executor instantiates one push port with RESERVE 1, which is not proved on its own)
     - smtbmc yices
     - proved
   * - executor_context
     - ``cpf_executor_context``
     - operations plus fork and hop budgets given away plus budget still held never exceed the loaded budget (at most 13), no live path with zero budget, forks and hop continuations carry budget
     - full, ALU result cut
     - smtbmc bitwuzla
     - proved
   * - chain_executor
     - ``cpf_chain_executor``
     - operations of all four contexts for one trigger, forks included, plus hop budgets never exceed the trigger budget, and the start queue holds at most that trigger's start
     - full, ALU result cut
     - smtbmc bitwuzla
     - proved (k-induction, depth 2)
   * - source_predictor
     - ``cpf_source_predictor``
     - valid entries hold distinct keys; allocation finds a held key, else an invalid entry, else the oldest; a new entry is the newest; allocation age is a strict total order; invalidate removes every entry of its tag; an entry presented confident to the executor is valid and presents its own key as its owner
     - COMMIT_WIDTH 1, 8 entries
     - smtbmc bitwuzla
     - proved
   * - arbiter
     - ``cpf_arbiter``
     - at most one grant a cycle, only to an eligible requester, a grant whenever one is eligible, no ready without valid, queue valid one cycle after a grant, no requester stays eligible without a grant for 7 cycles (the number of requesters), the shadow insert is the first eligible candidate from the shadow pointer and no input keeps an eligible candidate for 7 cycles without entering, and every sample state is all ones outside LOW, held for a requester whose eligible candidate did not enter and otherwise stepped once per shadow candidate
     - full (4 contexts and 3 engines)
     - smtbmc bitwuzla
     - proved
   * - pf_tracker
     - ``cpf_pf_tracker``
     - no two valid entries hold one physical line, fill hits exact, the entry lines for the queue's duplicate check equal the valid bits and lines held, allocation refused only when every entry is live, an accepted allocation leaves its line live
     - 16 entries
     - smtbmc bitwuzla
     - proved
   * - detector_fifo_small, detector_fifo_lanes
     - ``cpf_detector_fifo``
     - head window in push order, nothing lost or duplicated, accepted lanes are the first min(offered, space), ready count is min(count, read width), empty after flush
     - depth 8 with 4 write and 2 read lanes; depth 16 with 8 and 4 (the block uses 64 with 8 and 4)
     - smtbmc bitwuzla
     - proved
   * - prefetch_queue_port, _issue, _probe, _lines, _age, _entry, _leave, _sum, _count, _lanes, _report
     - ``cpf_prefetch_queue``
     - valid held with a stable payload until ready, cancel only with valid and held until the handshake, probe held with a stable payload, at most four probes outstanding, an issued request is enabled and inside an enabled window under the current setting, an issued physical page came from a DTLB hit, translated entries hold distinct physical lines, the verdict FIFO never overflows
     - 16 entries, filter and match results cut (below)
     - smtbmc bitwuzla
     - proved (k-induction, depth 1)
   * - commit_ingest
     - ``cpf_commit_ingest``
     - no record is lost, moved or changed between the commit port and the classified lanes (the ingest has no drop path), and the ASID, privilege and context tag of each lane follow the events of the lanes below it
     - COMMIT_WIDTH 2
     - smtbmc bitwuzla
     - proved
   * - corr_table
     - ``cpf_corr_table``
     - no two valid entries hold one key, seen through two lookups by index, and a lookup in the cycle of a write to the same entry returns the old contents
     - 8 entries
     - smtbmc bitwuzla
     - proved
   * - data_extractor
     - ``cpf_data_extractor``
     - every start has its own origin: a demand start a clean demand beat of the current ASID and privilege whose root lookup matched one entry, a hop or friendly-producer start a clean beat on a live tracker entry of that kind, with the origin's cPC, context tag and privilege in the start; never a poisoned beat; the root lookup only for a clean demand beat with its key, and the tracker lookup with the beat's line
     - full
     - smtbmc bitwuzla
     - proved
   * - sample_table
     - ``cpf_sample_table``
     - a selection ends within 51 cycles of its start, the epoch ends exactly one cycle after the candidate commit, and every cycle of the selection is accounted for by its state and position
     - full
     - smtbmc bitwuzla
     - proved
   * - corr_detector
     - ``cpf_corr_detector`` without its FIFO
     - node count at most NODE_ENTRIES including the nodes made in the cycle, every produce map entry names a valid node and x0 is never mapped, a tree opens only from idle, an aborted tree writes no edge, allocation or record, no cycle both aborts and records, edges only in the record phase, a source predictor allocation only beside an edge, the record phase lasts at most NODE_ENTRIES + 1 cycles
     - COMMIT_WIDTH 4, NODE_ENTRIES 8
     - smtbmc bitwuzla
     - proved
   * - stride_generator, spatial_replay
     - ``cpf_stride_generator``, ``cpf_spatial_replay``
     - every candidate is granted or counted as a drop (a silenced stride trigger included), and nothing is granted twice
     - one candidate per trigger and a free usefulness flag (stride), one line per footprint (spatial)
     - smtbmc bitwuzla
     - proved

The 13-operation budget rests on three results.
``executor_context`` proves the budget of one path, ``executor_start_queue`` proves that the queue neither loses, duplicates nor invents a start, and ``chain_executor`` proves the budget of one trigger across the whole executor.
The whole-executor ledger counts the operations of every context, the budget of every waiting fork and hop continuation, the budget still held by each live path and the start in the queue, and their sum never exceeds the trigger's budget.
Because the proof is unbounded, it covers a whole trigger, which takes 25 cycles for a budget of 13 without forks.
The induction closes only with four invariants beside the ledger: the state register of every context holds one of its three states, the idle and EXEC1 copies that drive the intake and the port requests equal the state, the round-robin pointer stays below the five requesters, and the start queue's room flag follows its count except in the first cycle after reset, when it is low with the queue empty.
Without them the induction did not decide at depths 1 to 4 (yices and bitwuzla, stopped after 2 to 15 minutes), nor did PDR within 17 minutes, since an induction trace may start from a context that is loaded while busy or from a pointer past the last requester.
The ledger holds for one trigger only, which a simulation cannot isolate, so its twin in the executor checker is the per-path budget conservation.
The four invariants are asserted in simulation too, by the executor, context and start-queue checkers.
The whole-executor proof is the longest of ``make formal`` (376 s in the longest run, against the limit of 540 s that ``make formal`` gives each proof unless ``FORMAL_TIMEOUT`` sets another, and ``.ci/run`` sets 1,800 s).

The prefetch queue proof is unbounded, so it covers a full queue of 16 entries and a full verdict FIFO.
With every invariant in one induction, bitwuzla at depths 1 and 2 was stopped undecided after 10 to 15 minutes, so the properties and the invariants that close the induction are split into eleven groups.
Each group is proved by k-induction at depth 1 in its own task, which asserts the group and assumes that every group held in all earlier cycles (``past_holds_q``).
The five tasks of the verdict FIFO bound (``leave``, ``sum``, ``count``, ``lanes`` and ``report``, the verdict tasks below) also assume groups of their own cycle.
``count``, ``lanes`` and ``sum`` assume ``leave``, and ``report`` assumes ``leave``, ``count`` and ``lanes``.
These assumptions form no loop, because ``leave`` assumes no group of its own cycle.
The split is sound because, in the first cycle in which any group fails, the first failing group in the order leave, then count, lanes and sum, then report, then the others, fails in its own task.
A task may assume fewer groups than all, which keeps this argument.
The verdict tasks leave out the issue, lines and entry groups, the other tasks leave out the verdict groups, and no task takes the report group from the history.
The issue task assumes the entry group only for the entry the port would load, read through the port's own view of it (``u_port.present_entry``), because with the window compares of every entry assumed it did not decide within 15 minutes.
The lines and age groups are asserted at free entry indices (``entry_pick``, ``other_pick`` and ``third_pick``), which stand for every choice, while the assumed history covers every entry.

The verdict FIFO bound needs the number of live entries in two cycles.
Proved as one group (``report``), it did not decide.
Bitwuzla was stopped after 15 minutes, and yices and bitwuzla with the history and cuts of the verdict tasks after 10 to 13 minutes, so the count is carried through four smaller groups.
``leave`` shows that the entries that push a verdict are live and distinct, and that the live entries of a cycle are among those of the cycle before, less the entries that pushed and with the allocated one added (``live_bound_q``).
``sum`` bounds the size of that set by the live count less the verdict lanes plus the allocation, ``count`` bounds the live count by the size registered in the cycle before (``live_limit_q``), and ``lanes`` bounds the verdict lanes by the live count.
``report`` then needs only these numbers and the FIFO's own count.

Every task cuts the results of the recent-line filter, the demand filter and the demanded-line match (``recent_hit``, ``demand_hit`` and ``u_demanded.match_s2``) to free values.
These results only decide whether an entry is dropped, marked track-only or held as demanded, and a free value allows every such outcome, so each cut adds behaviour and assumes nothing of the filters.
The lines property rests on the duplicate check at the DTLB response against the translated entries, the tracker allocation in flight and the tracker's entries, and none of these is cut (the tracker's valid bits and lines are free inputs).
The property proved is therefore still that two translated entries never hold one physical line, whatever the filters decide.
The verdict tasks also cut the insertion's line and hash matches (``u_insert.line_match``, ``u_insert.hash_match``), the duplicate matches at the response (``u_response.response_line_match``, ``u_response.alloc_line_match``, ``u_response.tracker_line_match``) and the enable and window results of the response and the recheck (``u_response.response_enabled``, ``u_response.response_inside``, ``recheck_enabled``, ``recheck_inside``).
A free value again allows every outcome of each check, and these groups count entries and verdicts without reading lines or windows.
The lines, issue and entry tasks, whose properties are about lines and windows, make none of these cuts.

.. list-table::
   :header-rows: 1

   * - task
     - properties and invariants
     - time (s)
   * - port
     - the request port properties, a request that is not cancelled belongs to a translated and presented entry under the registered context and privilege, an entry is presented only for the port's own request, a recheck flag is held only by a translated entry that is not presented, and the port is empty in the cycle a new setting first applies
     - 75
   * - issue
     - an issued request is enabled and inside a window and its page came from a DTLB hit, and so is every presented request
     - 130
   * - probe
     - the probe handshake and limit, the slot count plus a waiting probe is at most four and equals the outstanding probes, the slot tail is the head plus the count, a probe in its first cycle is valid, the entry of the waiting probe and of every live slot between head and tail is probing, no two of them name one entry, and a filter drop takes a probing entry
     - 85
   * - lines
     - two translated entries never hold one physical line
     - 110
   * - age
     - the age matrix has no 3-cycle, so every selection picks exactly one entry
     - 75
   * - entry
     - a translated entry without a recheck flag is enabled and inside a window under the current setting, except in the cycle the setting changes, and its page came from a DTLB hit
     - 235
   * - leave
     - every entry that pushes a verdict is live, no two verdict lanes name one entry, and the live entries are among those of the cycle before less the entries that pushed, plus the allocated one
     - 106
   * - sum
     - that set holds at most the live entries less the verdict lanes plus the allocation
     - 137
   * - count
     - the live entries are at most the size of that set in the cycle before
     - 48
   * - lanes
     - the verdict lanes are at most the live entries
     - 65
   * - report
     - the verdict FIFO never overflows, and its count plus the live entries is at most 17
     - 59

The times are the wall-clock times of each task in the last ``make formal`` run (three jobs, 941 s in all, on a machine shared with other jobs).
The invariants read the following signals of the queue, which the queue checker binds as well: ``state_q``, ``presented_q``, ``recheck_q``, the line, requester, probation and track-only fields of ``entry_q``, ``u_port.port_valid_q``, ``u_port.port_cancel_q``, ``port_index_q``, ``port_ctx_q``, ``port_priv_q``, ``control_ctx_q``, ``control_priv_q``, ``check_drop``, ``check_index``, ``response_index``, ``allocate_onehot``, ``verdict_overflow``, the probe and slot registers of ``u_probe``, ``u_age.older_q``, ``u_verdicts.report_valid`` and ``u_verdicts.u_verdict_fifo.count_q``.
The queue checker asserts every invariant in simulation, and it checks the DTLB-hit invariants against the set of every physical page that a DTLB hit has returned, where the proof follows one free watched page.

The sample table proof covers the selection's progress bound.
Its unique cPCs, and one destination entry for every counted event, were tried and left out, because both rest on the victim ranks of the 16 entries being distinct, a counting argument that neither k-induction (bitwuzla, 10 minutes) nor PDR (5 minutes) decided.
The unique cPCs are checked in simulation by the sample table checker.
The correlation table, data extractor and candidate-buffer proofs read some internal signals so that the induction closes.
