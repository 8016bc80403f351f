##########################
Chios-PF microarchitecture
##########################

Chios-PF sits beside the L1 data cache and watches four streams: retired instructions, L1 demand accesses, L1 fills and cache feedback.
Four engines propose prefetches from them.
The correlation engine learns which load produces the address of a missing load and, when the producer's line arrives, computes the consumer's address in a short chain of integer operations.
The stride, stream and spatial engines are conventional.
One arbiter throttles the engines, and one queue filters, translates and issues what survives.

The block runs on one clock, the L1 data cache clock (533 MHz on ASAP7), and one active-low reset, from which ``cpf_reset_sync`` makes two.
``reset_all_rst_n`` is asserted asynchronously when ``rst_n`` falls and resets most of the logic.
``reset_port_rst_n`` is asserted at the first rising edge after the fall, because the L1, the DTLB and the APB master keep sampling the outputs while the block alone is reset.
It resets every flop that an output is decoded from: the request register of the queue port, the probe valid, the state and presented flags of the queue entries, the demanded bits, the control broadcast of the commit ingest and the APB response and hold flops.
The request and probe payloads have no reset and load only with a new request or probe, so they hold as well.
Both resets are released at the second rising edge after ``rst_n`` rises.
Every table is built from flops with reset valid bits, so the flow needs no memory macros.
``cpf_top`` only instantiates and connects the units, and the shared types, reason codes and hash functions live in ``cpf_pkg``.
What is visible at the ports and registers is defined in the Chios-PF interface specification, and this document describes how the design meets it.

*************
Block diagram
*************

.. code-block:: text

      commit port      demand port (2 lanes)         fill snoop          feedback,
           |              |                              |             DRAM pressure
           v              v                              |                   |
    +---------------+  +--------------+                  |                   |
    | commit ingest |<-| sample table |<-----------------+                   |
    |               |->|              |                  |                   |
    +---------------+  +--------------+                  v                   |
        | lanes, values        | alias marks     +----------------+          |
        +-----------+          | epoch end       | data extractor |<----+    |
        v           v          v                 | and histogram  |     |    |
    +----------+  +--------+  +-------------+    |                |     |    |
    | detector |->| source |  | correlation |<-->|                |     |    |
    |          |  | pred.  |  | table       |    +----------------+     |    |
    +----------+  +--------+  +-------------+            | starts       |    |
      | edges        |           ^     ^                 v              |    |
      +--------------|-----------+     |         +----------------+     |    |
                     |                 +<------->| chain executor |     |    |
                     +-------------------------->| 4 contexts     |     |    |
                                                 +----------------+     |    |
                                                         | 4 lanes      |    |
                          +-------------------+          v              |    |
           demand port -->| stride and stream |--->+-----------+        |    |
           demand port -->| spatial           |--->|  arbiter  |<------------+
                          +-------------------+    +-----------+        |
                                                         | grant        |
                                                         v              |
                                               +------------------+  +---------+
                                               | prefetch queue   |->| tracker |
                                               | and filter       |<-|         |
                                               +------------------+  +---------+
                                                 |       ^      |
                                                 v       |      v
                                            DTLB probe  DTLB   request port
                                                       response

      APB3 <--> register block: configuration to every unit, event counts from every unit

The queue also sends confidence verdicts to the correlation table and looks up friendly producers in it and in the histogram, which the diagram leaves out.

*************
Unit overview
*************

The commit ingest (``cpf_commit_ingest``) registers up to ``COMMIT_WIDTH`` records a cycle, decodes each into an operation class, folds its PC into the cPC and PC tag, and matches every load against the candidate table.
It owns the 8-entry ASID map that turns ASIDs into 3-bit context tags, the current privilege, and the committed value of every integer register.
It broadcasts the classified lanes and one control word (events, current context, tag invalidate) two cycles after the records arrive, and it never drops a record.

The sample table (``cpf_sample_table``) counts L1 and L2 demand misses and prefetch hits per cPC in 16 entries.
At each epoch end it scans the entries in 16 cycles, keeps the four best of each category in sorted lists, merges them into the 8-slot candidate table and halves every counter, all while counting goes on.
It also queues the alias marks that the ingest reports and sends them to the correlation table.

The correlation detector (``cpf_corr_detector``) opens a tree on a producer load, writes the records of its 128-instruction window into a 64-record FIFO, and drains them four a cycle into a node table and produce map.
Each node carries an ancestor mask, so after the close the walk writes every root-to-target edge by scanning the marked nodes one a cycle, never by chasing pointers.

The correlation table (``cpf_corr_table``) keeps ``CT_ENTRIES`` producer entries in four ways, each with two successor slots.
It answers two fill lookups, two chain lookups and one friendly-producer lookup from flops every cycle, takes one edge write, one verdict, alias marks and tag invalidates, and keeps the per-entry probation counts, turn counts and recent bits.
It also takes the L1 feedback port, where a friendly request's used or unused-eviction event names its root entry by the load ID that the queue put in the request, and moves that entry's early counter two cycles later.
The data extractor starts the friendly chains of an entry whose early counter is saturated at L2, except on one in 16 of that entry's early lookups, so that chains that run too far ahead stop taking L1 lines the core still needs.

The source predictor (``cpf_source_predictor``) holds eight predicted base-register values with a confident bit.
Every committed lane trains it, using the ingest's register file so that a base written once before a loop is still known.

The data extractor (``cpf_data_extractor``) takes every fill beat, asks the tracker and the correlation table which chain the beat starts or continues, and selects the producer's element from the line.
Its two line buffers hold lines that start more than one chain, and its offset histogram learns which words of a friendly producer's line are used.

The chain executor (``cpf_chain_executor``) holds an 8-entry start queue and four contexts, each with its own two-stage 64-bit ALU and its own candidate lane to the arbiter.
A context completes one operation every two cycles because the lookup of the next entry overlaps the ALU, and two lookup ports are shared round-robin among the contexts and the intake.

The stride and stream engine (``cpf_stride_stream``) and the spatial-region engine (``cpf_spatial``) train on both demand lanes.
Each buffers one trigger per lane and offers one candidate a cycle to the arbiter, dropping triggers that find their buffer full.
The stride engine also keeps a usefulness counter and a probe count for each of 16 load IDs, charged by the queue's issue reports and credited by used-line feedback, and drops the triggers of a load whose counter is zero, except every 64th such trigger of that load, which makes its last candidate only.

The arbiter (``cpf_arbiter``) grants one of seven candidate lanes a cycle by strict priority and round-robin within a priority.
It keeps an accuracy class for each of the six requester IDs from the feedback ports and applies the DRAM-pressure action, which can demote a candidate to L2 or drop it.
A requester at the lowest class issues nothing, and about one in 16 of its candidates enters a 16-entry shadow filter, where later demand misses that come after the line could have been filled, and before the entry expires, decide whether it may issue again.

The prefetch queue (``cpf_prefetch_queue``) checks each granted candidate, keeps up to 16 entries in age order, probes the DTLB with up to four probes outstanding, checks the physical line and the windows, and presents one request at a time.
It owns the 32-entry recent-line filter, the 32-entry demand-line filter that drops correlation requests the core has already made, and the FIFO of confidence and late verdicts, and it holds control and window writes until no request checked under the old setting is presented.
It also compares every demand access with its waiting correlation entries, and drops, or cancels on the request port, an entry whose line the core demands before the request is accepted.

The issued-prefetch tracker (``cpf_pf_tracker``) remembers the L1 requests whose fill must continue a chain or start friendly-producer chains, so a prefetch fill needs one match and a read by index.

The register block (``cpf_regs``) is the APB3 slave with the configuration registers and the 37 event counters, which add the per-cycle counts of nine units.

*********
Pipelines
*********

Edge 0 is the rising edge that samples the input, and cycle n is the cycle that follows edge n.
Signal suffixes name stages.
From the arbiter on they equal the cycle numbers of the hop column below, while in the front end a stage can span more than one cycle.

Fill-to-request path
====================

The table follows a three-operation chain (two operations and the address add of the target load) with idle contexts, an empty start queue and queue, a free lookup port, a DTLB that accepts at once and answers in the next cycle, and the request port ready.

.. list-table::
   :header-rows: 1

   * - cycle
     - every trigger kind
   * - 0
     - tracker match and root lookup by key on fill port 0, line, root entry and tracker entry registered
   * - 1
     - fill port 1 read by index for a tracker hit, job built, word select with width and sign, start register loaded
   * - 2
     - start presented, intake, operation 1 EXEC1 and successor lookup
   * - 3
     - operation 1 EXEC2
   * - 4
     - operation 2 EXEC1
   * - 5
     - operation 2 EXEC2
   * - 6
     - operation 3 EXEC1 (address add), lookup of the load's own entry
   * - 7
     - operation 3 EXEC2, candidate register loaded
   * - 8
     - candidate at the arbiter (s8), classify and grant
   * - 9
     - queue insertion checks (s9), entry written, probe register loaded directly
   * - 10
     - DTLB probe presented and accepted (s10), recent-line and demand-line filters matched
   * - 11
     - DTLB response (s11), enable, window, physical duplicate and tracker checks (the tracker's lines compared in the queue), request register loaded directly
   * - 12
     - request valid (s12)

Every trigger kind yields its request in cycle 12, against a target of 12.
The demand path takes the same cycle as the tracker path because the beat's line and root entry are registered before the word select, so no lookup answer drives a register enable.
A start that arrives while the start queue holds work is queued without its slots and adds one cycle for the root read plus its wait.

Each chain operation takes two cycles, and its add is made in the second.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - intake
     - slot choice, made in the table and carried with the slots or with the root entry read by index, budget split and fork
   * - EXEC1
     - operand select (immediate, chain value or source prediction) with the operands registered, shift decode, lookup of the successor's own entry by key
   * - EXEC2
     - 64-bit add, logic operations, shifts, W-form sign extension, then a candidate for a load successor or the next EXEC1 with the slot that the table chose for the entry read in EXEC1

Commit path
===========

.. list-table::
   :header-rows: 1

   * - cycle
     - stage
     - work
   * - before edge 0
     - s0
     - PC folded into cPC and PC tag ahead of the s1 flops
   * - 0
     - s1
     - decode, candidate match with tag learning and alias detection in lane order, ASID map lookup and victim choice, context tag and privilege of each lane, consumer keys compared with the source predictor's entries and the matches registered
   * - 1
     - s2
     - lanes and control word presented. The detector classifies lanes, picks the root and finds the window end and aborts by prefix counts. The source predictor trains and allocates, the histogram counts, tag invalidates apply, and the register file takes the lanes at the end of the cycle
   * - 2
     - s3
     - detector FIFO write with accept or drop per lane, use-count decrement, root node registered
   * - 3 on
     - d0 to d3
     - drain of up to four records a cycle: head read, produce map read with forwarding from the same group and the group ahead, node decision and write, ancestor masks and marked set
   * - after the close
     - w0, w1, s4
     - walk: lowest marked node and its child entry, parent read and edge built with the allocation key compared with the source predictor's entries, edge and source-predictor allocation presented, table written at the end of s4

The drain sustains four records a cycle whatever their dependences, because the node decision in d2 is a chain of four small steps with no table lookup and every earlier writer is found in d1.
An edge written at the end of s4 is seen by lookups from the next cycle.

Demand path
===========

.. list-table::
   :header-rows: 1

   * - cycle
     - sample table
     - stride
     - stream and spatial
   * - 0
     - match against 16 entries, allocation ranking, counters written at the end of the cycle
     - cPC match over 16 entries
     - page match over 8 trackers, region match (16) and pattern key match (32)
   * - 1
     - counts visible, epoch count
     - resolve against the previous cycle's writes, allocate, write the last address, 48-bit delta
     - resolve, train or set the footprint bit, allocate
   * - 2
     -
     - stride and confidence update, trigger, step times distance, usefulness read
     - first line and count in the page, pattern store of a victim, push to the lane buffer
   * - 3
     -
     - 64-bit first address, page check, load judgement, push to the lane buffer
     - working register
   * - 4
     -
     - working register
     - presented register loaded
   * - 5
     -
     - presented register loaded
     - candidate at the arbiter (s8)
   * - 6
     -
     - candidate at the arbiter (s8)
     -

With a free arbiter and an empty queue the request follows four cycles after the candidate reaches the arbiter, in cycle 10 for stride and cycle 9 for stream and spatial.
The epoch selection runs beside counting for 50 cycles after an epoch end: 16 scan cycles, the last insertion into the sorted lists one cycle later, 32 merge cycles (one for each rank of each category) and the candidate table write, and the end pulse follows in the next cycle.

*******
Storage
*******

The figure of about 3 KB covers tables and queues.
Every row below is recounted from the field widths given in the unit sections, at the default parameters (``COMMIT_WIDTH`` 8, ``CT_ENTRIES`` 64, ``NODE_ENTRIES`` 16).
The budget column gives the share each structure was sized for, and the difference is the recount minus the budget.

Tables and queues
=================

.. list-table::
   :header-rows: 1

   * - structure
     - entries x bits
     - bits
     - bytes
     - budget
     - difference
   * - detector FIFO
     - 8 banks of 8 x 50
     - 3,200
     - 400
     - 416
     - -16
   * - committed register file
     - 31 x 64
     - 1,984
     - 248
     - 248
     - 0
   * - sample table
     - 16 x 43 (four counters and their total)
     - 688
     - 86
     - 92 (with the candidate table and alias queue)
     - +31
   * - candidate table
     - 8 x 26
     - 208
     - 26
     - 
     - 
   * - alias mark queue
     - 8 x 11
     - 88
     - 11
     - 
     - 
   * - node table with ancestor masks
     - 16 x 64
     - 1,024
     - 128
     - 140 (with the produce map)
     - +11.25
   * - produce map
     - 31 x 6
     - 186
     - 23.25
     - 
     - 
   * - correlation table
     - 64 x 123 (late and early counters with their turn counts, and the recent bit, included), 16 sets x 8 bits of way ages
     - 8,000
     - 1,000
     - 920
     - +80
   * - source predictor
     - 8 x 90, plus a 56-bit age matrix
     - 776
     - 97
     - 90
     - +7
   * - offset histogram
     - 16 x 46, plus 16 x 8 qualifying-word masks
     - 864
     - 108
     - 100
     - +8
   * - start queue
     - 8 x 96 and a 96-bit head register, plus 5 bits of context tag and privilege
     - 869
     - 108.6
     - 131 (with the contexts and fork registers)
     - +107.1
   * - chain context path state
     - 4 x 140
     - 560
     - 70
     - 
     - 
   * - fork registers
     - 4 x 119
     - 476
     - 59.5
     - 
     - 
   * - issued-prefetch tracker
     - 16 x 96, plus a 4-bit age timer
     - 1,540
     - 192.5
     - 188
     - +4.5
   * - stride table
     - 16 x 77
     - 1,232
     - 154
     - 204 (stride and stream)
     - +20.9
   * - load usefulness table
     - 16 x 12 (a counter and a probe count)
     - 192
     - 24
     - 
     - 
   * - stream trackers
     - 8 x 46, plus 7 bits of pointers
     - 375
     - 46.9
     - 
     - 
   * - spatial generation table
     - 16 x 73
     - 1,168
     - 146
     - 338 (spatial)
     - +1.1
   * - spatial pattern table
     - 32 x 48, plus 9 bits of pointers
     - 1,545
     - 193.1
     - 
     - 
   * - prefetch queue
     - 16 x 128, plus a 120-bit age matrix
     - 2,168
     - 271
     - 306 (with the three filters)
     - +127.9
   * - recent-line filter
     - 32 x 16, plus a 5-bit pointer and a wrap flag
     - 518
     - 64.75
     - 
     - 
   * - demand-line filter
     - 32 x 12, plus a 5-bit pointer and a wrap flag
     - 390
     - 48.75
     - 
     - 
   * - shadow filter
     - 16 x 24 (valid, line hash, requester, age, fill count), plus a 4-bit pointer and timers of 4 and 3 bits
     - 395
     - 49.4
     - 
     - 
   * - verdict FIFO
     - 17 x 10
     - 170
     - 21.25
     - none
     - +21.25
   * - ASID map
     - 8 x 17, plus a 56-bit age matrix
     - 192
     - 24
     - 16
     - +8
   * - total
     -
     - 28,808
     - 3,601
     - 3,189
     - +412

The tables and queues come to 3,601 bytes, 412 bytes (13%) over the budget of about 3.2 KB that includes the demand-line filter, the shadow filter and the late counters.
Without the early counters (16 bytes), the late-turn and early-turn counts of every entry (64 bytes) and the recent bits (8 bytes), the correlation table would be 8 bytes under its share, and with them it is 80 bytes over.
A turn count per entry keeps the lookups of one entry from taking the turns of another, and the recent bit keeps entries whose code has stopped from holding their ways at confidence 3.
The rest of the correlation table fits its share since a successor slot is stored in 33 bits, because the load shape and the operand share one field and a predicted operand keeps its source-predictor index in the immediate field.
The detector FIFO meets its share because a record keeps rs2 in the field of the immediate, since a register-register operation reads no immediate and no other record reads rs2.
One verdict FIFO of 17 entries carries both the confidence and the late verdict of a candidate, which sends them together when it leaves, and it cannot fill because one candidate arrives and one verdict entry leaves each cycle, so at most the 16 live entries and the candidate of the cycle can wait.
The start queue keeps no root index, which equals the entry index of every start it takes, and holds one context tag and privilege for all its entries. Its head is also held in a register of its own, which keeps the read by the head pointer off the chain lookup.
Most of the excess is in the prefetch queue, which keeps per entry the 50-bit line (the virtual line until translation, then the physical line), the 16-bit filter hash, the root entry for verdicts, the demanded bit, the load ID of a stride request and a 38-bit trigger (a hop continuation or a friendly-producer trigger) until issue, and in the chain executor, whose four fork registers come on top of the start queue.
The trigger stays in every entry because all 16 entries can hold one at once, as when the queue fills with baseline L1 candidates whose trigger load is a friendly producer, and a smaller table of triggers would lose some of them.

The correlation table scales with ``CT_ENTRIES`` because the set index replaces cPC bits in every entry, and the node table takes 448 bits (56 bytes) at 8 nodes and 2,560 bits (320 bytes) at 32 nodes.

Pipeline registers, line buffers, configuration and counters
=============================================================

These are counted apart from the figure.
Rows not counted in the unit sections (the detector stage registers from s3 to s4, the working and presented registers of the baseline engines, and the pending event counts of each unit) are left out, and ``make synth`` reports the full flop count.

.. list-table::
   :header-rows: 1

   * - group
     - contents
     - bits
     - bytes
   * - ingest pipeline
     - s1 records 8 x 154, s2 lanes 8 x 141, control word 29, pending candidate updates 8 x 18
     - 2,533
     - 316.6
   * - sample table selection
     - epoch counter 16, selection state 463, alias output 12, port event registers 41
     - 532
     - 66.5
   * - detector state
     - marked set, node count and full flag 22, FIFO pointers and count 19
     - 41
     - 5.1
   * - extractor pipeline
     - beat register 608, tracker register 605, start register 202, start lookup 29
     - 1,444
     - 180.5
   * - source predictor matches
     - consumer matches 8 x 8, allocation matches 8
     - 72
     - 9
   * - executor pipeline
     - entry reads 220, ALU stage registers 568, candidate lanes 672
     - 1,460
     - 182.5
   * - arbiter
     - accuracy and shadow counters, sample states and classes of six requesters, round-robin and shadow pointers and pressure 226, control word copy 10, configuration copy 28, output register 168
     - 432
     - 54
   * - queue pipeline
     - probe register and outstanding probes 94, request register 85, tracker allocation 93, verdict FIFO pointers and output 26, control word copy 29
     - 327
     - 40.9
   * - baseline trigger buffers
     - stride and stream 4 x 94, spatial 2 x 95
     - 566
     - 70.8
   * - stride usefulness pipeline
     - used feedback of both levels 2 x 5, and the credits and charge of the update stage 15
     - 25
     - 3.1
   * - bus and reset
     - APB response and hold state 45, reset synchronizer 3
     - 48
     - 6
   * - pipeline registers total
     -
     - 7,480
     - 935
   * - line buffers
     - 2 x 780 (line 512, offsets 64, width 2, sign 1, start record 201)
     - 1,560
     - 195
   * - configuration
     - ``cpf_cfg_t``
     - 456
     - 57
   * - event counters
     - 37 x 32
     - 1,184
     - 148

Cells per unit
==============

``make synth`` synthesizes the whole design hierarchically with the OpenROAD flow for ASAP7, counts the cells and flops of each unit and times the netlist at the slow corner before placement.
That timing uses an ideal clock and puts no wire between the units.
The synthesis of this revision has 456,054 cells, 44,399 flops and 58,089 um2, with no negative setup slack.
Its worst path keeps +93.8 ps and lies inside the prefetch queue, from an entry's state through the age order and the recheck window into the event register.
The last column gives the smallest slack of the paths that end at a flop of the unit, whichever unit launches them, and for the top level also the paths that end at the block's outputs.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - flops
     - smallest slack into the unit
   * - correlation table
     - 87,424
     - 8,020
     - +381.2 ps
   * - commit ingest
     - 48,473
     - 4,622
     - +577.6 ps
   * - prefetch queue
     - 45,649
     - 3,915
     - +93.8 ps
   * - correlation detector
     - 45,285
     - 5,666
     - +368.0 ps
   * - data extractor
     - 43,107
     - 4,039
     - +178.6 ps
   * - chain executor
     - 40,770
     - 3,335
     - +247.0 ps
   * - source predictor
     - 30,476
     - 844
     - +294.7 ps
   * - stride and stream engine
     - 30,323
     - 4,116
     - +400.7 ps
   * - sample table
     - 25,900
     - 1,786
     - +241.0 ps
   * - spatial engine
     - 20,848
     - 3,767
     - +594.4 ps
   * - registers and counters
     - 19,261
     - 1,697
     - +780.8 ps
   * - issued-prefetch tracker
     - 10,552
     - 1,556
     - +587.6 ps
   * - arbiter
     - 7,979
     - 1,033
     - +714.9 ps
   * - top level
     - 7
     - 3
     - +874.1 ps
   * - total
     - 456,054
     - 44,399
     - +93.8 ps

The flow keeps a module as its own level only above a minimum size and dissolves the smaller ones into their parents.
The spatial engine's own logic is below that size, so the synthesis script names it in the flow's keep list, and its row holds the whole engine.
The top level keeps only the reset synchronizer.
The chain executor's count includes the source predictor read selects, one in each context.
The commit ingest keeps 29,973 of its cells in the committed register file, which takes a write from each of eight lanes into each of 31 registers.
The flop count is above the storage recount because pipeline registers, line buffers, configuration and counters are included, and some pipeline registers are not counted in the unit sections.

Unit boundaries
===============

Each unit is laid out alone, with input and output delays on its ports from ``syn/unit_boundary.tsv``, which ``make boundary`` generates from the netlist of ``make synth``.
The whole design is timed at the slow corner with 188 ps, a tenth of the period, on every net that crosses a unit boundary.
A driving bus takes the latest arrival of its bits and a receiving bus the earliest required time of its own bits, and every pair of buses that a net joins is given one cut point midway between the two.
The driving unit must deliver the bus 94 ps before the cut and the receiving unit may start 94 ps after it, so the wire keeps 188 ps and each side keeps half of the remaining slack.
A driving bus with several receivers takes the earliest of its cuts and a receiving bus with several drivers the latest, so no driver's cut is later than a receiver's.
A top-level port has no layout of its own, so its cut is placed 94 ps from the port's delay and the unit on the port takes the whole slack beyond the wire.
The min delays share cut points in the same way at the fast corner, without a wire, because a wire only delays a signal.
A bus that no timed path of the whole design crosses takes the top level's own delays, a quarter of the period as its max delay and a twentieth as its min delay.
These are the configuration into the chain executor and the commit ingest (``regs_all_cfg``), the tracker's allocation ready (``tracker_queue_alloc_ready_s12``) and the APB enable (``apb_regs_penable_s0``).

Every unit is then timed alone on its synthesis netlist against the table, at the slow corner with an ideal clock.
The table gives each bus two slacks.
Its slack beyond the wire is that of its worst pair in the whole design with a wire at every crossing, before the pair is split.
Its slack alone is the worst slack of the bus in its own unit timed alone.
A bus is short when either slack is negative, and a negative slack beyond the wire makes both sides of the pair short.

The two slacks can differ for three reasons.
A bus takes one value for all of its bits, which is pessimistic where its bits come from different paths.
A unit timed alone drives no load from its outputs, while in the whole design a broadcast such as the control word or the configuration drives most of the units, so the slack alone is optimistic there.
The commit ingest's control word (``ingest_all_control_s2``), for example, feeds eight units and keeps +43 ps beyond the wire on its worst pair, into the data extractor, which leaves the commit ingest about +21 ps as its half.
Timed alone, the commit ingest keeps +163 ps on that bus.
A path can also pass through a unit from an input to an output without a flop and so cross two or more boundaries in one cycle.
Because each crossing carries its wire in the whole-design timing, the unit in the middle is left its own synthesis delay between its two cuts, and the units at the ends share the rest.
The table bounds neither the delay that placement adds inside a unit on such a path beyond its synthesis delay nor the load of a receiving unit on a driver's output, which the layouts do not model either.

The cuts are found before clock tree synthesis, with an ideal clock.
In a unit's layout every port delay of the table is timed from the clock pin of one of the unit's own flops, because in the chip the flops of the neighbouring units hang on the same balanced tree.
The far side of each port therefore sees the insertion delay of the unit's own tree at each corner, as a neighbour on that tree would, and the delay does not count against the unit's outputs.
While the clock is still ideal the reference pin adds nothing.
An input path gets no credit for the part of the tree that it shares with the reference pin, so it carries the early and late spread of that part as well as the skew between the reference and its own capturing flop.

``make boundary`` wrote 241 port buses of 13 units from the synthesis of this revision.
The worst slacks of each unit's buses are these:

.. list-table::
   :header-rows: 1

   * - unit
     - buses
     - worst slack beyond the wire
     - worst slack alone
   * - arbiter
     - 27
     - +215 ps
     - -10 ps
   * - chain executor
     - 16
     - -311 ps
     - -150 ps
   * - commit ingest
     - 14
     - +43 ps
     - +93 ps
   * - correlation detector
     - 13
     - +175 ps
     - +4 ps
   * - correlation table
     - 26
     - -311 ps
     - -79 ps
   * - data extractor
     - 21
     - -188 ps
     - -82 ps
   * - issued-prefetch tracker
     - 12
     - +301 ps
     - +34 ps
   * - prefetch queue
     - 37
     - +123 ps
     - +122 ps
   * - registers and counters
     - 23
     - +299 ps
     - +74 ps
   * - sample table
     - 14
     - +364 ps
     - +196 ps
   * - source predictor
     - 12
     - +178 ps
     - +98 ps
   * - spatial engine
     - 8
     - +217 ps
     - +113 ps
   * - stride and stream engine
     - 18
     - +254 ps
     - +134 ps

The boundaries are not met.
Ten buses are short, and the units with a short side are the arbiter, the chain executor, the correlation table and the data extractor.
The chain executor's round trip through the correlation table is short in every timing.
Its lookup keeps -214 ps beyond the wire and the result -311 ps, and both units are short on both buses when timed alone.
The data extractor's start and start valid into the chain executor are short beyond the wire and in the extractor alone, and the start valid keeps only +3 ps in the executor, through which it reaches the table lookup.
The extractor's lookup valid into the correlation table and the table's result back to the extractor are short beyond the wire, and the table alone is at -79 ps on the path from one to the other.
Two paths through a unit keep more than 200 ps beyond the wire on both of their buses and are short only in that unit timed alone.
The arbiter's ready to the spatial engine is at -10 ps from the chain executor's candidate, and the extractor's friendly word mask to the prefetch queue is at -10 ps from the queue's friendly key.

.. list-table::
   :header-rows: 1

   * - bus
     - driver
     - receiver
     - slack beyond the wire
     - slack alone, driver
     - slack alone, receiver
   * - ``executor_table_lookup_s3``
     - chain executor
     - correlation table
     - -214 ps
     - -40 ps
     - -35 ps
   * - ``table_executor_result_s3``
     - correlation table
     - chain executor
     - -311 ps
     - -35 ps
     - -150 ps
   * - ``extractor_executor_start_s2``
     - data extractor
     - chain executor
     - -72 ps
     - -21 ps
     - +87 ps
   * - ``extractor_executor_start_valid_s2``
     - data extractor
     - chain executor
     - -188 ps
     - -82 ps
     - +3 ps
   * - ``extractor_table_lookup_valid_s1``
     - data extractor
     - correlation table
     - -73 ps
     - +6 ps
     - -79 ps
   * - ``table_extractor_result_s1``
     - correlation table
     - data extractor
     - -21 ps
     - -79 ps
     - -7 ps
   * - ``executor_arbiter_candidate_s8``
     - chain executor
     - arbiter
     - +215 ps
     - +111 ps
     - -10 ps
   * - ``arbiter_spatial_ready_s8``
     - arbiter
     - spatial engine
     - +217 ps
     - -10 ps
     - +113 ps
   * - ``queue_extractor_friendly_key_s10``
     - prefetch queue
     - data extractor
     - +475 ps
     - +238 ps
     - -10 ps
   * - ``extractor_queue_friendly_word_mask_s10``
     - data extractor
     - prefetch queue
     - +428 ps
     - -10 ps
     - +217 ps

The timing of each unit alone also finds the worst path from an input into each output bit.
These paths pass through a unit, and the table groups them by the pair of buses with the worst slack alone of each pair:

.. list-table::
   :header-rows: 1

   * - unit
     - from
     - to
     - slack alone
   * - arbiter
     - ``executor_arbiter_candidate_s8``
     - ``arbiter_executor_ready_s8``
     - +139 ps
   * - arbiter
     - ``executor_arbiter_candidate_s8``
     - ``arbiter_spatial_ready_s8``
     - -10 ps
   * - arbiter
     - ``executor_arbiter_candidate_s8``
     - ``arbiter_stream_ready_s8``
     - +177 ps
   * - arbiter
     - ``executor_arbiter_candidate_s8``
     - ``arbiter_stride_ready_s8``
     - +148 ps
   * - chain executor
     - ``extractor_executor_start_valid_s2``
     - ``executor_table_lookup_s3``
     - +3 ps
   * - chain executor
     - ``extractor_executor_start_valid_s2``
     - ``executor_table_lookup_valid_s3``
     - +186 ps
   * - correlation detector
     - ``sp_detector_alloc_index_s4``
     - ``detector_table_sp_index_s4``
     - +4 ps
   * - correlation table
     - ``executor_table_lookup_s3``
     - ``table_executor_result_s3``
     - -35 ps
   * - correlation table
     - ``extractor_table_lookup_s1``
     - ``table_extractor_result_s1``
     - +309 ps
   * - correlation table
     - ``extractor_table_lookup_valid_s1``
     - ``table_extractor_result_s1``
     - -79 ps
   * - correlation table
     - ``queue_table_friendly_key_s10``
     - ``table_queue_friendly_result_s10``
     - +6 ps
   * - data extractor
     - ``ingest_all_control_s2``
     - ``extractor_table_friendly_s1``
     - +303 ps
   * - data extractor
     - ``ingest_all_control_s2``
     - ``extractor_table_lookup_valid_s1``
     - +6 ps
   * - data extractor
     - ``queue_extractor_friendly_key_s10``
     - ``extractor_queue_friendly_word_mask_s10``
     - -10 ps
   * - issued-prefetch tracker
     - ``extractor_tracker_lookup_valid_s1``
     - ``tracker_extractor_entry_s1``
     - +146 ps
   * - issued-prefetch tracker
     - ``extractor_tracker_lookup_valid_s1``
     - ``tracker_extractor_hit_s1``
     - +34 ps
   * - issued-prefetch tracker
     - ``extractor_tracker_pline_s1``
     - ``tracker_extractor_entry_s1``
     - +158 ps
   * - prefetch queue
     - ``l1_queue_req_ready_s12``
     - ``queue_regs_hold_ack``
     - +161 ps
   * - registers and counters
     - ``apb_regs_pwdata_s0``
     - ``regs_arbiter_cfg_written``
     - +385 ps
   * - registers and counters
     - ``queue_regs_hold_ack``
     - ``regs_apb_pready_s0``
     - +160 ps
   * - registers and counters
     - ``queue_regs_hold_ack``
     - ``regs_arbiter_cfg_write``
     - +74 ps

The commit ingest, the sample table, the source predictor, the spatial engine and the stride and stream engine have no path from an input to an output.

Several boundaries are arranged so that the path across them starts at a flop, without moving a cycle:

* The correlation table chooses the continuing slot and its successor ahead of the read, and loads the lookup request flag with the path registers.
* The data extractor registers the executor's lookup of each start's chosen successor beside the start, and the start queue presents its head from a register.
* The commit ingest compares consumer keys for the source predictor a cycle ahead from the s1 lanes.
* The source predictor compares the allocation key and picks the victim a cycle ahead of the detector's edge.
* The correlation table's search applies the valid after the way fold, and port 1 finds the demand port's entry from its own read.
* The chain executor carries the slot choice with the start, and each context selects its source predictor entry from the entries that the predictor presents from its flops, through a third copy of the idle state, with the add of the operation in the next cycle. The predictor's three buses to the executor keep +1,051 ps and more beyond the wire.
* The arbiter registers its own copy of the next cycle's control word from the word that the commit ingest will broadcast, so its stale compare starts at a local flop, and the copy loads at the same edge as the broadcast.
* The tracker presents the valid bit and line of every entry from its flops (``tracker_queue_valid_s11`` and ``tracker_queue_pline_s11``, 816 bits), and the prefetch queue compares them with the translated line beside its own ready entries and the allocation in flight.

*****
Units
*****

.. include:: units/commit_ingest.rst

.. include:: units/sample_table.rst

.. include:: units/corr_detector.rst

.. include:: units/corr_table.rst

.. include:: units/source_predictor.rst

.. include:: units/data_extractor.rst

.. include:: units/chain_executor.rst

.. include:: units/baseline_engines.rst

.. include:: units/arbiter.rst

.. include:: units/prefetch_queue.rst

.. include:: units/pf_tracker.rst

.. include:: units/regs.rst
