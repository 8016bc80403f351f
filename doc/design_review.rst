Design review
=============

The microarchitecture plan was reviewed against the requirements before design work.
Each finding below was shown with a concrete failing case, and for findings 1 to 29 the plan was changed before the RTL was written.
Findings 14 to 17 came from a second review of the plan, and the design was built with their fixes.
Findings 18 to 22 came from a review of the revision that added requester IDs, the demand-line filter, the late counter, the shadow filter, extractor back-pressure and full-line continuation attach.
Findings 23 to 29 came from a review of the revision that drops or cancels a queued correlation entry once the core demands its line, made on its specification before the RTL was changed.
Findings 30 to 34 came from a review of the revision that lets a sub-line stride trigger only once its accesses have entered the next line in sequence and stops a stride entry whose own accesses do not reach its candidates, made on its specification before it was merged.
All five are open on that revision, which was not merged. Finding 32 needs only a sentence in the specification of that revision.
This revision replaces its usefulness test with a usefulness counter per load (Load usefulness, under Baseline engines in the Chios-PF interface specification), and the fix column of findings 30, 31, 33 and 34 says how that rule answers each.
The five tests were also run on the design and reference model of the reviewed revision, at seed 1 at the default parameters. The tests of findings 30, 31, 33 and 34 failed there, each at its own check and with every request predicted by that model, and the test of finding 32 passed, so that design and model follow the reading given in its fix column.
The fourth column names the test or run that covers the finding, and the tests are described in the verification plan.
The last column gives the result of those tests and runs.
Unless a row says otherwise, these results come from one ``make test COVERAGE=1`` run at seed 1 at the default parameters, in which every test named in the fourth column passed. That run was made on the revision that added the recent bits and the per-entry turn counts of the correlation table, before each stride load had its own probe count and before the 7-bit shadow sample state.
Findings 30 to 34 were reviewed on the specification of the earlier stride rule, and their tests are those of that review, run on the load usefulness counter (reset value 8, a credit of 2 for a used line, and a probe of one in 64 silenced triggers that makes its last candidate only) while one probe count served every load.
Findings 35 onward came from a review of the revision that added the early counter of friendly-producer chains, made on its specification after it was merged.
Finding 35 is fixed in this revision by a late-turn and an early-turn count in each entry, and its tests were run one at a time, as its row says, not in that run.
Findings 36 to 38 are open. Each has a test that builds its case at the ports, measures its cost and asserts the outcome of its fix, so the test fails on this revision and is listed as a known issue until the fix is applied.
Finding 39 is answered by a sentence of the specification, and its test passes.
The tests of findings 36 to 39 were run one at a time, as their rows say, not in that run.

.. list-table::
   :header-rows: 1
   :widths: 28 10 30 18 14

   * - failing case
     - severity
     - fix
     - covered by
     - result on this revision
   * - 1. Two processes run one binary. A stride prefetch of process A is in flight at a context switch, and its fill matches B's producer entry, so A's data starts a chain for B. A supervisor fill whose cPC folds onto a user entry does the same across privilege.
     - correctness rule broken
     - Demand beats carry the target's ASID and privilege, tracker entries carry the request's context and privilege, and a chain starts only where both match the producer entry.
     - ``dr1_asid``
     - passed (make test)
   * - 2. A request passes the window check while ready is low, software disables the window, and the request leaves afterwards because valid cannot be withdrawn.
     - correctness rule broken
     - A write to a window or an enable is held while a request checked under the old setting is presented (see finding 14 for the bound).
     - ``dr2_window_hold``
     - passed (make test)
   * - 3. Two virtual lines of a zero-filled array map to one shared physical page, pass the virtual duplicate check, and both translate to one physical line while ready is low.
     - correctness rule broken
     - After translation the physical line is compared with every translated entry and every live tracker entry, and a match is dropped.
     - ``dr3_phys_dup``, queue checker assertion
     - passed (make test), with no queue checker assertion failing in any run
   * - 4. A root load that missed commits at the head of a full reorder buffer, and the window drains eight a cycle against four drained, so a 32-record FIFO overflows after about 88 instructions and the tree is lost.
     - function lost in normal use
     - A 64-record FIFO, and an overflow closes the tree at the last accepted record and records it.
     - detector unit test (eight-wide burst), ``top_trace`` drop counter at COMMIT_WIDTH 8
     - ``unit_detector`` passed, its burst case included, and the six runs with the correlation engine on counted ``EV_COMMIT_DROP`` 0 (make test)
   * - 5. In hash-chain lookup about a third of the buckets are empty, so chains compute NULL plus an offset, and large footprints miss the DTLB. Three such drops took a 2-bit confidence to zero for good.
     - coverage target unreachable
     - A DTLB miss and an address in the first page end the path without penalty. Only non-canonical, out-of-window and DTLB-fault results decrement, and one trigger in 16 of a zero-confidence entry runs a checked, never-issued probation chain that restores confidence.
     - ``dr5_confidence``, ``top_trace`` on hash_chain and linked_list, noise target
     - passed (make test), with ``top_trace`` on hash_chain and linked_list, and the noise target met at 0.250 per 1,000 (cond_gather, the worst)
   * - 6. A base register written once at function entry is never seen by the source predictor, because the commit record carries no source values.
     - coverage target unreachable on three kernels
     - The ingest keeps the committed value of all 31 writable registers, and source-predictor entries load from it at allocation and compare against it at each consumer commit.
     - ``latency_demand`` (base written before the loop), ``corner_base_change``
     - passed (make test)
   * - 7. In a list walk the load of p->val misses first and the load of p->next merges into its MSHR, so a fill that names only the first target never finds p->next's producer entry.
     - function lost on two kernels
     - The L1 presents one fill beat per MSHR target, each with its own cPC, offset, ASID and privilege.
     - ``dr7_merged_target``, ``top_trace`` on linked_list and hash_chain
     - passed (make test), with ``top_trace`` on linked_list and hash_chain
   * - 8. A tracker that allocates for every request and overwrites its oldest entry loses live hop continuations within 16 requests, because L2-target requests and silently dropped prefetches never fill.
     - function lost in normal use
     - Allocate only for L1 requests with a hop continuation or a friendly-producer trigger, free on the first matching beat or by age, and refuse and count an allocation when every entry is live.
     - ``dr8_tracker``
     - passed (make test)
   * - 9. The sample table is keyed by cPC and never sees a full PC, so a copied PC tag never matches the committed load and every candidate is marked aliased.
     - correlation path disabled
     - A new candidate learns its tag from the first committed load with its cPC, and only a later load with another tag marks it aliased.
     - ``corner_alias``, ``top_trace`` alias counter
     - passed (make test), and every ``top_trace`` run counted ``EV_ALIAS`` 0
   * - 10. A baseline prefetch fill needed a tracker match, then a table and histogram lookup, then the word select in one cycle, about 2.7 ns against 1.876 ns.
     - clock or latency target missed
     - The table index, width and sign and the qualifying-word mask, or the exact offset and successor index of a hop, are stored in the tracker at issue.
     - ``latency_demand``, ``latency_hop``, ``latency_baseline``, ``make synth``
     - the three latency tests passed at 12 cycles (make test), and ``make synth`` was not run on this revision
   * - 11. Recounted from field widths, storage was about 3.7 KB against roughly 3 KB.
     - budget missed
     - A 3-bit context tag replaces the ASID in every table, the recent-line filter keeps a 16-bit hash, the spatial pattern table has 32 entries, and every row is recounted from its field widths.
     - storage table in the microarchitecture document, checked against the flop count of ``make synth``
     - not run, because ``make synth`` was not run on this revision
   * - 12. A hop demoted to L2 under DRAM pressure waits for a fill that never comes, because only L1 fills are snooped.
     - lost work, tracker pollution
     - A demoted hop issues to L2 without its continuation, and the discard is counted.
     - ``dr12_demotion``
     - passed (make test)
   * - 13. An old producer entry and a new one share a cPC in one set after the first load left the candidate table, and fills of the second hit both.
     - wrong prefetches
     - A fill lookup that matches two producer entries starts nothing and marks both aliased.
     - ``corner_alias``
     - passed (make test)
   * - 14. R1 is presented with ready low and R2 is translated behind it. A window write is held for R1, then for R2, and for every new candidate checked under the old setting, so under steady traffic the write never completes. Completing it between R1 and R2 would let R2 leave unchecked.
     - bus hang
     - While a held write waits, no new request is presented. The write completes once the presented request is accepted or cancelled, and every queued entry that passed the old check is checked again against the new setting.
     - ``dr2_window_hold``
     - passed (make test)
   * - 15. A request of ASID 5 waits with ready low when a context switch to ASID 7 commits. Withdrawing valid breaks the handshake, and keeping it lets the request leave under the new ASID. A flush has the same conflict.
     - correctness rule broken
     - The request port has a cancel bit that may rise while valid waits, and the L1 accepts and discards a cancelled request.
     - ``flush_ctx_inflight``
     - passed (make test)
   * - 16. An S-mode chain has queued a kernel address when the core retires sret and continues in U-mode under the same ASID. Only the tree was aborted by the privilege change, so the queued entry probes the DTLB with its stored privilege and leaves.
     - correctness rule broken
     - Every piece of in-flight work carries its privilege, and work whose context or privilege differs from the current is dropped wherever it is held, as for a context switch.
     - ``priv_change``
     - passed (make test)
   * - 17. A list node keeps p->val at offset 0 and p->next at offset 8. The val request is queued first without a continuation, the next request is a duplicate of the same line and is dropped, and its continuation with it, so list walks stop after one hop.
     - function lost on two kernels
     - A hop candidate that duplicates a queued line passes its continuation to that entry, and one that duplicates an issued line allocates or updates the tracker entry without a second request.
     - ``hop_duplicate``
     - passed (make test)
   * - 18. With ready low, entry X is presented and entry Y behind it has passed its window check. Software removes Y's window, the write waits only while X is presented, and once X is accepted Y leaves under the old window. A DTLB response checked in the cycle the write completes has the same fault.
     - correctness rule broken
     - While the write waits no new request is presented, and when it completes every queued entry and every response checked under the old setting is checked again (the fix of finding 14 already does this).
     - ``dr2_window_hold``, ``dr2_window_second_entry``
     - passed (make test)
   * - 19. Under random loaded values the hash-chain friendly chain masks a random key into the bucket array, so every result is canonical, in a window and a DTLB hit, and confidence rises with each issue. Accuracy per requester only gives each trigger kind its own sampled floor, which held the first build at 1.27 requests per 1,000 instructions.
     - noise target missed
     - A requester at the LOW class issues nothing. About one in 16 of its candidates, picked by a 7-bit sample state, enters a 16-entry shadow filter, demand accesses that match it count as uses, and the class rises to MID only when those uses reach accuracy_high.
     - ``shadow_recover``, ``requester_throttle``, ``noise``, noise runs of the trace testbench
     - passed (make test), with the six noise runs of ``top_trace``. The known-issue line of ``shadow_recover`` was removed when the block took the 7-bit sample state, under which it passes
   * - 20. The entry of ``n = n->next`` saturates its late counter from late demand beats during warm-up. A friendly chain later brings node 1 in early with a hop on that entry, 15 of 16 such hops start nothing, and the walk stops at node 1. A demand beat split over two targets also counted late twice.
     - coverage target missed on the list and hash-chain kernels
     - The late counter is read and updated for demand-beat triggers only, at most once per trigger, and hop and friendly-producer starts never consult it.
     - ``hop_after_late``, ``late_held``, ``top_trace`` on hash_chain
     - passed (make test), with ``top_trace`` on hash_chain
   * - 21. A node holds its key at offset 0 and its next pointer at offset 8. The key path issues the line without a continuation and writes the recent-line filter, so the next path is dropped as a filter duplicate and its continuation with it.
     - function lost in normal use
     - A hop candidate that hits the recent-line filter is still translated as a track-only entry that allocates the tracker without a second request (the fix of finding 17), and a continuation attaches to a queued entry only on a full virtual-line match.
     - ``hop_duplicate``, ``hop_sibling_issued``, ``hop_filter_collision``, ``hop_hash_collision``
     - passed (make test)
   * - 22. The insertion cycle would hold arbitration, the winner multiplexer and line hash, the 16-entry full-line compare and two 32-entry hash compares in series, about 18 to 20 logic levels.
     - clock or latency target missed
     - The recent-line and demand-line filters are matched in the DTLB probe cycle beside the probe, a match drops the entry before it is presented, and the insertion cycle keeps only the full-line compare.
     - ``make synth``, ``latency_demand``, ``latency_hop``, ``latency_baseline``
     - the three latency tests passed (make test), and ``make synth`` of this revision met 533 MHz before placement (no negative setup slack, the smallest slack into a unit +93.8 ps)
   * - 23. A demand cancels the presented request of a correlation entry, and a flush then drops the entry before the request is accepted. The request would count both ``EV_LATE`` and ``EV_FLUSHED``, and a late verdict kept for a freed entry lets a refilled queue put 18 verdicts into the FIFO of 17.
     - counted wrong
     - A cancelled demanded request whose entry the flush and context rule drops before acceptance counts ``EV_FLUSHED`` only and sends no late verdict.
     - ``demanded_cancel_flush``, queue checker verdict count
     - passed (make test), with no queue checker assertion failing in any run
   * - 24. An entry waits for a recheck after a held enable write and is also the lowest demanded ready entry, so in one cycle it fails the recheck (``EV_DISABLED``) and is dropped as demanded (``EV_LATE``).
     - counted wrong
     - The recheck skips demanded entries, so such an entry is dropped ``EV_LATE`` only.
     - ``demanded_recheck_skipped``
     - passed (make test)
   * - 25. A demanded entry with a hop continuation hits the recent-line filter in its probe cycle and becomes track-only, and is then dropped as demanded while it waits to hand its continuation to the tracker, counted a second time and with the continuation lost.
     - counted wrong, function lost
     - An entry stops being demanded when it becomes track-only or takes a continuation.
     - ``demanded_attach_kept`` for the continuation taken, and the queue checker's assertion on the demanded bit. The track-only case has no directed test
     - passed (make test), and the track-only case has no test
   * - 26. A list node is read by one load long before the load of its next pointer. The chain's request for the node line waits with ready low and carries a hop continuation. Dropping it when the first load misses loses the continuation, although the issued request would have allocated the tracker and the first load's fill would have continued the chain.
     - function lost in normal use
     - An entry that holds a hop continuation is never demanded and keeps the rules of hop continuations, and it issues as before.
     - ``demanded_hop_kept``, ``demanded_attach_kept``
     - passed (make test)
   * - 27. A demand access is sampled one edge before its line's candidate is inserted, and the text did not say whether the new entry is compared with it.
     - ambiguity
     - An entry inserted in cycle c is live from cycle c+1, so it is compared only with accesses sampled from edge c on, and older accesses are seen only through the demand-line filter in its probe cycle. The remaining window is accepted, because only a correlation request that comes too late is issued through it.
     - no directed test, because at the ports the case looks like a late drop in the probe cycle
     - nothing run
   * - 28. Nothing said when the entry of a cancelled demanded request is freed, and freeing it at the cancel would change later queue-full and duplicate outcomes and let the verdict FIFO overflow.
     - ambiguity
     - A cancelled demanded request keeps its entry until the edge that accepts it.
     - ``demanded_cancel_entry_held``
     - passed (make test)
   * - 29. The event description of ``EV_LATE`` also covered demanded entries that issue, miss in the DTLB or are flushed.
     - ambiguity
     - ``EV_LATE`` counts a probe-cycle match or a demanded entry that is dropped or whose request is cancelled.
     - ``demanded_entry_dropped``, ``demanded_request_cancel``
     - passed (make test)
   * - 30. A load reads 1 KB buffers at scattered addresses, one line an access (stride 64, 16 accesses a buffer, stride_distance 12). Every buffer passes one test at its 14th access and breaks one at the next buffer's first access, so usefulness never falls, while each buffer requests 16 lines of which 3 are used. At 19% this one load takes the stride requester to LOW after about 16 buffers. A pass vouches for one trigger, and a break leaves up to stride_distance triggers unused, so runs of 14 to 17 lines all fall below accuracy_low in the same way.
     - throttling goal missed
     - The runs pay for their unused lines at issue. Each request that a load issues takes 1 from its counter and each of its used lines adds 2, whether or not a stride of the run broke, so a load whose lines are used less often than one in two drifts to 0 and is silenced before the stride requester reaches ``accuracy_low``.
     - ``stride_buffer_runs``, ``stride_two_loads``
     - both passed (``make test TEST=stride_buffer_runs``, ``TEST=stride_two_loads`` and ``make test``) while one probe count served every load. The buffer load made 219 stride requests, 58 of them reported used, and the long stream of the other load got 13 requests. The useless load of ``stride_two_loads`` made 24 requests against a limit of 29, with no ``EV_SHADOW`` or ``EV_THROTTLED`` and every stream line from line 100 on requested. No result of ``stride_two_loads`` is recorded for a block and reference model that both keep a probe count for each load
   * - 31. A load of runs of six accesses 128 bytes apart on new pages shares the stride table with 16 other missing loads, which allocate between its runs. The round-robin pointer takes its entry before every run, allocation sets usefulness to 2, and every run issues four unused lines, where the same load with its entry kept is silent from its third run.
     - throttling goal missed
     - The record lives in a table of 16 counters indexed by cPC bits 3:0, apart from the stride entries, so a load keeps it when its entry is replaced. The reset value of 8 pays for the requests of its first two runs only.
     - ``stride_useless_reallocated``
     - passed (``make test TEST=stride_useless_reallocated`` and ``make test``), with no request in runs 2 to 7
   * - 32. Rule 2 of the usefulness update can be read to decrement usefulness at every access where rule 1 did not apply, or only when that access ends an open test. After a run of six that opened a test, one outlier access and the first access of the next run are two breaks in a row, and the entry at usefulness 2 then triggers in the next run under one reading (1) and stays silent under the other (0).
     - ambiguity
     - State that usefulness decrements only when an open test ends, which is the reading of the reference model on that revision.
     - ``stride_two_breaks``
     - passed (make test)
   * - 33. At stride_distance 0 no test opens, so an entry at usefulness 0 never triggers again, although the text says that it keeps opening tests, and an entry at 1 or more never loses usefulness. A load silenced by short runs at stride_distance 12 stays silent on a later regular stream once software writes 0, until its entry is replaced.
     - function lost under a legal setting
     - The probe lets a silenced load return. Every 64th silenced trigger still makes its last candidate, the one furthest ahead, so at stride_distance 0 it requests the next line of the stream rather than the line just demanded, and a used line adds 2.
     - ``stride_distance_zero``, ``stride_probe_return``
     - passed (``make test TEST=stride_distance_zero`` and ``make test TEST=stride_probe_return``, seed 1) while one probe count served every load. Each test silences a single load, whose triggers alone move that count, so the probe count of its own entry judges it the same way. A silenced load returns only after a probe, which takes up to 64 silenced triggers, and once a later access uses the probe's line. In ``stride_distance_zero`` the probe came at access 61 of the 80-access regular run and every access from the return on had its request, with 63 silenced triggers, the model's single value
   * - 34. One load streams at stride 64, and after every 10th access a load on another PC with the same cPC reads one fixed address (two hot loads on one cPC). The outlier ends the open test after eight steps and decrements usefulness, the stream resumes and does reach its candidates, but no test ever passes, so usefulness is 0 after two outliers and the stream is never prefetched again. Before the change it triggered on 9 of every 11 accesses of the entry. A load whose access repeats, as a replayed load can, is silenced the same way when the repeats come closer than stride_distance steps.
     - function lost in normal use
     - An outlier access breaks the stride and makes no request, so it costs the load nothing, and the used lines of the stream keep its counter up.
     - ``stride_alias_outlier``
     - passed (``make test TEST=stride_alias_outlier`` and ``make test``)
   * - 35. A loop computes ``x[ia[i]] + y[ib[i]]`` while the stride engine streams ``ia`` and ``ib`` in step, so the friendly lookups of entry A (for ``ia``) and entry B (for ``ib``) alternate. Both entries are at early counter 3, B because its ``y`` lines are always evicted unused and A from an earlier phase in which its ``x`` lines were evicted. When the early-turn count is even at A's lookups, A sees only the values 0, 2 and so on up to 14, B sees the odd values and takes every turn, and A never starts at L1 again. A then issues no L1 friendly request, its L2 feedback changes nothing, and its counter stays at 3 for as long as the loop runs, although its ``x`` lines would now be used in the L1. Any order of early lookups whose period divides 16 gives every turn to one position of the period, so the one-in-16 turn does not keep measuring every entry.
     - target at risk (coverage)
     - Each entry keeps its own 4-bit early-turn count, 0 after reset and at allocation, so every entry at early counter 3 starts one of its own early lookups in 16 at its level, whatever the order of the lookups of other entries (Correlation table in the Chios-PF interface specification). The late-turn count is kept per entry in the same way, so every entry held at late counter 3 runs one of its own late candidates in 16.
     - ``early_turn_per_entry``, with ``late_turn_per_entry`` and ``late_turn_alternate`` for the late-turn count
     - passed (``make test TEST=early_turn_per_entry``, ``late_turn_per_entry`` and ``late_turn_alternate``, seeds 1 to 4), each entry's 16th early lookup at L1 and its other sixteen at L2, and each producer's 16th late candidate run and its first fifteen held, in either order of the beats
   * - 36. Entry 21 (set 5, way 1, 64 entries) holds friendly producer P, whose chains have left twelve lines in the L1 with load ID 21. An edge with a new key in set 5 takes way 1, because P has the lowest confidence in the set, and the new owner Q starts at early counter 0. In the following L1 life (about 1,024 fills) P's lines are evicted unused, and the third of these events takes Q to 3 before Q has issued a single friendly request, so Q's friendly chains start at L2 on 15 of 16 early lookups. After a context tag is reallocated the same happens across processes, so the lines of one process set the level of another's prefetches, although the specification says that an entry invalidated with its context tag keeps no state that a later owner can see. The rule takes such an event for the new owner as it takes a verdict, but a verdict reaches the table within the life of a queue entry, tens of cycles, while an unused eviction comes a whole L1 life after its request. The victim is the way of lowest confidence, whose lines are the least likely to be used, so a new owner often inherits evictions.
     - target at risk (coverage)
     - Keep one allocation bit per entry that toggles when the entry is allocated, carry it in the load ID above the index (8 bits at 128 entries, a port change) and ignore an event whose bit differs from the entry's. A line that outlives two allocations of its entry still reaches the owner after next, and it moves the counter by one.
     - ``early_owner_inherited``, for the case across a reallocated context tag. The case of a replacement in a full set has no test
     - fails as listed in the known issues (``make test TEST=early_owner_inherited``, seeds 1 and 2, and seed 1 at ``COMMIT_WIDTH`` 4, ``CT_ENTRIES`` 8 and ``NODE_ENTRIES`` 8). The new owner's first 16 friendly lookups start at L2 except the 16th, before it has made a friendly request of its own, and the model's prediction of all 19 friendly requests is exact
   * - 37. An entry's friendly lookups come in phases. In a phase of 100 lookups that each make one L1 request, shorter than one L1 life, 90 lines are used within the phase and their used events hold the counter at 0. The other 10 lines are evicted unused after the phase has ended, during the first L1 life of the code that follows, and the third of those events takes the counter to 3. When the phase runs again its early lookups start at L2 until the line of a turn is used, which is up to 15 lookups plus those made in that line's lead, 15% or more of the phase. The entry loses that part of its L1 coverage although 90% of its L1 lines are used, well above the accuracy target of 60%. An unused eviction always comes a line's life after the used events of its neighbours, so the counter follows the order of the last three events and not the share of used lines.
     - target at risk (coverage)
     - Charge and credit the entry as the stride engine charges a load. Each issued L1 request of requester ``REQ_CORR_FRIENDLY`` takes 1 from a 4-bit counter of its root entry (the queue already sends that index at issue for the increment verdict), each L1 used event adds 2 up to 15, and the entry is early at 0. An entry whose L1 lines are used less often than one in two then goes to L2, and a late run of evictions costs nothing because its lines were paid for at issue. The counters take 16 bytes more at 64 entries.
     - ``early_phase_evictions``
     - fails as listed in the known issues (``make test TEST=early_phase_evictions``, seeds 1 and 2, and seed 1 at ``COMMIT_WIDTH`` 4, ``CT_ENTRIES`` 8 and ``NODE_ENTRIES`` 8). After a phase of 30 L1 lookups with 27 lines used, 15 of the 20 lookups of the next phase start at L2, and the first L1 start is its 16th lookup, with the model's prediction of all 50 requests exact
   * - 38. A friendly chain's lines are right but are used after about 1,000 other distinct lines, against the L1's 1,024, as on bfs. In the first issue window of ``REQ_CORR_FRIENDLY`` its L1 lines are evicted unused, so the entries reach early counter 3 and the requester, with fewer than ``accuracy_low`` used lines in its 256 issues, falls to LOW. From then on every friendly candidate is a shadow candidate, the L2 starts of the early entries included, and a sampled one expires from the shadow filter after 505 to 513 demand misses, before the core reaches its line. No shadow window passes, so the requester stays LOW and the L2 placement that the early counter chose never issues, while the early counters get no L1 feedback at all. The filter's life stands for the life of an L1 line, which is exactly what an early entry's lines outlive. The bfs replay of ``make test`` (seed 1), whose friendly requests stop after 259 issues in the warm-up, fits this case, but its class was not read.
     - target at risk (coverage)
     - Keep the level of the start in each shadow entry (16 bits) and age an entry of an L2 candidate at one tick in 8 of the age timer, so that it lives for about 4,000 demand misses, closer to the life of an L2 line than of an L1 line.
     - ``early_shadow_expiry``. The bfs replay was not run for this finding
     - fails as listed in the known issues (``make test TEST=early_shadow_expiry``, seeds 1 and 2, and seed 1 at ``COMMIT_WIDTH`` 4, ``CT_ENTRIES`` 8 and ``NODE_ENTRIES`` 8). ``REQ_CORR_FRIENDLY`` falls to LOW at its 256th issue, 238 of them at L2, some of the next 32 friendly candidates enter the shadow filter, and ``EV_SHADOW_USE`` is 0 when the core misses on their lines after 1,000 other demand misses
   * - 39. A tree's closing record is sampled at edge t0, and its edge write allocates entry 21 over an old owner in a cycle before the idle bound that the ports do not show. An L1 unused eviction with requester ``REQ_CORR_FRIENDLY`` and load ID 21 is sampled at edge t0 + 5, inside that bound. It can reach the old owner and be cleared by the allocation, meet the allocation and lose, or reach the new owner and leave it at 1, after which the new owner's friendly lookups become early one event sooner, and the request level shows the difference. The specification gives the event's timing as one cycle and the collision outcome as fixed, but it says neither that the allocation cycle is hidden nor which counter values are allowed, as it does for a victim ranked beside a verdict. The reference model accepts such events within 64 cycles of its own allocation, a window that the specification does not give.
     - specification gap
     - Add to the collision row of an allocation and an early-counter event that the allocation cycle is not visible at the ports and is bounded by the detector's idle bound, so that an event for the entry's index sampled between the closing record and that bound may be cleared by the allocation or counted for the new owner, and every counter value between those outcomes is allowed.
     - ``early_event_allocation``, and the collision row of an allocation and an early-counter event (Same-cycle collisions in the Chios-PF interface specification), which now gives that choice
     - passed (``make test TEST=early_event_allocation``, seeds 1 and 2, and seed 1 at ``COMMIT_WIDTH`` 4, ``CT_ENTRIES`` 8 and ``NODE_ENTRIES`` 8). The event was sampled five edges after the closing record, the model allowed an early counter from 0 to 1 after it and from 2 to 3 after two later events, and the block started the friendly chain at L2, so it counted the event for the new owner
