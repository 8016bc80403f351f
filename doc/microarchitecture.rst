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
The stride engine also keeps a usefulness counter for each of 16 load IDs, charged by the queue's issue reports and credited by used-line feedback, and drops the triggers of a load whose counter is zero, except every 64th such trigger, which makes its first candidate only.

The arbiter (``cpf_arbiter``) grants one of seven candidate lanes a cycle by strict priority and round-robin within a priority.
It keeps an accuracy class for each of the six requester IDs from the feedback ports and applies the DRAM-pressure action, which can demote a candidate to L2 or drop it.
A requester at the lowest class issues nothing, and one in 16 of its candidates enters a 16-entry shadow filter, where later demand misses that come after the line could have been filled, and before the entry expires, decide whether it may issue again.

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

Each chain operation is split so that no stage holds more than one 32-bit addition.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - intake
     - slot choice, made in the table and carried with the slots or with the root entry read by index, budget split and fork
   * - EXEC1
     - operand select (immediate, chain value or source prediction), low 32-bit add, logic operations, shift decode, lookup of the successor's own entry by key
   * - EXEC2
     - high add with carry, shifts, W-form sign extension, then a candidate for a load successor or the next EXEC1 with the slot that the table chose for the entry read in EXEC1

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
     - 8 x 96, plus 5 bits of context tag and privilege
     - 773
     - 96.6
     - 131 (with the contexts and fork registers)
     - +95.1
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
     - +9.6
   * - load usefulness table
     - 16 x 6, plus a 6-bit probe count
     - 102
     - 12.75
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
     - 28,622
     - 3,577.75
     - 3,190
     - +387.75

The tables and queues come to 3,577.75 bytes, 387.75 bytes (12%) over the budget of about 3.2 KB that includes the demand-line filter, the shadow filter and the late counters.
Without the early counters (16 bytes), the late-turn and early-turn counts of every entry (64 bytes) and the recent bits (8 bytes), the correlation table would be 8 bytes under its share, and with them it is 80 bytes over.
A turn count per entry keeps the lookups of one entry from taking the turns of another, and the recent bit keeps entries whose code has stopped from holding their ways at confidence 3.
The rest of the correlation table fits its share since a successor slot is stored in 33 bits, because the load shape and the operand share one field and a predicted operand keeps its source-predictor index in the immediate field.
The detector FIFO meets its share because a record keeps rs2 in the field of the immediate, since a register-register operation reads no immediate and no other record reads rs2.
One verdict FIFO of 17 entries carries both the confidence and the late verdict of a candidate, which sends them together when it leaves, and it cannot fill because one candidate arrives and one verdict entry leaves each cycle, so at most the 16 live entries and the candidate of the cycle can wait.
The start queue keeps no root index, which equals the entry index of every start it takes, and holds one context tag and privilege for all its entries.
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
     - beat register 608, tracker register 605, start register 202
     - 1,415
     - 176.9
   * - source predictor matches
     - consumer matches 8 x 8, allocation matches 8
     - 72
     - 9
   * - executor pipeline
     - entry reads 220, ALU stage registers 688, candidate lanes 664
     - 1,572
     - 196.5
   * - arbiter
     - accuracy, shadow and sample counters and classes of six requesters, pointer and pressure 205, control word copy 10, output register 166
     - 381
     - 47.6
   * - queue pipeline
     - probe register and outstanding probes 94, request register 85, tracker allocation 93, verdict FIFO pointers and output 26
     - 298
     - 37.25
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
     - 7,483
     - 935.4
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

``make synth`` synthesizes the whole design hierarchically with the OpenROAD flow for ASAP7 and counts the cells and flops of each unit.
Its last run, on this revision (the re-timed unit boundaries and the load usefulness table), gave 445,634 cells, 43,492 flops and 56,967 um2, with no negative setup slack at the slow corner before placement.
The smallest slack into a unit is 63.9 ps, from the commit ingest's context register into the spatial engine's working trigger, and the source predictor, which held the smallest slack two runs before (64.1 ps), now has 290.7 ps.
The run before the verdict FIFO change missed by 45.9 ps, from the DTLB response input into the storage of the verdict FIFO, whose fifth write lane carries the verdicts of demanded drops.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - flops
   * - correlation table
     - 83,760
     - 7,302
   * - commit ingest
     - 45,768
     - 4,622
   * - correlation detector
     - 45,145
     - 5,667
   * - prefetch queue
     - 43,396
     - 3,883
   * - data extractor
     - 42,698
     - 4,023
   * - chain executor
     - 36,564
     - 3,355
   * - source predictor
     - 34,502
     - 844
   * - stride and stream engine
     - 29,159
     - 4,014
   * - sample table
     - 26,393
     - 1,786
   * - spatial engine
     - 20,977
     - 3,767
   * - registers and counters
     - 17,919
     - 1,697
   * - issued-prefetch tracker
     - 11,099
     - 1,556
   * - arbiter
     - 8,249
     - 974
   * - top level
     - 5
     - 2
   * - total
     - 445,634
     - 43,492

The flow keeps a module as its own level only above a minimum size and dissolves the smaller ones into their parents.
The spatial engine's own logic is below that size, so the synthesis script names it in the flow's keep list, and its row holds the whole engine. The top level keeps only the reset synchronizer.
The flop count of 43,492 is above the storage recount because pipeline registers, line buffers, configuration and counters are included, and some pipeline registers are not counted in the unit sections.
The correlation table grew by about 12,000 cells over the run before, because every entry now selects its continuing successor ahead of the chain and fill reads and the reads carry it.
The commit ingest keeps 27,570 of its cells in the committed register file, which takes a write from each of eight lanes into each of 31 registers.

Unit boundaries
===============

Each unit is laid out alone with input and output delays taken from the whole-design timing (``syn/unit_boundary.tsv``, written by ``make boundary``), and each side of a boundary takes 5% of the period on top of the synthesis figure for the wires.
Six units were short under that rule at the run before, and their boundaries were re-timed without moving a cycle.

.. list-table::
   :header-rows: 1

   * - boundary
     - change
     - slack before
     - slack after
   * - correlation table chain result into the chain executor (``table_executor_result_s3``)
     - the continuing slot and its successor are chosen in the table ahead of the read, and the lookup request flag is loaded with the path registers
     - -114 ps
     - +16 ps
   * - commit ingest lanes into the source predictor (``ingest_all_lane_s2``)
     - consumer keys compared a cycle ahead from the s1 lanes
     - -78 ps
     - +442 ps
   * - detector edge into the correlation table (``detector_table_edge_s4``)
     - allocation key compared and victim picked a cycle ahead in the source predictor
     - -34 ps
     - +102 ps
   * - correlation table fill results into the data extractor (``table_extractor_result_s1``)
     - the search applies the valid after the way fold, and port 1 finds the demand port's entry from its own read
     - -30 ps
     - +314 ps
   * - executor read index into the source predictor (``executor_sp_index_s3``)
     - slot choice carried with the start, and a third copy of the idle state selects the read
     - -30 ps
     - +133 ps
   * - executor lookup request into the correlation table (``executor_table_lookup_s3``)
     - lookup request flag loaded with the path registers
     - -28 ps
     - +120 ps
   * - extractor start into the chain executor (``extractor_executor_start_s2``)
     - slot choice carried with the start
     - -14 ps
     - +117 ps

The slack after is from the synthesis of the re-timing, in which every other bus of the thirteen units met as well.
The synthesis of the final revision, whose RTL differs from it only in the stride engine's probe, keeps these seven and finds two other buses short by tens of picoseconds, the arbiter's ready into the spatial engine (-36 ps, +17 ps before) and the commit ingest's control into the arbiter (-30 ps, +24 ps before), on paths that the change did not touch.
Both lie on one path.
It starts at the context tag of the control broadcast, whose flops drive every unit, so the tag reaches the arbiter's stale compare after about 480 ps, and it runs through the grant and the ready into the spatial engine's working trigger.
The arbiter now registers its own copy of the control word from the word that the ingest will broadcast in the next cycle, so the compare starts at a local flop, and the copy loads at the same edge as the broadcast, so no cycle moves.

.. list-table::
   :header-rows: 1

   * - boundary
     - change
     - slack before
     - slack after, estimated
   * - commit ingest control into the arbiter (``ingest_all_control_s2``, now ``ingest_arbiter_control_s1``)
     - the arbiter registers its own copy of the next cycle's control word
     - -30 ps
     - about +600 ps
   * - arbiter ready into the spatial engine (``arbiter_spatial_ready_s8``)
     - the stale compare reads the arbiter's copy
     - -36 ps
     - about +150 ps

The whole design has not been synthesized with this change, so these figures are estimates.
The control word's figure is the arrival of the next cycle's word at the broadcast flops in the whole-design netlist (1,151 ps) against the setup of the copy.
The ready's figure comes from a synthesis of the arbiter alone with the delays of the boundary table, which gives the ready +273 ps against +90 ps for the arbiter before the change, less about 120 ps by which the arbiter's logic on this path was slower in the whole design than in the arbiter alone.
The broadcast keeps its other consumers, and the closest of them is the prefetch queue at +72 ps.
The tracker's check hit into the prefetch queue moved from +6 ps to -36 ps and +46 ps between runs in which neither unit changed, so these margins move with the synthesis by tens of picoseconds.
The chain result into the executor (+16 ps) is the only other unit bus within 20 ps of the margin in the final table.
A bus takes the latest arrival of any of its bits and the earliest required time of any of its bits, and on this bus they are different bits.
The immediates arrive last (1,367 ps), because the table decodes the successor after its read, while the slot valids and the hit arrive about 100 ps earlier but are needed first (from 1,477 ps), for the intake's miss and budget ends and the context's next state.
Taken bit by bit, every path across it keeps at least +123 ps.
The table also lists the modules inside the units, and a module with several instances takes the latest arrival and the earliest required time over all of them.
The correlation table's lookup module (-12 ps, six instances) and the prefetch queue's window check (-263 ps, two instances) are short for that reason alone, since every instance of the lookup keeps at least +120 ps and every instance of the window check at least +69 ps, and neither module is laid out alone.
The layouts of the prefetch queue and the tracker found the check path between them 103 ps and 198 ps short after placement.
The queue sent the translated line to the tracker (``queue_tracker_check_pline_s11``) and took back its hit (``tracker_queue_check_hit_s11``) in the DTLB response cycle, so one path ran from the DTLB response through both units into the request register, the verdict order and the free list.
The tracker now presents the valid bit and line of every entry from its flops (``tracker_queue_valid_s11`` and ``tracker_queue_pline_s11``, 816 bits), and the queue compares them with the translated line beside its own ready entries and the allocation in flight.
Both new buses start at flops, and the queue's compare has about the depth of the compare with its own entries that it already made. The behaviour at the ports is unchanged.
The boundary table has no rows for the new buses until it is written again from a whole-design synthesis.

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
