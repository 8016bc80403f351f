Chios-PF trace-driven testbench
===============================

The top-level testbench replays the committed instruction stream of a real program through ``cpf_top``.
A core model issues the program's loads to models of the L1, L2, L3 and LPDDR5 memory in dataflow order, so a prefetch is useful only if it arrives before the load that needs it.
The programs are six small C kernels built for bare-metal RV64 and run on Spike, whose commit log is converted into a trace.
The test ``top_trace`` replays one trace and measures the correlation engine against the targets of the requirements.

Kernels
-------

Each kernel generates its own data from a fixed seed, runs a warm-up of at least 200,000 committed instructions, runs the measured region, and exits through the HTIF ``tohost`` word.
The kernel function is the same code in the warm-up and in the measured region, so the prefetcher trains on the PCs it is measured on.
Data is placed over several megabytes, so that it misses in the 64 KB L1 and mostly in the 512 KB L2.

.. list-table::
   :header-rows: 1

   * - kernel
     - data
     - loop
   * - ``csr_spmv``
     - 2,560 rows of 4 to 11 entries, int32 column indices, two 4 MB vectors of doubles
     - ``y[r] += val[k] * x[col[k]]``, the warm-up on one vector and the measured region on the other
   * - ``bfs``
     - 4,096 vertices of out-degree 3 to 6, 64-byte adjacency records 1 KB apart
     - breadth-first search from vertex 0 (warm-up) and from another vertex (measured)
   * - ``linked_list``
     - 10,000 nodes of 64 bytes, value at offset 0, next pointer at offset 8, six payload words, scattered over 4 MB on a circular list
     - one walk continued across both regions, each node read whole
   * - ``ptr_array``
     - 10,000 pointers to 64-byte structs scattered over 4 MB
     - ``sum += p[i]->weight``, four passes of warm-up and five measured
   * - ``hash_chain``
     - 8,192 buckets holding 8,000 entries (about a third of the buckets empty), one entry per line over 4 MB, 8,192 query keys
     - a lookup of every query key, about one in five absent
   * - ``cond_gather``
     - 29,000 int32 indices, half of them negative, two 4 MB arrays
     - ``if (b[i] >= 0) sum += a[b[i]]``, the warm-up on one array and the measured region on the other

The run of each kernel is between 536,000 and 624,000 instructions, of which 203,000 to 250,000 are measured.

A region starts at a marker instruction, ``slti x0, x0, N``, which is a hint with no architectural effect.

.. list-table::
   :header-rows: 1

   * - N
     - meaning
   * - 1
     - warm-up begins (the data is ready, replay starts here)
   * - 2
     - measured region begins
   * - 3
     - measured region ends (the trace ends here)

Building a trace
----------------

``make trace KERNEL=csr_spmv`` compiles the kernel with ``-O2 -march=rv64gc -mabi=lp64d -mcmodel=medany``, freestanding and without any C library, with the kernels' own start-up code and linker script (code at 0x80000000).
It runs the ELF on Spike with ``--log-commits`` and converts the log with ``dv/scripts/spike_trace.py`` into ``build/traces/csr_spmv.trace``.
``make traces`` builds all six.

The tools are the Debian packages ``gcc-riscv64-unknown-elf`` and ``device-tree-compiler`` (Spike builds its device tree with ``dtc``) and the PyPI package ``spike`` (0.0.5.dev20), which ships the simulator binary.
A missing tool stops the build with an error.
Note that Spike starts with zeroed memory, so the start-up code does not clear ``.bss``.

Trace format
------------

A trace is a text file with one committed instruction per line, in program order.
Lines starting with ``#`` are comments.
Fields are separated by one space, and ``-`` stands for a field that does not apply.

.. list-table::
   :header-rows: 1

   * - field
     - content
   * - kind
     - ``I`` no memory access, ``L`` load, ``S`` store, ``A`` atomic (load and store), ``R`` region marker
   * - pc
     - 16 hex digits
   * - insn
     - 8 hex digits, compressed instructions expanded to their 32-bit form
   * - priv
     - privilege, 0 to 3
   * - rd
     - register written, ``x1`` to ``x31`` or ``f0`` to ``f31``
   * - value
     - value written to rd, 16 hex digits (for ``R``, the marker number)
   * - addr
     - effective address of a load or store, 16 hex digits
   * - data
     - store data as logged by Spike, 16 hex digits
   * - size
     - access size in bytes

A load's value is the value written to its destination register, so it is sign- or zero-extended and a ``flw`` value is NaN-boxed.
The low ``size`` bytes are the bytes in memory.

Core model
----------

The core model takes the trace from the warm-up marker to the end marker.
Records before the warm-up marker are not replayed and only build the memory image.

.. list-table::
   :header-rows: 1

   * - parameter
     - value
   * - window
     - 288 instructions
   * - dispatch
     - 5 instructions a cycle, in order
   * - commit
     - ``COMMIT_WIDTH`` instructions a cycle, in order, lane 0 oldest
   * - load issue
     - 2 loads a cycle to the L1, oldest ready first
   * - execution latency
     - 1 cycle, 3 for an integer multiply, 20 for a divide, 4 for floating point, 20 for a floating-point divide or square root
   * - branch prediction
     - 4,096 two-bit counters indexed by PC, 8 cycles of redirect after a mispredicted branch resolves

Source and destination registers are decoded from the instruction word (integer and floating-point files).
An instruction executes once its sources are ready, and a load issues to the L1 once its address register is ready, so loads issue in dataflow order and a late prefetch is seen as late.
A conditional branch that the bimodal predictor gets wrong stops dispatch until it resolves.
The trace has no wrong path, and a perfect front end would bring every consumer into the window long before its producer's line returns.
Returns and jumps are predicted correctly.
Stores complete when their operands are ready, update the memory image at commit, and do not access the cache models.
A load never waits for an older store.

The commit port carries every committed record with kind ``REC_INSN``, the PC, the instruction word, the register fields as encoded (rd = insn[11:7], rs1 = insn[19:15], rs2 = insn[24:20]), the value written to rd (zero when none), the effective address (zero when none), the privilege from the trace and ASID 0.
The demand port carries every load in the cycle it accesses the L1, with the compressed PC of the interface specification, the virtual address and the outcome.

Memory hierarchy model
----------------------

.. list-table::
   :header-rows: 1

   * - level
     - configuration
   * - L1
     - 64 KB, 4 ways, 64-byte lines, LRU, 16 MSHRs of up to 8 targets, 2-cycle hit, 2 demand ports
   * - L2
     - 512 KB, 8 ways, inclusive of the L1, LRU, 32 MSHRs, 9-cycle hit, 2 lookups a cycle
   * - L3
     - 2 MB, 16 ways, holds L2 victims and gives its line up on a hit, 20-cycle hit
   * - memory
     - LPDDR5-5500 x16, 53 cycles (100 ns at 533 MHz) after the L3 lookup, one line every 3 cycles

A load that misses in the L1 after a miss in the L2 and L3 waits 2 + 9 + 20 + 53 = 84 cycles before its fill when the memory is idle.
A demand miss to a line with an MSHR merges into it as a target, and a load that finds every MSHR or every target slot taken retries in a later cycle.
A merged access and a primary miss both have the outcome ``DEMAND_MISS``.

When a line arrives, the L1 installs it and presents one fill-snoop beat per MSHR target, one beat a cycle, with the target's offset, compressed PC and privilege.
A prefetch fill without targets gives one beat with ``demand`` low.
A target's data is usable in the cycle after its beat.
``source`` is ``FILL_FROM_L2`` for an L2 hit, ``FILL_FROM_L2_PREFETCHED`` for an L2 hit on a line an L2 prefetch brought and no demand has used, and ``FILL_FROM_MEMORY`` otherwise.
``poison`` is never set by this testbench.

The request port is ready while the L1 has a free MSHR and the L2 request queue has room, optionally lowered at random (``+req_ready=<per mille>``).
An accepted request with cancel high is discarded.
An L1 request for a line that is in the L1 or has an MSHR is dropped silently, and otherwise allocates an MSHR with no target.
An L2 request for a line in the L2 or in flight to it is dropped, and otherwise brings the line into the L2 only.

A prefetched line is used when a demand access hits it for the first time (outcome ``DEMAND_PREFETCH_HIT``) or merges into its MSHR (a late prefetch, outcome ``DEMAND_MISS``).
It is unused when it leaves the cache first.
Each of these sends one feedback event of its level with the engine of the request, one L1 and one L2 event a cycle.
The DRAM pressure level follows the backlog of the memory channel: 0 below 12 cycles, 1 from 12, 2 from 36 and 3 from 72 cycles.
``+pressure=N`` holds it at N.

Line data
~~~~~~~~~

Fill data comes from a memory image rebuilt from the trace.
Every load and store before the warm-up marker writes the image.
After the marker, the first load of a byte that no store has reached first gives that byte its value at the start of the replay.
Bytes that no record ever shows read as a hash of their address and the seed.
During the replay every committed load and store writes the image, and each demand fill carries its targets' loaded values at their offsets, so the word a producer load loaded is always in its line.

``NOISE=random_values`` replaces the value of every committed load on the commit port and every fill line with seeded random data.

DTLB model
~~~~~~~~~~

The DTLB accepts a probe every cycle and answers in the next cycle, in order.
Virtual pages 0x80000 to 0x8FFFF (the 256 MB above 0x80000000) are mapped, and every other page faults.
The default mapping adds 0x40000 to the page number (1 GB), so a request that carries a virtual line by mistake is seen.

.. list-table::
   :header-rows: 1

   * - plusarg
     - effect
   * - ``+tlb_mode=identity``
     - physical page equals virtual page
   * - ``+tlb_miss=N``, ``+tlb_fault=N``
     - N per mille of mapped probes miss or fault
   * - ``+tlb_ready=N``
     - probe ready is high in N per mille of cycles
   * - ``+tlb_alias=A:B``
     - virtual page A maps to the physical page of B

Control
~~~~~~~

The APB3 driver has a read and a write task, which drive the setup phase on a falling edge, wait for PREADY and stop the test on PSLVERR.
The register offsets are kept in ``dv/tb/cpf_tb_regs.svh``.
The test reads ``ID``, clears the correlation engine's enable bit in ``CTRL`` for ``CORR=0``, and reads every event counter at the end.
``+regs=OFFSET:VALUE,...`` (hex) writes further registers after reset, in order.

Every test starts from random initial state (``--x-initial unique --x-assign unique``, ``+verilator+rand+reset+2`` and ``+verilator+seed+SEED``) and holds ``rst_n`` low for 8 cycles.
A watchdog stops it after ``+max_cycles`` (4,000,000) cycles, or when no instruction commits for ``+stall_cycles`` (20,000) cycles.

Measurements
------------

Target loads
~~~~~~~~~~~~

The target loads are chosen from the trace alone, so the runs with and without the correlation engine count the same loads.
A prefetch-free LRU model of the reference L1 (64 KB, 4 ways) runs over the replayed loads in program order, warmed from the warm-up marker.
Over the measured region, a load PC is strided when at least three quarters of its instances repeat the previous address delta, because those are the baseline engines' work.
The target loads are the non-strided PCs with the most misses in that model, each with at least a tenth of the misses of all non-strided PCs, at most four.

.. list-table::
   :header-rows: 1

   * - figure
     - definition
   * - target misses
     - loads of a target PC in the measured region whose L1 access has outcome ``DEMAND_MISS``
   * - coverage
     - 1 minus the target misses with the correlation engine over those without it (``CORR=0``), same kernel and seed; the target is the mean over the six kernels
   * - correlation request
     - a transfer on the request port with cancel low and engine ``ENGINE_CORR``, accepted while the commit point is in the measured region
   * - accuracy
     - correlation requests used before eviction over correlation requests; a request dropped because its line was present counts as not used
   * - noise
     - with ``NOISE=random_values``, correlation requests accepted after the 50,000th replayed commit, per 1,000 commits after it
   * - score
     - correlation requests whose virtual line a target load loads within the next 2,000 committed instructions (``+score_window``), counted from the oldest uncommitted instruction when the request is accepted

The score compares every correlation request with what the program really loads next, independently of the cache models.
``corr_any_load`` counts the requests whose line any load reads within the same window.

Result lines
~~~~~~~~~~~~

A run prints one ``CPF_TARGET`` line per target load, one ``CPF_EVENTS`` line with every event counter, and one ``CPF_RESULT`` line of ``key=value`` fields.

.. list-table::
   :header-rows: 1

   * - key
     - content
   * - ``kernel``, ``seed``, ``corr``, ``noise``
     - the run
   * - ``instructions``, ``cycles``
     - replayed commits and cycles of the whole run
   * - ``measured_instructions``, ``measured_cycles``, ``ipc``
     - the measured region
   * - ``targets``, ``target_misses``, ``target_late``
     - target PCs, their misses, and those of the misses that merged into the MSHR of a prefetch
   * - ``loads``, ``load_misses``, ``prefetch_hits``
     - every load of the measured region
   * - ``corr_issued``, ``corr_used``, ``corr_late``, ``corr_redundant``, ``corr_unused_evicted``, ``corr_accuracy``
     - correlation requests of the measured region and their fate (late is used by a merge into the MSHR)
   * - ``corr_scored``, ``corr_score``, ``score_window``, ``corr_any_load``
     - scoring against the trace
   * - ``corr_after_50k``, ``instructions_after_50k``, ``corr_per_kilo_after_50k``
     - the noise figure
   * - ``stride_*``, ``stream_*``, ``spatial_*``
     - requests and uses of the baseline engines in the measured region
   * - ``cancelled``, ``dram_lines``, ``branches``, ``mispredicts``, ``tlb_probes``, ``errors``
     - environment counts
   * - ``monitor_errors``, ``refmodel_unpredicted``, ``refmodel_mismatches``
     - errors of the port monitor, requests the reference model did not predict, and drop-count and register mismatches

The directed latency tests report their figures on lines ``CPF_RESULT test=latency trigger=<demand|hop|baseline> latency=N``, which the summary reads from the logs given with ``--latency``.
``make test`` ends with ``scripts/targets.sh``, which prints the summary with the logs of ``latency_demand``, ``latency_baseline`` and ``latency_hop``.
A latency figure that is missing prints as FAILED, and a missed target as MISSED, and neither fails ``make test``.

The passive port monitor and the C reference model of the directed testbench are part of every run.
The event counters are read over APB after a drain of 2,000 cycles, and the model then compares its drop counts with them.
``monitor_errors``, ``refmodel_unpredicted`` and ``refmodel_mismatches`` in the result line give their counts.

A run fails on a watchdog, on an error of the environment's own checks (a request withdrawn or changed before it is accepted, cancel without valid, a request whose page no DTLB probe hit, a request of another ASID), on a monitor error, on a request that the reference model did not predict, on a drop count or register read that disagrees with the model, or when it prints no result line.
The result line is printed before the run fails, so the summary still has its figures.
A missed target does not fail it.

Kernel analysis
---------------

The figures below come from ``make test`` at seed 1 (measured region, correlation engine on), with the event counts of the whole run.
They were measured on the design before the demanded-entry rule, the friendly-producer fault rule and the theta_cov reset value of 32, which this analysis led to, and the README gives the figures of the current design.
Coverage compares the target misses with the run in which the correlation engine is disabled.

.. list-table::
   :header-rows: 1

   * - kernel
     - target loads
     - trigger kind that can cover them
     - coverage
     - main drops (whole run)
   * - ``linked_list``
     - the node load of the walk (PC 0x80000032)
     - none
     - 0.0%
     - 23,482 demand triggers held back by the late counter, 3,136 late drops
   * - ``bfs``
     - ``visited[u]`` and the vertex record (PCs 0x8000007e and 0x80000060)
     - friendly producer on ``queue`` for the vertex record, and a hop from the record for ``visited[u]``
     - 0.0%
     - 23,480 held back late, 2,071 late drops, 13,950 throttled
   * - ``hash_chain``
     - the chain-node and bucket-head loads (PCs 0x8000005e and 0x80000054)
     - friendly producer on the query key for the bucket head, and a hop from the bucket line for the node
     - 0.0%
     - 21,808 throttled, 9,594 held back late, 1,456 shadow entries with 388 uses
   * - ``cond_gather``
     - ``a[b[i]]``
     - friendly producer on ``b``
     - 10.3%
     - 9,426 throttled, 1,534 zero-confidence triggers
   * - ``csr_spmv``
     - ``x[col[k]]``
     - friendly producer on ``col``
     - 0.6%
     - 7,366 queue full, 6,380 recent-line duplicates, 4,249 throttled
   * - ``ptr_array``
     - ``p[i]->weight``
     - friendly producer on ``p``
     - 0.0%
     - 48,055 throttled, 45,837 busy line buffers, 22,619 queue full

Stages of the correlation path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table follows the four kernels with the lowest coverage through the correlation path, from the event counters of the whole run (warm-up and measured region) and the request log that ``+pf_log`` writes.
It was measured with the testbench run directly at seed 1, which gives the same figures as ``make test``.
The log names the engine of a request and not its requester ID, so the correlation requests of the three trigger kinds are counted together there.
The arbiter's classes and the time a request waits in the queue are visible neither at the ports nor in the counters, so they were counted on ``bfs``, ``hash_chain`` and ``ptr_array`` by a probe bound to the arbiter and the queue in a build of its own, which is not part of the testbench and gave the same result lines (second table).

.. list-table::
   :header-rows: 1

   * - stage
     - ``linked_list``
     - ``bfs``
     - ``hash_chain``
     - ``ptr_array``
   * - trees recorded
     - 3,159
     - 677
     - 994
     - 696
   * - edges written
     - 4,312
     - 2,859
     - 1,827
     - 348
   * - demand triggers held back by the late counter
     - 23,482
     - 23,480
     - 9,594
     - 1,171
   * - chain starts
     - 1,568
     - 2,053
     - 22,186
     - 69,442
   * - ``EV_TRIGGER_BUSY`` (detector busy, or both line buffers taken)
     - 84,812
     - 10,887
     - 24,174
     - 45,837
   * - late drops (demand-line filter)
     - 3,136
     - 2,514
     - 1,076
     - 2,827
   * - throttled by the arbiter
     - 0
     - 23,081
     - 21,808
     - 48,055
   * - shadow entries / shadow uses
     - 0 / 0
     - 1,540 / 106
     - 1,456 / 388
     - 3,218 / 1,106
   * - queue full / duplicates (queue, filter)
     - 0 / 0, 0
     - 0 / 630, 120
     - 0 / 742, 5,005
     - 22,619 / 18,734, 5,595
   * - correlation requests issued, whole run (used, redundant)
     - 0
     - 0
     - 908 (245, 550)
     - 4,690 (149, 4,538)
   * - correlation requests in the measured region (used)
     - 0
     - 0
     - 2 (2)
     - 2,169 (89)
   * - baseline requests, whole run: stride, stream, spatial
     - 0, 0, 112
     - 257, 43, 257
     - 2,794, 20, 512
     - 7,378, 1,942, 258

A redundant request found its line already in the L1 or in flight, so the L1 dropped it and it brought no fill.

.. list-table:: Requesters by the probe (whole run)
   :header-rows: 1

   * - kernel, requester
     - cycles at LOW
     - falls / rises
     - shadow inserts / uses
     - throttled
     - issued (used)
     - mean wait in the queue (cycles)
   * - ``bfs``, stride
     - 1,090,822 of 1,116,917
     - 1 / 0
     - 1,366 / 93
     - 20,484
     - 257 (6)
     - 3.0
   * - ``bfs``, demand beat
     - 0
     - 0 / 0
     - 0 / 0
     - 0
     - 0 (0)
     - none issued
   * - ``hash_chain``, friendly
     - 540,698 of 621,249
     - 3 / 2
     - 1,293 / 361
     - 19,366
     - 775 (188)
     - 3.0
   * - ``hash_chain``, hop
     - 0
     - 0 / 0
     - 0 / 0
     - 0
     - 130 (54)
     - 3.0
   * - ``hash_chain``, demand beat
     - 0
     - 0 / 0
     - 0 / 0
     - 0
     - 3 (3)
     - 3.0
   * - ``ptr_array``, friendly
     - 96,064 of 224,495
     - 16 / 15
     - 1,579 / 734
     - 23,460
     - 4,174 (149)
     - 229.2
   * - ``ptr_array``, demand beat
     - 163,461 of 224,495
     - 2 / 1
     - 1,233 / 249
     - 18,471
     - 516 (0)
     - 609.3

The wait runs from the insertion of the candidate into the queue to the acceptance of its request.
The used counts are the feedback events of either level that carry the requester, and together the correlation requesters of a kernel give the used and issued counts of the request log.
On ``bfs`` the friendly and hop requesters had no candidate, and the 2,532 queued candidates of the demand-beat requester were all dropped, 2,514 of them as late.

``linked_list`` is a serial walk over a circular list, so the only fill that knows the next node's address is the demand fill of the current node, and the core issues the load of the next node in the cycle after that same fill.
Every one of the 1,568 demand-beat chains that ran produced a late candidate (3,136 late drops, two candidates per chain), the late counters of the node entries saturated, and the other 23,482 demand beats were held back.
No friendly producer exists, because nothing walks the list ahead of the core, and no prefetch fill carries a hop, so a prefetcher of this kind cannot remove these misses, and the kernel counts 0% in the mean of the six.

On ``bfs`` the correlation path is lost before the correlation engine.
The vertex record can only be fetched early by a friendly-producer chain, which starts from a baseline prefetch fill of a line of ``queue``.
The stride engine trains on ``queue``, but it also triggered on the neighbor load (PC 0x80000070), whose accesses step 4 bytes through one 64-byte record and merge into the record's MSHR with the outcome ``DEMAND_MISS``.
Each of those triggers offered lines 12 and 13 lines past the record, in the unused space between records, so the stride requester's first 256 requests had 6 uses.
It fell to LOW at the end of that first issue window and never rose, so it issued nothing after cycle 26,090 and was LOW for 1,090,822 of the 1,116,917 cycles, because its shadow entries were mostly those useless lines (93 uses of 1,366 entries).
The lines of ``queue`` were therefore never prefetched (3 prefetch hits in the measured region), no friendly trigger was captured, and every chain was a demand-beat chain, late for the same reason as on ``linked_list``.

A stride trigger rule that ignores a miss in the line of the entry's previous access was tried on this kernel, and it is not part of the design.
With it the stride requester stayed out of LOW (415 stride requests in the whole run, 248 of them used), the arbiter throttled 7,966 candidates instead of 23,081, and the chain starts rose from 2,053 to 5,070, with 255 requests carrying a hop.
The 294 correlation requests of that run issued between cycles 154,712 and 309,661, in the warm-up, and 21 of them were used, 7 redundant and 266 evicted unused, mostly lines of ``visited``, so the correlation requesters fell to LOW and none issued in the measured region.
The target misses were 17,170 with the correlation engine on and off, a coverage of 0.0%.

A second rule was then tried, and it is not part of the design either.
A stride under a line stepped, and could trigger, only once its accesses had entered the next line in sequence, and a stride entry whose own accesses broke off before they reached its tested candidate stopped issuing.
With it the stride requester stayed out of LOW and issued 415 requests in the whole run, 248 of them used, all of them lines of ``queue``, and the chain starts rose from 2,053 to 8,298.
The 295 correlation requests issued between cycles 68,145 and 122,609, all in the warm-up (259 vertex records from friendly chains and 36 lines of ``visited`` from hops), and 15 were used, 12 redundant and 268 evicted unused, so the friendly and hop requesters fell to LOW.
The target misses were 17,170 with the correlation engine on and off, a coverage of 0.0%.
The request log of that run, split against the trace, shows that the unused lines were right but came too early.
Every one of the 295 lines was loaded later by the program, and between a request and the next load of its line the program loaded a median of 986 other distinct lines, against the 1,024 lines of the L1.
The chains did not compute from data that the traversal had not yet produced, because 388 of the 415 stride requests came after the traversal had written all 16 entries of their line of ``queue``.
The lead is set by the stride distance on ``queue``, 12 lines or 192 vertices ahead of the core, and each vertex brings about 5.5 other lines into the L1, so the chains' lines are evicted before the core reaches them.
The same rule lowered the coverage of ``csr_spmv`` from 20.6% to 16.6%, because a 4-byte stride entry of that kernel broke often and stayed silent, and the ``bfs`` and ``csr_spmv`` replays failed with 5 and 3 requests that the reference model did not predict, whose cause was not found.

The design judges each stride load instead by its own used lines (Load usefulness in the Chios-PF interface specification), and the figures of this paragraph come from the revision that introduced that rule.
On ``bfs`` the neighbor load is silenced and the stride requester stays out of LOW (it went from HIGH to MID once, at cycle 530,278, read from the reference model's class changes), so ``queue`` is prefetched and 295 correlation requests issue, all in the warm-up.
With the rule's first constants (a credit of 4 for a used line and a reset value of 32), 269 of them were evicted unused, and a request was followed by a median of 987 other distinct lines before the next load of its line, so the lead found above still holds.
``make test`` on that revision gave 17,196 target misses with the correlation engine off and 17,193 with it on, a coverage of 0.0%.
On ``csr_spmv`` the coverage rises from 20.6% to 21.5% (19,131 target misses off and 15,015 on), with 4,217 correlation requests, 98.3% of them used.

The early counter of each correlation entry now controls the lead of friendly chains (Correlation table in the Chios-PF interface specification).
It counts the L1 unused evictions against the used lines of the entry's friendly requests, which carry the root entry in their load ID, and an entry at 3 starts its friendly chains at L2, except one early lookup in 16.
Two actions for a saturated entry were measured on ``bfs`` (seed 1, whole run, from the request log of the replay, whose split by requester and level is not in the result line).

.. list-table::
   :header-rows: 1

   * - rule
     - correlation requests
     - friendly requests
     - used, redundant, evicted unused
     - last request (cycle)
     - target misses (measured)
   * - no control (the revision before)
     - 300
     - not split
     - 17, 17, 266
     - 131,683
     - 17,193
   * - friendly trigger only from the first candidate of a baseline trigger (a build of its own, not part of the design)
     - 250
     - 217 at L1
     - 17, 12, 221 (every friendly request evicted unused)
     - 985,351
     - 17,196
   * - friendly chains at L2 (this design)
     - 264
     - 39 at L1, 220 at L2
     - 151, 2, 111 (149 of the L2 requests used, every L1 friendly request evicted unused)
     - 129,554
     - 17,196

The first candidate of a stride trigger on ``queue`` lies 12 lines ahead against 13 for the second, so it leaves the lead almost as it was, and none of its friendly requests were used although the friendly requester stayed out of LOW long enough to issue 70 requests in the measured region.
At L2 the same lines are no longer lost, and 149 of the 220 L2 requests were used, while the L1 keeps its lines for the core.
The 39 friendly requests at L1 are those issued before the first unused evictions reached the counter, about a thousand lines after each request, and the turns.
The control leaves the coverage of ``bfs`` at 0.0% (17,196 target misses with the correlation engine on and off).
Every correlation request still issues in the warm-up, and the friendly requests stop after 259 issues, at cycle 129,554, which fits a fall of the friendly requester to LOW at the end of its first issue window of 256 (the class itself was not read in this run).
A used line of an L2 request is reported only when the core loads it, about a thousand lines after the request, so many of the window's used events can arrive after it closes, and the shadow filter's entries expire after 505 to 513 demand misses, before the core reaches their lines.
The whole run counts 13,950 throttled candidates, 796 shadow entries with 53 uses, 2,071 late drops and 23,480 demand triggers held back late.
Friendly chains at L2 carry no hop continuation, so the requests that carried one fell from 259 to 39 (``EV_HOP_ISSUED``).
On ``csr_spmv`` and ``cond_gather`` no entry saturates its early counter in the measured region, and their figures are unchanged (15,015 and 2,932 target misses).

On ``hash_chain`` the friendly chains from the query key reach the bucket head, and the chain node follows as a hop from the bucket line's fill.
The bucket array is 64 KB, the size of the L1, and 70% of the bucket-head loads hit (4,169 misses in 14,000 lookups), so 550 of the 908 correlation requests were redundant.
A redundant bucket request brings no fill, so its hop to the chain node, the load with 14,008 of the 18,177 target misses, is lost with it.
After cycle 204,600, in the warm-up, only 2 correlation requests issued, both in the measured region, while the arbiter throttled 21,808 candidates and sampled 1,456 into the shadow filter, so the friendly requester was at LOW.
The friendly requester's shadow entries were used 361 times in 1,293 (28%), close to the miss rate of the bucket head, while a rise needs 10 uses in 16 inserts, and it was LOW for 540,698 of the 621,249 cycles of the run. The other 163 shadow entries, with 27 uses, belong to the spatial requester.

On ``ptr_array`` the friendly requester rises out of LOW, but 4,538 of the 4,690 correlation requests were redundant, so they were late rather than wrong (see the split below).
The loop is bound by the L1 MSHRs. 49,970 of the 50,000 weight loads of the measured region miss, the core keeps about 57 iterations in its window, and the measured region takes 2.03 cycles per iteration, close to the 1.9 cycles per miss that 16 MSHRs give at the 31-cycle latency of an L3 hit.
The request port is ready only while an MSHR is free, and the probe found a request presented and waiting for ready in 194,967 of the 224,495 cycles of the run.
The friendly requests therefore waited 229 cycles in the queue on average (2,958 of 4,174 waited 128 cycles or more), about 113 iterations of the loop, while the stride prefetches of ``p`` that start these chains run 96 iterations ahead, and 14,866 friendly candidates found the queue full.
The requests are therefore held at the request port, behind the MSHRs that the core's own misses take, and not in the extractor or the executor.
How many of the 45,837 ``EV_TRIGGER_BUSY`` counts were extractor jobs dropped with both line buffers busy rather than tree triggers was not measured.

The unscored requests of ``csr_spmv`` and ``ptr_array`` were split by where the trace loads their lines after the request is accepted. The split was measured on the design before a shadow use had to be a demand miss after the fill time and before the entry expires, when these kernels issued 439 and 5,161 correlation requests, and was not measured again.
A line is right when a target load reads it later than the score window, and wrong when no target load reads it again, whether or not another load does.
The split also counts the lines that a target load read in the 2,000 records before the request, and distances are given in executions of the target loads.
It was computed from a run log, the request log that ``+pf_log`` writes and the trace, and it does not change the score.
The figures below come from the testbench run directly at seed 1 with ``+pf_log`` added, which gives the same requests and scores as the runs above.

.. list-table::
   :header-rows: 1

   * - kernel
     - requests / scored
     - right, after the window (executions ahead)
     - wrong, another load only
     - wrong, no later load
     - read by a target load just before the request (executions behind)
   * - ``csr_spmv``
     - 439 / 276
     - 30 (178 to 12,832)
     - 0
     - 133
     - 152 of 163 (1 to 182)
   * - ``ptr_array``
     - 5,161 / 723
     - 3,577 (9,853 to 9,999)
     - 0
     - 861
     - 4,438 of 4,438 (1 to 147, median 48)

The low scores therefore come mostly from late requests, not from wrong addresses.
On ``ptr_array`` every unscored request is for a line that the target load had read shortly before, and the next read of that line is in the next pass over the 10,000 pointers, or nowhere in the last pass, which gives the 861 wrong lines.
On ``csr_spmv`` 152 of the 163 unscored lines had just been read, and the 30 lines read again after the window are later gathers from the same lines of ``x`` at a random distance.
No request of either kernel is for a line that only another load reads.
The request fates agree, because 4,955 of the 5,161 requests of ``ptr_array`` and 323 of the 439 of ``csr_spmv`` found their line already in the L1 or in flight, and on ``ptr_array`` 1,026 of the 2,760 used stride requests were themselves late (used by a merge into their MSHR).
Where the delay between a friendly fill and its requests arises (the queue, which drops 48,516 candidates of ``ptr_array`` as full, or the busy line buffers) was not measured.

Friendly-producer gathers
~~~~~~~~~~~~~~~~~~~~~~~~~

On ``csr_spmv`` and ``cond_gather`` nearly every correlation request is used (115 of 117 and 1,527 of 1,558), so their coverage is set by how many requests issue, not by their addresses.
The analysis was made on the design before the two changes that it led to, when theta_cov was reset to 128 and every DTLB fault of a correlation request decremented its root entry.
The table follows the friendly producer of each kernel (``col`` at PC 0x8000005c, ``b`` at PC 0x80000036) through the measured region at seed 1.
It was counted by a probe bound to the block in a build of its own, which is not part of the testbench and gave the same result lines as ``make test``.
A request's lead is the time from its acceptance to the first demand access of its line.

.. list-table:: Friendly-producer path, measured region
   :header-rows: 1

   * - stage
     - ``csr_spmv``
     - ``cond_gather``
   * - stride requests whose line the producer reads first, and their mean lead
     - 781, 731 cycles
     - 1,411, 1,335 cycles
   * - friendly lookups of queued baseline candidates triggered by the producer
     - 1,850
     - 4,269
   * - friendly triggers captured
     - 31
     - 4,269
   * - tracker entries allocated for a friendly trigger
     - 27
     - 1,822
   * - friendly fills that hit the tracker
     - 27
     - 1,685
   * - of these, entry at zero confidence (``EV_ZERO_CONFIDENCE``)
     - 0
     - 1,327
   * - of these, dropped with both line buffers busy
     - 4
     - 27
   * - chain starts
     - 364
     - 5,316
   * - friendly candidates, of which throttled, demoted to L2
     - 364, 0, 0
     - 5,325, 708, 138
   * - friendly candidates queued, found the queue full
     - 117, 247
     - 4,570, 0
   * - friendly requests issued (used)
     - 117 (115)
     - 1,557 (1,527)
   * - cycles with a request waiting for ready at the port
     - 85,305 of 103,433
     - 1,959 of 191,990

Over the whole run, 8,177 of the 8,257 friendly triggers captured on the two kernels had all eight words of the line qualifying and the others had seven, and each friendly fill gave a start for both halves of every qualifying word (16 for most lines), so the extractor takes every qualifying word.
The stride engine runs far enough ahead on both producers, and the friendly requests that issue lead the core's load of their line by 574 cycles on average on ``csr_spmv`` and by 1,024 to 2,047 cycles for most of those on ``cond_gather``.

On ``csr_spmv`` the friendly trigger is rarely captured, because ``col`` is not a friendly producer.
In 10 of the 11 snapshots of the candidate table taken every 20,000 cycles, ``col`` was a target candidate and not a friendly one, and 236 of the 244 edges written from ``col`` carried the friendly flag clear, so the friendly lookups of ``col`` missed the table.
Its prefetch coverage is below theta_cov (128, one half) at most epoch ends, because the lines of ``col`` that are not prefetched in time miss, and every later load of such a line that merges into its MSHR counts as a miss too.
In the first 150,000 cycles of the run the demand port showed 4,656 misses, 975 prefetch hits and 19,504 hits of ``col`` (a coverage of 17%), and the sample table, whose miss counter saturates at 63, held between 22 and 57 prefetch hits against 31 to 63 misses for ``col`` at the snapshots taken every 10,000 cycles.
Stride candidates of every stride entry, ``col`` included, are lost at the queue, where 3,707 of the measured region crossed their page and 3,684 found the queue full.
Allowing page crosses (``page_cross_allow`` set) alone left ``col`` a target candidate.
The queue is full because the core's misses on ``x`` hold the 16 L1 MSHRs, and the request port is ready only while one is free.
The same wait drops 247 of the 364 friendly candidates as queue full.
The 15,455 duplicates of the stride requester over the whole run (10,072 in the queue, 5,383 in the recent-line filter) come mainly from its degree of 2, because each trigger offers the lines 12 and 13 ahead, and the first of these is the second line of the previous trigger.
The demand-beat requester was at LOW through the whole measured region, which throttled 3,133 of its candidates and sampled 209, and the spatial requester was at LOW for 67,679 cycles (746 throttled).
With theta_cov at 32 (``+regs=8:00200404``), ``col`` was a friendly producer in every snapshot, 961 triggers were captured, 3,772 correlation requests issued and 3,648 were used, and the target misses fell from 19,134 to 15,523 against the run with the correlation engine off at the same setting (18.9% coverage).
7,486 friendly candidates then found the queue full.
The noise figure of ``csr_spmv`` and ``cond_gather`` stayed at 0.000 at that setting.
At that setting ``bfs`` and ``linked_list`` kept their target misses (17,137 and 13,000), and ``hash_chain`` and ``ptr_array`` had 18,177 and 49,960, but the reference model did not predict 3 and 1 of their requests, so those runs failed, and the disagreement was not resolved.

On ``cond_gather`` the entry of ``b`` is at zero confidence for most friendly fills of the measured region.
The measured region gathers from ``a_meas``, the lowest array, at 0x80002000, so the chains of the negative indices (half of them) compute addresses below 0x80000000, outside the pages that the DTLB maps.
Each of those requests faults in the DTLB and, as the response checks of the specification require, decrements the confidence of its root entry, and the run counted 2,321 DTLB faults.
In the warm-up the same chains land in ``a_meas``, which is mapped but not read until the measured region, so they issue and are evicted unused.
The friendly requester therefore fell to LOW 13 times in the warm-up (LOW for 75,971 of the 185,251 cycles of the warm-up, 8,718 candidates throttled), and 7,325 of its candidates were demoted to L2 while it was MID at DRAM pressure 2.
A DTLB fault that sends no confidence verdict for a request of ``REQ_CORR_FRIENDLY`` was first tried in a copy of the queue.
With it the target misses fell from 14,228 to 3,173 (77.7% coverage), 11,515 correlation requests issued and 11,195 were used, and the noise figure was 0.250.
The reference model, which follows the specification, did not predict 28 of the requests of that run, so it failed.
On ``csr_spmv`` under noise it issued no correlation request, and on ``bfs``, ``hash_chain`` and ``ptr_array`` it left the target misses unchanged, with every request predicted by the model.
With both changes (the fault rule and theta_cov at 32), ``cond_gather`` and ``csr_spmv`` gave the same target misses as with each change alone (3,173 and 15,523), which with the other four kernels at their figures above would make a mean coverage of 16.1%.
Both changes are now part of the specification and the design, and the figures of this revision are those of the README, from ``make test``.

Running
-------

.. code-block:: text

   make trace KERNEL=bfs                                # one trace
   make test TEST=top_trace KERNEL=bfs SEED=7           # one run, correlation engine on
   make test TEST=top_trace KERNEL=bfs CORR=0           # the same with it disabled
   make test TEST=top_trace KERNEL=bfs NOISE=random_values
   make test TEST=top_trace                             # 18 runs and the summary
   make top_trace-summary                               # the summary of the last runs

The testbench is built by Verilator into ``build/tb/cw<COMMIT_WIDTH>_ct<CT_ENTRIES>_ne<NODE_ENTRIES>/`` and run logs go to ``run/<kernel>-<off|on|noise>-s<SEED>.log`` in that folder.
``+pf_log=<file>`` writes every accepted request with its fate.
``make test TEST=top_trace`` runs all 18 and prints the summary even when some of them fail.
The summary, ``dv/scripts/trace_summary.py``, prints each kernel's figures and the four targets against their figures, and fails only when a run gave no figure.
Beside the coverage it prints, for information, the coverage that counts a target miss merged into a prefetch's MSHR as covered, and the speedup of the measured region.
