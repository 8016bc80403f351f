Chios-PF interface specification
================================

Chios-PF is an L1 data prefetch subsystem placed beside the L1 data cache of an RV64 core.
It watches the commit stream, the L1 demand accesses, the L1 fills and the cache feedback, and it issues prefetch requests for physical lines, each translated by a DTLB probe.
This document defines everything that can be seen at the ports and registers of ``cpf_top``.
A testbench written from it alone must be able to predict every request and every counted drop.

Types and constants are defined in the package ``cpf_pkg`` (``rtl/cpf_pkg.sv``).
Every port carries a packed struct of that package or a plain vector.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - supported values
     - meaning
   * - ``COMMIT_WIDTH``
     - 8
     - 4, 8
     - commit lanes a cycle
   * - ``CT_ENTRIES``
     - 64
     - 8, 32, 64, 128
     - correlation table entries (4-way set associative)
   * - ``NODE_ENTRIES``
     - 16
     - 8, 16, 32
     - dependency tree nodes

Clock and reset
---------------

The block has one clock, ``clk``, the L1 data cache clock (533 MHz in the reference flow), and one active-low asynchronous reset, ``rst_n``.
The reset is asserted asynchronously and released through a two-flop synchronizer, so the logic leaves reset on the second rising edge of ``clk`` after ``rst_n`` rises.
While the synchronized reset is asserted every input is ignored and every output is idle: ``cpf_dtlb_req_valid_s10``, ``cpf_l1_req_valid_s12`` and ``cpf_l1_req_cancel_s12`` are low, ``cpf_apb_pready_s0`` and ``cpf_apb_pslverr_s0`` are low and ``cpf_apb_prdata_s0`` is zero.
An APB access whose setup phase was sampled while the logic was in reset is taken at the first sampled edge and completes one cycle later, with one wait state.
A commit record, demand access, fill beat, feedback event or DTLB response presented during reset, or in the cycle in which ``rst_n`` rises, is not seen.
Inputs are sampled from the first rising edge after the synchronized reset is released, which is the third rising edge after ``rst_n`` rises.
There is one clock domain, so a reset of one domain alone is the whole-block reset described here.

After reset every table is empty, every counter is zero and every register holds its reset value.
The current ASID is 0 (context tag 0) and the current privilege is M (3) until the first commit record says otherwise.

Ports
-----

Port names follow ``source_destination_meaning_stage``.
The stage suffix is the cycle of the fill-to-request path at which the port sits (``s0`` for inputs that are registered on arrival, ``s10`` to ``s12`` for the DTLB and request ports).

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - ``clk``
     - in
     - logic
     - clock
   * - ``rst_n``
     - in
     - logic
     - asynchronous reset, active low
   * - ``core_cpf_commit_valid_s0``
     - in
     - ``[COMMIT_WIDTH-1:0]``
     - lane valid; valid lanes are packed from lane 0
   * - ``core_cpf_commit_s0``
     - in
     - ``cpf_commit_t [COMMIT_WIDTH-1:0]``
     - commit records in program order, lane 0 oldest
   * - ``l1_cpf_demand_valid_s0``
     - in
     - ``[1:0]``
     - demand access valid, per lane
   * - ``l1_cpf_demand_s0``
     - in
     - ``cpf_demand_t [1:0]``
     - demand accesses
   * - ``l1_cpf_fill_valid_s0``
     - in
     - logic
     - fill snoop beat valid
   * - ``l1_cpf_fill_s0``
     - in
     - ``cpf_fill_t``
     - fill snoop beat
   * - ``cpf_dtlb_req_valid_s10``
     - out
     - logic
     - DTLB probe valid
   * - ``dtlb_cpf_req_ready_s10``
     - in
     - logic
     - DTLB probe ready
   * - ``cpf_dtlb_req_s10``
     - out
     - ``cpf_tlb_req_t``
     - virtual page, ASID, privilege
   * - ``dtlb_cpf_rsp_valid_s11``
     - in
     - logic
     - DTLB response valid, in probe order
   * - ``dtlb_cpf_rsp_s11``
     - in
     - ``cpf_tlb_rsp_t``
     - status (hit, miss, fault) and physical page
   * - ``cpf_l1_req_valid_s12``
     - out
     - logic
     - prefetch request valid
   * - ``l1_cpf_req_ready_s12``
     - in
     - logic
     - prefetch request ready
   * - ``cpf_l1_req_s12``
     - out
     - ``cpf_request_t``
     - physical line, target level, engine, ASID
   * - ``cpf_l1_req_cancel_s12``
     - out
     - logic
     - the presented request has been withdrawn by the block
   * - ``l1_cpf_feedback_valid_s0``
     - in
     - logic
     - L1 feedback event valid
   * - ``l1_cpf_feedback_s0``
     - in
     - ``cpf_feedback_t``
     - L1 used or unused-eviction event
   * - ``l2_cpf_feedback_valid_s0``
     - in
     - logic
     - L2 feedback event valid
   * - ``l2_cpf_feedback_s0``
     - in
     - ``cpf_feedback_t``
     - L2 used or unused-eviction event
   * - ``mem_cpf_pressure_s0``
     - in
     - ``[1:0]``
     - DRAM pressure level, 0 (none) to 3 (saturated)
   * - ``apb_cpf_psel_s0`` ... ``apb_cpf_pwdata_s0``
     - in
     - APB3
     - PSEL, PENABLE, PWRITE, PADDR (12 bits), PWDATA (32 bits)
   * - ``cpf_apb_prdata_s0``, ``cpf_apb_pready_s0``, ``cpf_apb_pslverr_s0``
     - out
     - APB3
     - PRDATA, PREADY, PSLVERR

Commit port
~~~~~~~~~~~

The commit port has no ready signal.
Every valid lane of every cycle is accepted, and a record the block cannot keep is dropped and counted.

.. list-table:: ``cpf_commit_t``
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``kind``
     - 2
     - ``REC_INSN`` (0), ``REC_TRAP`` (1), ``REC_FLUSH`` (2), ``REC_CONTEXT_SWITCH`` (3)
   * - ``pc``
     - 64
     - virtual PC of the instruction
   * - ``insn``
     - 32
     - instruction word, compressed instructions expanded
   * - ``rd``, ``rs1``, ``rs2``
     - 5 each
     - register indices as encoded
   * - ``value``
     - 64
     - value written to ``rd`` (loads: as written to the register)
   * - ``addr``
     - 64
     - effective address of a load or store, otherwise don't care
   * - ``priv``
     - 2
     - privilege under which the record committed (U 0, S 1, M 3)
   * - ``asid``
     - 16
     - ASID under which the record committed; for a context switch the new ASID

Lanes are in program order and an event record in lane k takes effect after the lanes below it.
The instruction word decides the class of an instruction and its immediate, and ``rd``, ``rs1`` and ``rs2`` give the register indices.
A write to ``x0`` is no write.
A trap and a flush record carry the privilege and ASID in force after them.
The ASID changes only at a context-switch record, and the ``asid`` field of every other record is not used.
A change of ``priv`` between consecutive records is a privilege change even without an event record.

A flush, context switch or privilege change sampled at rising edge t takes effect at the request port from edge t+4.
A request accepted at an earlier edge was issued under the old context, and from edge t+4 the presented request of the old context carries cancel.

The block classifies instructions as follows.

.. list-table::
   :header-rows: 1

   * - class
     - instructions
   * - integer load
     - ``lb``, ``lh``, ``lw``, ``ld``, ``lbu``, ``lhu``, ``lwu``
   * - floating-point load
     - ``flw``, ``fld``
   * - supported operation
     - ``add``, ``sub``, ``sll``, ``srl``, ``sra``, ``and``, ``or``, ``xor``; ``addi``, ``slli``, ``srli``, ``srai``, ``andi``, ``ori``, ``xori``; ``addw``, ``subw``, ``sllw``, ``srlw``, ``sraw``, ``addiw``, ``slliw``, ``srliw``, ``sraiw``
   * - other integer writer
     - every other instruction that writes an integer register other than ``x0``
   * - no integer destination
     - every other instruction

Shifts use a 6-bit amount, W-form shifts a 5-bit amount.
A W-form result is the low 32 bits of the operation sign-extended to 64 bits.

Demand port
~~~~~~~~~~~

.. list-table:: ``cpf_demand_t``
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``cpc``
     - 10
     - compressed PC of the access
   * - ``addr``
     - 64
     - virtual address
   * - ``outcome``
     - 2
     - ``DEMAND_HIT`` (0), ``DEMAND_MISS`` (1), ``DEMAND_PREFETCH_HIT`` (2, hit on a line brought by a prefetch and not yet used)

Both lanes are accepted every cycle.
The demand port trains the sample table and the stride, stream and spatial engines.

Fill snoop
~~~~~~~~~~

The L1 presents one beat per MSHR target as it wakes the target, and one beat for a prefetch fill with no target.
A prefetch fill with merged demand targets gives one demand beat per target, each with ``prefetched`` set and the engine of the prefetch.
One beat is accepted every cycle.

.. list-table:: ``cpf_fill_t``
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``data``
     - 512
     - the line, byte 0 in bits 7:0
   * - ``pline``
     - 50
     - physical line address (PA[55:6])
   * - ``demand``
     - 1
     - the beat belongs to a demand target (1) or to a prefetch with no target (0)
   * - ``prefetched``
     - 1
     - the line was fetched by a request of this block
   * - ``engine``
     - 2
     - engine of that request, when ``prefetched``
   * - ``poison``
     - 1
     - the data is poisoned
   * - ``source``
     - 2
     - ``FILL_FROM_L2`` (0), ``FILL_FROM_L2_PREFETCHED`` (1, an L2 line brought by a prefetch), ``FILL_FROM_MEMORY`` (2)
   * - ``offset``
     - 6
     - byte offset of the target's access (demand beats)
   * - ``cpc``
     - 10
     - compressed PC of the target (demand beats)
   * - ``asid``
     - 16
     - ASID of the target (demand beats)
   * - ``priv``
     - 2
     - privilege of the target (demand beats)

DTLB probe
~~~~~~~~~~

The block sends a probe with valid and ready and receives responses with valid only, in probe order, one or more cycles after the probe is accepted.
At most two probes are outstanding.
The DTLB must return exactly one response for each accepted probe.
A miss or a fault never starts a walk.

.. list-table::
   :header-rows: 1

   * - struct
     - field
     - width
     - meaning
   * - ``cpf_tlb_req_t``
     - ``vpn``
     - 36
     - Sv48 virtual page number (VA[47:12])
   * -
     - ``asid``
     - 16
     - current ASID
   * -
     - ``priv``
     - 2
     - current privilege
   * - ``cpf_tlb_rsp_t``
     - ``status``
     - 2
     - ``TLB_HIT`` (0), ``TLB_MISS`` (1), ``TLB_FAULT`` (2)
   * -
     - ``ppn``
     - 44
     - physical page number (PA[55:12]), meaningful on a hit

Prefetch request
~~~~~~~~~~~~~~~~

.. list-table:: ``cpf_request_t``
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``pline``
     - 50
     - physical line address
   * - ``level``
     - 1
     - ``LEVEL_L1`` (0) or ``LEVEL_L2`` (1), the cache the line is brought into
   * - ``engine``
     - 2
     - ``ENGINE_CORR`` (0), ``ENGINE_STRIDE`` (1), ``ENGINE_STREAM`` (2), ``ENGINE_SPATIAL`` (3)
   * - ``asid``
     - 16
     - current ASID

A request is presented with ``cpf_l1_req_valid_s12`` and held, with the same payload, until ``l1_cpf_req_ready_s12`` is high at a rising edge.
Valid is never withdrawn.
When a flush, a context switch or a privilege change kills the presented request while it waits, ``cpf_l1_req_cancel_s12`` rises and stays high with valid until the handshake completes.
The receiver accepts a cancelled request and discards it.
Cancel is never high without valid, and it never rises in the cycle valid rises.
A transfer with cancel low is an issued prefetch.

Feedback
~~~~~~~~

.. list-table:: ``cpf_feedback_t``
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``kind``
     - 1
     - ``FEEDBACK_USED`` (0, a demand access hit a prefetched line for the first time) or ``FEEDBACK_UNUSED_EVICT`` (1, a prefetched line was evicted unused)
   * - ``engine``
     - 2
     - engine of the prefetch that brought the line

One L1 and one L2 event are accepted every cycle, and the DRAM pressure level is sampled every cycle.

Hash functions
--------------

The compressed PC (cPC) is a 10-bit XOR fold of PC[47:1], and the PC tag is a 6-bit XOR fold of the same bits.
The core and the L1 compute the cPC with the same function for the demand port and the MSHR targets.

.. code-block:: text

   cpc[9:0]   = pc[10:1] ^ pc[20:11] ^ pc[30:21] ^ pc[40:31] ^ {3'b000, pc[47:41]}
   pctag[5:0] = pc[6:1] ^ pc[12:7] ^ pc[18:13] ^ pc[24:19] ^ pc[30:25]
              ^ pc[36:31] ^ pc[42:37] ^ {1'b0, pc[47:43]}

The recent-line filter keeps a 16-bit hash of the virtual line VL = VA[47:6] and the context tag.

.. code-block:: text

   hash[15:0] = VL[15:0] ^ VL[31:16] ^ {VL[41:32], 6'b000000} ^ {13'd0, ctx[2:0]}

An address is canonical in Sv48 when bits 63 to 47 are all equal.

Registers
---------

The APB3 slave has 12 address bits and 32-bit data.
Accesses complete with zero wait states except the held writes described below.
An access to an unmapped offset, or a write to a read-only register, completes with PSLVERR high; a read then returns zero and a write changes nothing.
Unused bits read as zero and ignore writes.
A written value is used for decisions from the cycle after the access completes.
The C header ``sw/include/cpf_regs.h`` gives the same offsets, fields and reset values.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields (reset value)
   * - 0x000
     - ``ID``
     - RO
     - 0x43504601
   * - 0x004
     - ``CTRL``
     - RW, held
     - [0] enable (1), [4:1] engine enable, bit 1 + engine ID (0xF), [8] page_cross_allow (0)
   * - 0x008
     - ``THETA``
     - RW
     - [5:0] theta_miss_l1 (4), [13:8] theta_miss_l2 (4), [23:16] theta_cov (128)
   * - 0x00C
     - ``EPOCH``
     - RW
     - [15:0] epoch_length in demand accesses (2048), [19:16] use_count (4)
   * - 0x010
     - ``EXTRACT``
     - RW
     - [3:0] offset_div (10)
   * - 0x014
     - ``CONF``
     - RW
     - [1:0] conf_init (2), [7:4] probation_period (15)
   * - 0x018
     - ``TRACKER``
     - RW
     - [11:0] tracker_age in cycles (1024)
   * - 0x01C
     - ``ARBITER``
     - RW
     - [1:0] correlation priority (3), [3:2] stride (1), [5:4] stream (1), [7:6] spatial (1), [15:8] accuracy_high (154), [23:16] accuracy_low (64)
   * - 0x020
     - ``BASELINE``
     - RW
     - [2:0] stride_degree (2), [7:4] stride_distance (4), [10:8] stream_degree (2), [15:12] stream_distance (4)
   * - 0x024
     - ``COUNTER_CLEAR``
     - WO
     - writing 1 to [0] clears every event counter; reads return 0
   * - 0x040 + 16w
     - ``WIN<w>_BASE_LO``
     - RW, held
     - base physical page [31:0] (0)
   * - 0x044 + 16w
     - ``WIN<w>_BASE_HI``
     - RW, held
     - [11:0] base physical page [43:32] (0)
   * - 0x048 + 16w
     - ``WIN<w>_LIMIT_LO``
     - RW, held
     - limit physical page [31:0] (window 0: 0xFFFFFFFF, others 0)
   * - 0x04C + 16w
     - ``WIN<w>_LIMIT_HI``
     - RW, held
     - [11:0] limit physical page [43:32] (window 0: 0xFFF, others 0), [31] enable (window 0: 1, others 0)
   * - 0x100 + 4e
     - ``EVENT<e>``
     - RO
     - 32-bit counter of event code e, wrapping

There are four windows (w = 0 to 3).
A physical page is cacheable when an enabled window holds it, base and limit included.
theta_cov is a fraction of 256 (128 is 0.5).
offset_div 10 makes the offset threshold 0.1, because a word qualifies when its count times offset_div exceeds the total.
accuracy_high and accuracy_low are fractions of 256.

A write to ``CTRL`` or to a window register is held (PREADY low) while a request checked under the old setting is presented at the request port.
While such a write waits, the block presents no new request, so the write completes no later than the cycle after the presented request is accepted.
Every queued request that passed a window or enable check under the old setting is checked again against the new one before it can be presented.
No request leaves after the write completes that the new setting would refuse.

Event codes
-----------

Every record, candidate and request that is dropped increments exactly one counter, named by its reason code.
The counters also count a few events that are not drops.

.. list-table::
   :header-rows: 1

   * - code
     - name
     - counted when
   * - 0
     - ``EV_COMMIT_DROP``
     - a commit record of an open tree finds the detector FIFO full
   * - 1
     - ``EV_TREE_ABORT``
     - a tree is aborted by a trap, flush, context switch or privilege change
   * - 2
     - ``EV_TRIGGER_BUSY``
     - a tree trigger arrives while a tree is open or recording
   * - 3
     - ``EV_POISON``
     - a poisoned beat would have started or continued a chain
   * - 4
     - ``EV_START_FULL``
     - a chain start finds no room in the extractor or the start queue
   * - 5
     - ``EV_SOURCE_UNCONFIDENT``
     - a path needs a source prediction that is not confident
   * - 6
     - ``EV_TABLE_MISS``
     - a path reaches a successor that has no table entry
   * - 7
     - ``EV_BUDGET``
     - a path runs out of its operation budget
   * - 8
     - ``EV_THROTTLED``
     - the arbiter drops a candidate under DRAM pressure
   * - 9
     - ``EV_NONCANONICAL``
     - a candidate address is not canonical
   * - 10
     - ``EV_CONTEXT``
     - a beat, candidate or entry is of another ASID or privilege than the current
   * - 11
     - ``EV_PAGE_CROSS``
     - a baseline candidate leaves its trigger's 4 KB page and page crossing is off
   * - 12
     - ``EV_DUP_QUEUE``
     - a candidate duplicates a queue entry (virtual or physical line) or a live tracker entry
   * - 13
     - ``EV_DUP_FILTER``
     - a candidate hits the recent-line filter
   * - 14
     - ``EV_QUEUE_FULL``
     - a candidate finds the queue full
   * - 15
     - ``EV_TLB_MISS``
     - the DTLB probe missed
   * - 16
     - ``EV_TLB_FAULT``
     - the DTLB probe faulted
   * - 17
     - ``EV_WINDOW``
     - the physical page is outside every enabled window
   * - 18
     - ``EV_TRACKER_FULL``
     - a tracker allocation found every entry live
   * - 19
     - ``EV_HOP_DEMOTED``
     - a hop request was demoted to L2 and lost its continuation
   * - 20
     - ``EV_PROBATION``
     - a probation request passed every check and was dropped
   * - 21
     - ``EV_FLUSHED``
     - work was discarded by a flush, a context switch or a privilege change
   * - 22
     - ``EV_FIRST_PAGE``
     - a correlation address lies in the first 4 KB page
   * - 23
     - ``EV_ALIAS``
     - a fill matched an aliased producer entry or two producer entries
   * - 24
     - ``EV_ZERO_CONFIDENCE``
     - a trigger of a zero-confidence entry outside its probation turn
   * - 25
     - ``EV_DISABLED``
     - a candidate of a disabled engine, or of a block being disabled
   * - 26
     - ``EV_ENGINE_FULL``
     - a baseline engine's candidate buffer was full
   * - 27
     - ``EV_ISSUED``
     - a request was issued (not a drop)
   * - 28
     - ``EV_CHAIN_START``
     - a chain started (not a drop)
   * - 29
     - ``EV_TREE_RECORDED``
     - a tree closed and its paths were recorded (not a drop)
   * - 30
     - ``EV_EDGE_WRITTEN``
     - an edge was written to the correlation table (not a drop)
   * - 31
     - ``EV_HOP_ISSUED``
     - a request carrying a hop continuation was issued (not a drop)

Behaviour
---------

Training
~~~~~~~~

The sample table counts, per cPC, L1 demand misses and L1 prefetch hits from the demand port, and L2 demand misses (demand beats from memory) and L2 prefetch hits (demand beats from an L2 prefetched line) from the fill snoop.
An epoch ends after ``epoch_length`` valid demand accesses.
At its end the classifier selects up to four targets per level, the cPCs with the most demand misses at or above theta_miss of that level, and the friendly producers, whose prefetch hits are at least theta_cov/256 of hits plus misses.
Every target is also a producer candidate.
The candidates go into an 8-entry candidate table with a use count of ``use_count``, and every sample counter is then halved.

The candidate table never sees a full PC.
A candidate learns its PC tag from the first committed load with its cPC, and a later committed load with that cPC and another tag marks it aliased for the rest of the epoch.
An aliased candidate starts no tree and marks no target, and every correlation table entry with its cPC is marked aliased.

Detection
~~~~~~~~~

A committed integer load whose cPC and tag match a producer candidate with a nonzero use count opens a dependency tree when none is open, and the use count is decremented.
The following committed instructions in program order are examined until 128 instructions have passed or ``NODE_ENTRIES`` nodes are in the tree.
An instruction becomes a child when one of its sources is the destination of a node, and it is a load (integer or floating point, address rs1 plus offset) or a supported operation.
When the other source is a register written by no node, the child uses that register's value through the source predictor.
When both sources come from different nodes, or the operation is not supported, the instruction is not added.
Every instruction that writes a register and is not added breaks that register's link to the tree.
A load child whose cPC is a target candidate is a target.
When the tree closes, every edge on a path from the root to a target is written into the correlation table.
A trap, flush, context switch or privilege change before the close discards the tree.
A tree closes early, and is recorded, when its records overflow the 64-record detector FIFO.

Correlation table
~~~~~~~~~~~~~~~~~

An entry is keyed by the producer's cPC, PC tag, context tag and privilege, and holds the producer's attributes, a 2-bit confidence and two successor slots with 2-bit counters.
An edge that matches a slot increments its counter.
A new successor takes a free slot, or else decrements both counters and takes the slot that reaches zero.
A new entry starts at confidence ``conf_init``.

Triggering
~~~~~~~~~~

A demand beat whose cPC, ASID and privilege match exactly one load producer entry, not aliased, starts a chain from the loaded word at the beat's offset, extended by the producer's width and sign.
A beat whose line matches the issued-prefetch tracker continues the chain recorded there instead, and the tracker entry is consumed.
A poisoned beat starts and continues nothing.
A producer entry at confidence zero starts nothing, except that one trigger in ``probation_period + 1`` runs a probation chain, whose result is checked through every step, the DTLB probe included, but never issued.
A probation result that passes every check restores the entry's confidence to one.

Execution
~~~~~~~~~

A chain follows the successor with the higher counter, computing its result with the same 64-bit semantics as the RV64 instruction.
The second operand is the immediate, the chain value itself or the source predictor's value, which is used only while its confidence is set.
Every operation, including the address add of a load successor, costs one unit of a 13-unit budget per trigger.
A second live slot becomes a new chain with part of the remaining budget, so the operations of one trigger never exceed 13.
A load successor's address becomes a correlation candidate.
When that load is itself a producer and budget remains, the candidate carries a hop continuation, and the chain continues when the prefetched line arrives.
A path ends at a table miss, at zero budget, at an unconfident source, at a flush and at a context or privilege change.

Arbitration
~~~~~~~~~~~

The arbiter grants one candidate a cycle among the four chain contexts and the stride, stream and spatial engines, by programmable priority with round-robin among equals.
Per engine, issued and used prefetches are counted over windows of 256 issued prefetches, and the engine's accuracy class is set at each window end.
It is HIGH when used x 256 is at least accuracy_high x issued, LOW when used x 256 is below accuracy_low x issued, and MID otherwise, and HIGH after reset.

.. list-table:: Action by DRAM pressure and accuracy class
   :header-rows: 1

   * - pressure
     - HIGH
     - MID
     - LOW
   * - 0
     - issue
     - issue
     - issue
   * - 1
     - issue
     - issue
     - demote to L2
   * - 2
     - issue
     - demote to L2
     - drop (``EV_THROTTLED``)
   * - 3
     - demote to L2
     - drop
     - drop

A demoted hop loses its continuation (``EV_HOP_DEMOTED``) and still issues to L2.

Queue, translation and issue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each granted candidate is checked on insertion into the 16-entry queue, in this order, and the first failing check names its drop:

#. engine or block disabled (``EV_DISABLED``);
#. of another context or privilege than the current (``EV_CONTEXT``);
#. not canonical (``EV_NONCANONICAL``);
#. in the first 4 KB page (``EV_FIRST_PAGE``);
#. a baseline candidate outside its trigger's page while page crossing is off (``EV_PAGE_CROSS``);
#. the same virtual line and context as a queue entry (``EV_DUP_QUEUE``);
#. a hit in the recent-line filter (``EV_DUP_FILTER``);
#. queue full (``EV_QUEUE_FULL``).

The oldest untranslated entry probes the DTLB.
A miss (``EV_TLB_MISS``) or fault (``EV_TLB_FAULT``) drops it, as does a physical page outside every enabled window (``EV_WINDOW``).
A physical line equal to another translated entry's or a live tracker entry's is dropped as a duplicate (``EV_DUP_QUEUE``).
A probation entry that passes these checks is dropped (``EV_PROBATION``).
A survivor is presented at the request port in queue order, enters the recent-line filter when it is issued, and allocates a tracker entry when it is an L1 request with a hop continuation.
A hop candidate that duplicates a queue entry passes its continuation to that entry.

Confidence of the chain's root entry is decremented by a non-canonical, outside-window or DTLB-fault drop and incremented by an issue.
A DTLB miss and an address in the first page change nothing.

A flush discards every start, chain, queued candidate and hop continuation and aborts the tree.
A context switch or privilege change discards the work of the old context or privilege.
The tables survive every event.

Correctness rules
~~~~~~~~~~~~~~~~~

These hold at the ports in every case:

* no request is issued for an address that is not canonical, outside the enabled windows, derived from a poisoned beat, of another ASID or privilege than the current, or whose probe missed or faulted;
* every chain ends within 13 operations, and the commit port is never back-pressured;
* the queue never holds one physical line twice, and no line is presented twice while it is in flight.

Fill-to-request latency
-----------------------

Latency is measured from the rising edge at which a fill beat is sampled on ``l1_cpf_fill_valid_s0`` to the first rising edge at which ``cpf_l1_req_valid_s12`` is high with the resulting request, with an empty queue, idle chain contexts, a ready DTLB that hits in one cycle, and ``l1_cpf_req_ready_s12`` high.
For a three-operation chain (two operations and the address add of the target load) the figure is at most 12 cycles, for a demand beat, a baseline-prefetch fill and a hop.

Same-cycle collisions
---------------------

.. list-table::
   :header-rows: 1

   * - what meets
     - outcome
   * - two commit lanes write one register
     - the higher lane wins
   * - an event record and instructions in one cycle
     - lanes below the event act before it, lanes above it after it
   * - two demand lanes and a fill on one sample entry
     - all are counted
   * - a fill lookup and a detector write on one table entry
     - the lookup sees the old contents
   * - a fill beat matching the tracker and a producer entry
     - the tracker hit continues its chain and the demand trigger is not taken
   * - two candidates of one line in one cycle
     - the lower lane is kept
   * - a window or enable write and a presented request
     - the write waits until the request is accepted or cancelled
   * - a counter clear and an increment
     - the clear wins
   * - a commit flush and a request being accepted
     - the request is issued if the handshake completes in that cycle, otherwise cancelled
