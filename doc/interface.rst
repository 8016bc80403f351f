Chios-PF interface specification
================================

Chios-PF is an L1 data prefetch subsystem placed beside the L1 data cache of an RV64 core.
It watches the commit stream, the L1 demand accesses, the L1 fills and the cache feedback, and it issues prefetch requests for physical lines, each translated by a DTLB probe.
This document defines everything that can be seen at the ports and registers of ``cpf_top``.
A testbench written from it alone must be able to predict every request and every counted drop.

Types and constants are defined in the package ``cpf_pkg`` (``rtl/cpf_pkg.sv``).
Every port carries a plain vector, a packed struct of that package, or a packed array of such structs with element 0 in the low bits.
Each struct table lists the fields from the most significant down, in the order of the package.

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

The block has one clock, ``clk``, the L1 data cache clock (533 MHz in the reference flow), and one active-low reset, ``rst_n``.
The internal logic is reset asynchronously when ``rst_n`` falls, and it is released through a two-flop synchronizer, so the logic leaves reset on the second rising edge of ``clk`` after ``rst_n`` rises.

The block can be reset alone while the L1, the DTLB and the APB master keep running and sample its outputs at the rising edges of ``clk``.
Every output therefore changes only after a rising edge of ``clk``, during a reset as at any other time.
The outputs hold their values, payloads included, from the fall of ``rst_n`` until the first rising edge of ``clk`` after it, called edge r here.
From edge r until the logic leaves reset every output is idle: ``cpf_dtlb_req_valid_s10``, ``cpf_l1_req_valid_s12`` and ``cpf_l1_req_cancel_s12`` are low, ``cpf_apb_pready_s0`` and ``cpf_apb_pslverr_s0`` are low and ``cpf_apb_prdata_s0`` is zero.
A pulse of ``rst_n`` that ends before the next rising edge still resets the block, and that edge is edge r.
At power-up the outputs are idle from the first rising edge of ``clk`` at which ``rst_n`` is low.

The fall of ``rst_n`` is sampled like a data input, so it must meet the same setup and hold times at ``clk`` as the other inputs.
Its rise can come at any time, because the synchronizer absorbs it.
A fall inside the setup or hold window of edge t violates that timing.
Edge r is then either edge t or edge t+1, and the register that samples ``rst_n`` can go metastable and disturb the outputs within cycle t, as any register does when its input misses its window.
A reset source that is not synchronous to ``clk`` must therefore register the fall of its reset on ``clk`` before it drives ``rst_n``.

A handshake at edge r is void for the block, which keeps no record of it.
For the L1, a request taken at edge r is an ordinary transfer, an issued prefetch when cancel is low, but the block allocates no tracker entry, sends no verdict and counts nothing for it.
Feedback for its line after the reset is taken like feedback for any line prefetched before the reset.
A probe taken at edge r gets no outstanding slot.
Like every probe accepted before the reset it must get no response after the reset, so the DTLB is reset with the block.
An APB access that completes at edge r returns the PSLVERR and PRDATA presented, but a write that completes there has no effect, and every register holds its reset value after the reset.
A probe or request that is presented and not taken at edge r is withdrawn after it, even though valid is otherwise never withdrawn, and the receiver must drop it.
An APB access that has not completed at edge r stays in progress and completes after the release as described below.

An APB access whose setup phase was sampled while the logic was in reset is taken at the first sampled edge and completes one cycle later, with one wait state.
A commit record, demand access, fill beat, feedback event or DTLB response presented after ``rst_n`` falls and before the release, or in the cycle in which ``rst_n`` rises, is not seen.
Inputs are sampled from the first rising edge after the synchronized reset is released, which is the third rising edge after ``rst_n`` rises.
A reset in mid-traffic ends every transfer in flight.
There is one clock domain, so a reset of one domain alone is the whole-block reset described here.

After reset every table is empty, every counter and round-robin pointer is zero and every register holds its reset value.
The current ASID is 0 (context tag 0) and the current privilege is M (3) until the first commit record says otherwise.

Cycle numbering
~~~~~~~~~~~~~~~

Timing rules in this document count rising edges of ``clk``.
Edge t is the edge that samples the input in question, and cycle t is the cycle that follows edge t.
A signal "visible in cycle n" is driven after edge n and first sampled by the receiver at edge n+1.

Ports
-----

Port names follow ``source_destination_meaning_stage``.
The stage suffix is the cycle of the fill-to-request path at which the port sits (``s0`` for inputs that are registered on arrival, ``s10`` to ``s12`` for the DTLB and request ports).

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - bits (type)
     - description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - reset, active low, whose fall is timed like a data input (see Clock and reset)
   * - ``core_cpf_commit_valid_s0``
     - in
     - ``COMMIT_WIDTH``
     - lane valid, with the valid lanes packed from lane 0
   * - ``core_cpf_commit_s0``
     - in
     - ``COMMIT_WIDTH`` x 259 (``cpf_commit_t``)
     - commit records in program order, lane 0 oldest and in the low bits
   * - ``l1_cpf_demand_valid_s0``
     - in
     - 2
     - demand access valid, one bit per lane
   * - ``l1_cpf_demand_s0``
     - in
     - 2 x 76 (``cpf_demand_t``)
     - demand accesses, lane 0 in the low bits
   * - ``l1_cpf_fill_valid_s0``
     - in
     - 1
     - fill snoop beat valid
   * - ``l1_cpf_fill_s0``
     - in
     - 604 (``cpf_fill_t``)
     - fill snoop beat
   * - ``cpf_dtlb_req_valid_s10``
     - out
     - 1
     - DTLB probe valid
   * - ``dtlb_cpf_req_ready_s10``
     - in
     - 1
     - DTLB probe ready
   * - ``cpf_dtlb_req_s10``
     - out
     - 54 (``cpf_tlb_req_t``)
     - virtual page, ASID and privilege of the probe
   * - ``dtlb_cpf_rsp_valid_s11``
     - in
     - 1
     - DTLB response valid, in probe order
   * - ``dtlb_cpf_rsp_s11``
     - in
     - 46 (``cpf_tlb_rsp_t``)
     - status (hit, miss, fault) and physical page
   * - ``cpf_l1_req_valid_s12``
     - out
     - 1
     - prefetch request valid
   * - ``l1_cpf_req_ready_s12``
     - in
     - 1
     - prefetch request ready
   * - ``cpf_l1_req_s12``
     - out
     - 77 (``cpf_request_t``)
     - physical line, target level, requester and ASID
   * - ``cpf_l1_req_cancel_s12``
     - out
     - 1
     - the presented request has been withdrawn by the block
   * - ``l1_cpf_feedback_valid_s0``
     - in
     - 1
     - L1 feedback event valid
   * - ``l1_cpf_feedback_s0``
     - in
     - 11 (``cpf_feedback_t``)
     - L1 used or unused-eviction event
   * - ``l2_cpf_feedback_valid_s0``
     - in
     - 1
     - L2 feedback event valid
   * - ``l2_cpf_feedback_s0``
     - in
     - 11 (``cpf_feedback_t``)
     - L2 used or unused-eviction event
   * - ``mem_cpf_pressure_s0``
     - in
     - 2
     - DRAM pressure level, 0 (none) to 3 (saturated)
   * - ``apb_cpf_psel_s0``
     - in
     - 1
     - APB3 PSEL
   * - ``apb_cpf_penable_s0``
     - in
     - 1
     - APB3 PENABLE, not used (see Registers)
   * - ``apb_cpf_pwrite_s0``
     - in
     - 1
     - APB3 PWRITE
   * - ``apb_cpf_paddr_s0``
     - in
     - 12
     - APB3 PADDR, byte offset of the register
   * - ``apb_cpf_pwdata_s0``
     - in
     - 32
     - APB3 PWDATA
   * - ``cpf_apb_prdata_s0``
     - out
     - 32
     - APB3 PRDATA
   * - ``cpf_apb_pready_s0``
     - out
     - 1
     - APB3 PREADY
   * - ``cpf_apb_pslverr_s0``
     - out
     - 1
     - APB3 PSLVERR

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
     - privilege under which the record committed (U 0, S 1, M 3, and 2 is compared as a level of its own)
   * - ``asid``
     - 16
     - for a context switch the new ASID, otherwise not used

Lanes are in program order and an event record in lane k takes effect after the lanes below it.
The instruction word decides the class of an instruction, its immediate and which sources it reads, and ``rd``, ``rs1`` and ``rs2`` give the register indices.
A write to ``x0`` is no write, and ``x0`` is never a source that links to a tree.
A trap and a flush record carry the privilege in force after them.
A change of ``priv`` between consecutive valid records, including across cycles, is a privilege change even without an event record.

The ASID changes only at a context-switch record.
The block maps ASIDs to 3-bit context tags through an 8-entry ASID map, which holds ASID 0 in tag 0 after reset.
A context-switch record whose ASID is in the map takes that tag.
When records of one cycle miss the map, one tag is allocated for all of them: the lowest invalid tag, otherwise the least recently used tag that is neither the current one at the start of the cycle nor the hit of another record of that cycle, otherwise the least recently used tag other than the current one.
Every table entry, queued candidate and tracker entry of a reallocated tag is invalidated in the cycle of the allocation, so a new address space never inherits learned state.
The invalidate comes with every allocation, also of a tag that was never in use and holds nothing.
After a context switch the allocated tag (if any) and then the final tag become the most recently used.

A context-switch record whose ASID equals the current one leaves the context tag unchanged.
It aborts an open tree, as every event record does, and kills no other work.
A trap record aborts an open tree and kills nothing else unless it changes the privilege.

The block classifies instructions as follows.

.. list-table::
   :header-rows: 1

   * - class
     - instructions
   * - integer load
     - ``lb``, ``lh``, ``lw``, ``ld``, ``lbu``, ``lhu``, ``lwu``, including a load to ``x0``
   * - floating-point load
     - ``flh``, ``flw``, ``fld``
   * - supported operation
     - ``add``, ``sub``, ``sll``, ``srl``, ``sra``, ``and``, ``or``, ``xor``; ``addi``, ``slli``, ``srli``, ``srai``, ``andi``, ``ori``, ``xori``; ``addw``, ``subw``, ``sllw``, ``srlw``, ``sraw``, ``addiw``, ``slliw``, ``srliw``, ``sraiw``
   * - other integer writer
     - every other instruction that writes an integer register other than ``x0``, including shifts whose upper immediate bits are not the RV64 pattern (funct6 000000 or 010000, funct7 0000000 or 0100000 for the W forms)
   * - no integer destination
     - every other instruction, and every instruction other than a load whose only destination is ``x0``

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

The outcome value 3 is not defined.
The sample table and the shadow filter take it as a hit, and the stride, stream and spatial engines as a miss.

Both lanes are accepted every cycle, and lane 0 is older than lane 1.
Loads and stores may both be presented, and the block does not tell them apart.
An access that merges into an MSHR already in flight, whether a demand or a prefetch allocated it, has the outcome ``DEMAND_MISS``.
The demand port carries no ASID and trains the sample table and the stride, stream and spatial engines.

Fill snoop
~~~~~~~~~~

The L1 presents one beat per MSHR target as it wakes the target, and one beat for a prefetch fill with no target.
A prefetch fill with merged demand targets gives one demand beat per target, each with ``prefetched`` set and the requester ID of the prefetch.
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
     - the line was fetched by a request of this block (not read by the block)
   * - ``requester``
     - 3
     - requester ID of that request, when ``prefetched`` (not read by the block)
   * - ``poison``
     - 1
     - the data is poisoned
   * - ``source``
     - 2
     - ``FILL_FROM_L2`` (0), ``FILL_FROM_L2_PREFETCHED`` (1, an L2 line brought by a prefetch), ``FILL_FROM_MEMORY`` (2), and the value 3 is taken as ``FILL_FROM_L2``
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

The block sends probes with valid and ready and receives responses with valid only, in probe order.
Once raised, ``cpf_dtlb_req_valid_s10`` stays high and ``cpf_dtlb_req_s10`` stays unchanged until ready is high at a rising edge.
A probe whose queue entry is dropped while it waits stays presented, and its response is discarded.
At most four probes are outstanding, counting from the edge that accepts a probe to the edge that samples its response.
The DTLB must return exactly one response for each accepted probe, at a later edge than the one that accepted it.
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
     - current ASID when the probe is loaded
   * -
     - ``priv``
     - 2
     - privilege of the queue entry
   * - ``cpf_tlb_rsp_t``
     - ``status``
     - 2
     - ``TLB_HIT`` (0), ``TLB_MISS`` (1), ``TLB_FAULT`` (2), and the value 3 is taken as a fault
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
   * - ``requester``
     - 3
     - requester ID (see Requester IDs)
   * - ``load_id``
     - 7
     - load ID: for a stride request bits 3:0 of the cPC of its triggering access with bits 6:4 zero, for a correlation request (requester 0, 4 or 5) the index of its root entry (see Correlation table), and 0 for every other requester
   * - ``asid``
     - 16
     - current ASID when the request is loaded

A request is presented with ``cpf_l1_req_valid_s12`` and held, with the same payload, until ``l1_cpf_req_ready_s12`` is high at a rising edge.
Valid is never withdrawn.
When a flush, a context switch or a privilege change kills the presented request, or the core demands the line of a presented correlation request (see Demanded entries), ``cpf_l1_req_cancel_s12`` rises and stays high with valid until the handshake completes.
The receiver accepts a cancelled request and discards it.
Cancel is never high without valid.
It can be high from the first cycle of valid, when the event reaches the block in the cycle in which the request is loaded.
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
   * - ``requester``
     - 3
     - requester ID of the prefetch that brought the line
   * - ``load_id``
     - 7
     - load ID of that prefetch

One L1 and one L2 event are accepted every cycle, and the DRAM pressure level is sampled every cycle.
An event with requester 6 or 7 changes nothing.

Requester IDs
~~~~~~~~~~~~~

Every request carries a 3-bit requester ID, and the L1 and L2 keep it with the prefetched line and return it in fill beats and feedback events.
They keep the 7-bit load ID of the request in the same way and return it in feedback events.
The baseline engines use their engine ID, and the correlation engine has one ID per trigger kind of the chain that computed the address.

.. list-table::
   :header-rows: 1

   * - ID
     - name
     - requester
   * - 0
     - ``REQ_CORR_DEMAND``
     - correlation engine, chain started by a demand beat
   * - 1
     - ``REQ_STRIDE``
     - stride engine
   * - 2
     - ``REQ_STREAM``
     - stream engine
   * - 3
     - ``REQ_SPATIAL``
     - spatial engine
   * - 4
     - ``REQ_CORR_FRIENDLY``
     - correlation engine, chain started by the prefetch fill of a friendly producer
   * - 5
     - ``REQ_CORR_HOP``
     - correlation engine, chain continued by a hop

IDs 6 and 7 are not used.
The engine IDs are ``ENGINE_CORR`` (0), ``ENGINE_STRIDE`` (1), ``ENGINE_STREAM`` (2) and ``ENGINE_SPATIAL`` (3).
The engine of a requester ID is 0 when bit 2 is set and bits 1:0 otherwise.
Enables and priorities are kept per engine.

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
The first page is the page with VA[63:12] zero.

Registers
---------

The APB3 slave has 12 address bits and 32-bit data.
It decodes an access at the edge that samples PSEL in the setup phase and answers in the access phase that follows, so PENABLE is not read and the master must keep to the APB3 sequence.
Accesses complete with zero wait states except the held writes described below.
Read data are sampled in the setup cycle.
The C header ``sw/include/cpf_regs.h`` gives the same offsets, fields and reset values.

An access completes with PSLVERR high when its offset is not in the map, when bits [1:0] of the offset are not zero, or when it writes ``ID`` or an ``EVENT`` register.
Such a write changes nothing.
PRDATA is zero for every write and for every access that ends in an error.
Unused bits read as zero and ignore writes.
The offsets 0x028 to 0x03C, 0x080 to 0x0FC and 0x194 to 0xFFC are unmapped.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields (reset value)
   * - 0x000
     - ``ID``
     - RO
     - 0x43504601
     - [31:0] identification of the block
   * - 0x004
     - ``CTRL``
     - RW, held
     - 0x0000001F
     - [0] enable of the whole block (1), [4:1] engine enables, one at bit 1 + engine ID (0xF), [8] page_cross_allow, lets a baseline candidate leave its trigger's page (0)
   * - 0x008
     - ``THETA``
     - RW
     - 0x00200404
     - [5:0] theta_miss_l1, the misses an L1 target needs (4), [13:8] theta_miss_l2, the same for L2 (4), [23:16] theta_cov, the prefetch-hit share a friendly producer needs, in 256ths (32)
   * - 0x00C
     - ``EPOCH``
     - RW
     - 0x00040800
     - [15:0] epoch_length, in demand accesses, where 0 acts as 1 (2048), [19:16] use_count, the trees a candidate can open in an epoch (4)
   * - 0x010
     - ``EXTRACT``
     - RW
     - 0x0000000A
     - [3:0] offset_div, where a histogram word qualifies when its count exceeds 1/offset_div of its entry's total (10)
   * - 0x014
     - ``CONF``
     - RW
     - 0x000000F2
     - [1:0] conf_init, the confidence of a new correlation entry (2), [7:4] probation_period, the counted lookups between probation turns (15)
   * - 0x018
     - ``TRACKER``
     - RW
     - 0x00000400
     - [11:0] tracker_age, the life of a tracker entry in cycles, taken in steps of 16 (1024)
   * - 0x01C
     - ``ARBITER``
     - RW
     - 0x00409A57
     - [1:0] correlation (3), [3:2] stride (1), [5:4] stream (1) and [7:6] spatial (1) engine priorities, the highest value competing first, [15:8] accuracy_high (154) and [23:16] accuracy_low (64), class thresholds in used prefetches per 256 issued
   * - 0x020
     - ``BASELINE``
     - RW
     - 0x000042C2
     - [2:0] stride_degree, lines per stride trigger (2), [7:4] stride_distance, steps ahead of the access (12), [10:8] stream_degree, lines per stream trigger (2), [15:12] stream_distance, lines ahead of the access (4)
   * - 0x024
     - ``COUNTER_CLEAR``
     - WO
     - 0x00000000
     - [0] clear, writing 1 clears every event counter, and a read returns 0 without an error
   * - 0x040 + 16w
     - ``WIN<w>_BASE_LO``
     - RW, held
     - 0x00000000
     - [31:0] base physical page [31:0] (0)
   * - 0x044 + 16w
     - ``WIN<w>_BASE_HI``
     - RW, held
     - 0x00000000
     - [11:0] base physical page [43:32] (0)
   * - 0x048 + 16w
     - ``WIN<w>_LIMIT_LO``
     - RW, held
     - window 0: 0xFFFFFFFF, others 0x00000000
     - [31:0] limit physical page [31:0]
   * - 0x04C + 16w
     - ``WIN<w>_LIMIT_HI``
     - RW, held
     - window 0: 0x80000FFF, others 0x00000000
     - [11:0] limit physical page [43:32], [31] enable
   * - 0x100 + 4e
     - ``EVENT<e>``
     - RO
     - 0x00000000
     - [31:0] counter of event code e (0 to 36), wrapping

There are four windows (w = 0 to 3).
A physical page is cacheable when an enabled window holds it, base and limit included.

Held writes
~~~~~~~~~~~

A write to ``CTRL`` or to a window register is held (PREADY low) while a request checked under the old setting is presented at the request port.
The write completes in the first cycle of its access phase in which no request is presented or the presented request is accepted (with or without cancel).
While such a write waits, and in the cycle after it completes, the block presents no new request.
A request loaded at the edge that samples the setup phase was checked under the old setting, and the write waits for it.
Every queued request that passed a window or enable check under the old setting is then checked again against the new one before it can be presented, oldest first and one a cycle.
A request that fails the recheck is dropped with no confidence verdict, and it is counted ``EV_DISABLED`` when ``CTRL.enable`` or its engine's enable is 0 and ``EV_WINDOW`` otherwise, in the order of the response checks.
No request leaves after the write completes that the new enables or windows would refuse.
``page_cross_allow`` is checked at insertion only, so a page-crossing candidate queued before a write that clears it can still be issued.
A held write that writes the value already held behaves the same way.

Writes in operation
~~~~~~~~~~~~~~~~~~~

A write may arrive while the block is busy.
Each field is read by the decisions listed below, and a decision made from the cycle after the access completes uses the new value, with the one exception given for ``offset_div``.
Work decided earlier keeps the value it was decided with.

.. list-table::
   :header-rows: 1

   * - field
     - read by
   * - enable, engine enable
     - the tree trigger of a commit record sampled at edge t, in cycle t+1, the stride, stream and spatial engines when they create work (see Baseline engines), the arbiter in the cycle it groups a candidate, and the queue at the response check and the recheck. Clearing the correlation enable does not abort an open tree, which is still recorded.
   * - page_cross_allow
     - the insertion check
   * - stride_degree, stride_distance, stream_degree, stream_distance
     - the trigger decision of each demand access, one or two cycles after it is sampled (see Baseline engines)
   * - theta_miss_l1, theta_miss_l2, theta_cov
     - the judgement of each entry of a selection, made in the cycle after its scan cycle, so a write during a selection applies to the entries judged after it
   * - epoch_length
     - the epoch count in every cycle. A value at or below the count of the running epoch ends it in the first cycle in which the value is in force and no selection is running, with or without a demand access in that cycle.
   * - use_count
     - the cycle in which a selection rewrites the candidate table. The use counts of the current candidates are not changed.
   * - offset_div
     - the word masks of the offset histogram, which are registered every cycle, so a friendly-producer trigger captured in the first cycle after the access completes still gets a mask made with the old value. A captured trigger keeps its word mask.
   * - conf_init
     - each allocation of a correlation table entry
   * - probation_period
     - each counted fill lookup, against the probation count before it
   * - tracker_age
     - every tick of the tracker's age timer, against the ticks each live entry has seen since its allocation or last merge, so a lower value can expire live entries at the next tick
   * - priorities
     - every arbitration
   * - accuracy_high, accuracy_low
     - the end of each issue window and each shadow window
   * - window registers
     - the response check and the recheck

Event counters
~~~~~~~~~~~~~~

A write of 1 to ``COUNTER_CLEAR[0]`` clears every counter at the edge that ends its access.
Each unit reports an event one to three cycles after its cause (the data extractor and the chain executor three), and the counter adds the reports of every unit at the end of that cycle.
A unit reports at most 15 events of one code a cycle and carries the rest into the following cycles.
A testbench therefore clears and reads counters while the block is idle.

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
     - a record of an open tree's window finds the detector FIFO full, or follows such a record in the window
   * - 1
     - ``EV_TREE_ABORT``
     - a tree is discarded by an event record or a lane of another context or privilege inside its window, or by an invalidate of its context tag
   * - 2
     - ``EV_TRIGGER_BUSY``
     - a tree trigger arrives while a tree is open, closing or recording, or after the root lane of its own cycle, or a new extractor job finds both line buffers holding unfinished jobs
   * - 3
     - ``EV_POISON``
     - every poisoned fill beat, which counts no other event
   * - 4
     - ``EV_START_FULL``
     - a fork is made while its context holds an earlier fork that the intake does not take in that cycle
   * - 5
     - ``EV_SOURCE_UNCONFIDENT``
     - a path needs a source prediction that is not confident
   * - 6
     - ``EV_TABLE_MISS``
     - a path reaches an entry that is missing or has no live slot, or the table read of a tracker entry of the current context tag and privilege misses
   * - 7
     - ``EV_BUDGET``
     - a path runs out of its operation budget (see Execution)
   * - 8
     - ``EV_THROTTLED``
     - the arbiter drops a candidate under DRAM pressure, or a candidate of a requester at the LOW class that does not enter the shadow filter
   * - 9
     - ``EV_NONCANONICAL``
     - a candidate address is not canonical
   * - 10
     - ``EV_CONTEXT``
     - a demand beat of another ASID or privilege than the current, or a candidate of another context or privilege at insertion
   * - 11
     - ``EV_PAGE_CROSS``
     - a baseline candidate flagged as leaving its trigger's 4 KB page while page_cross_allow is 0
   * - 12
     - ``EV_DUP_QUEUE``
     - a candidate duplicates a queue entry (virtual line, or filter hash of a translated entry), or a translated line is held by a ready entry or the tracker
   * - 13
     - ``EV_DUP_FILTER``
     - a queue entry hits the recent-line filter in its probe cycle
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
     - a hop candidate was demoted to L2 and lost its continuation
   * - 20
     - ``EV_PROBATION``
     - a probation candidate passed every check and was dropped
   * - 21
     - ``EV_FLUSHED``
     - work was discarded by a flush, a change of context tag or privilege, or an invalidate of its context tag
   * - 22
     - ``EV_FIRST_PAGE``
     - a candidate address lies in the first page
   * - 23
     - ``EV_ALIAS``
     - a fill matched two producer entries or an alias-marked entry
   * - 24
     - ``EV_ZERO_CONFIDENCE``
     - a fill matched a zero-confidence entry that is not alias-marked, outside its probation turn
   * - 25
     - ``EV_DISABLED``
     - a candidate of a disabled engine, or of a disabled block
   * - 26
     - ``EV_ENGINE_FULL``
     - a baseline trigger found its lane buffer full
   * - 27
     - ``EV_ISSUED``
     - a request was issued (not a drop)
   * - 28
     - ``EV_CHAIN_START``
     - the executor took a chain start from the extractor (not a drop)
   * - 29
     - ``EV_TREE_RECORDED``
     - a tree finished recording, whether or not it held a path (not a drop)
   * - 30
     - ``EV_EDGE_WRITTEN``
     - an edge was presented to the correlation table (not a drop)
   * - 31
     - ``EV_HOP_ISSUED``
     - an issued request carried a hop continuation (not a drop)
   * - 32
     - ``EV_LATE``
     - a correlation entry matched the demand-line filter in its probe cycle, or a demanded entry was dropped or its request cancelled (see Demanded entries)
   * - 33
     - ``EV_LATE_HELD``
     - a demand-beat trigger was held back by its entry's saturated late counter
   * - 34
     - ``EV_SHADOW``
     - a candidate of a requester at the LOW accuracy class entered the shadow filter
   * - 35
     - ``EV_SHADOW_USE``
     - a demand miss used a shadow-filter entry (not a drop)
   * - 36
     - ``EV_LOAD_SILENCED``
     - a stride trigger made no candidates because its load's usefulness counter was 0 and it was not a probe

Behaviour
---------

The correlation engine learns in three steps.
The sample table picks target loads and producer loads from the demand and fill traffic, the detector finds the operations that lead from a producer's value to a target's address in the commit stream, and the correlation table keeps them as edges.
A fill of a producer's line then starts a chain that repeats those operations and offers the target's address as a candidate.
The stride, stream and spatial engines offer candidates from the demand stream.
One arbiter grants candidates to the queue, which filters, translates and issues them.

Sample table
~~~~~~~~~~~~

The sample table holds 16 entries, each a cPC with four 6-bit saturating counters.

.. list-table::
   :header-rows: 1

   * - source
     - condition
     - counter
   * - demand lane
     - outcome ``DEMAND_MISS``
     - L1 misses
   * - demand lane
     - outcome ``DEMAND_PREFETCH_HIT``
     - L1 prefetch hits
   * - fill beat
     - ``demand`` set, source ``FILL_FROM_MEMORY``
     - L2 misses
   * - fill beat
     - ``demand`` set, source ``FILL_FROM_L2_PREFETCHED``
     - L2 prefetch hits

Demand hits, prefetch beats with ``demand`` clear and beats with source ``FILL_FROM_L2`` count nothing and allocate nothing.
Poisoned beats count like any other.
Events of one cycle on one entry add together, and every counter saturates at 63.
An event sampled at edge t is in the counters from cycle t+1.

A counted event whose cPC is in no entry allocates one, and every event of the cycle with that cPC goes to it.
The victims of a cycle are ranked from the state at the start of the cycle: invalid entries first, then the lowest sum of the four counters, lower index on a tie.
Entries hit by an event of the cycle are skipped, and the allocations take the best remaining victims in the order lane 0, lane 1, fill.
A new entry starts with the counts of its events.

An epoch ends in the first cycle in which the count of valid demand lanes (hits included) reaches ``epoch_length`` while no selection is running.
The lanes of that cycle belong to the ending epoch and the count restarts at zero.
When a selection is still running, the count goes on and the epoch ends in the first cycle after the selection finishes.

Selection scans the 16 entries one a cycle, in index order, starting in the cycle after the epoch end.
It then ranks the entries and writes the candidate table, and it finishes in cycle e+50 of an epoch that ended in cycle e, so the next epoch ends in cycle e+51 at the earliest.
Each entry is judged on everything counted up to its own scan cycle and is halved in that cycle.
Events that hit an entry in its halving cycle are added to the halved value, so no event is lost.

.. list-table::
   :header-rows: 1

   * - category (per level)
     - qualifies when
     - ranked by
   * - target
     - misses >= 1 and misses >= theta_miss of the level
     - misses
   * - friendly producer
     - hits >= 1 and hits x 256 >= theta_cov x (hits + misses)
     - prefetch hits

Each of the four categories (L1 target, L1 friendly, L2 target, L2 friendly) keeps its eight best entries, and an equal key keeps the lower index.
The eight candidate slots are filled by visiting rank 0 of the categories in the order L1 target, L1 friendly, L2 target, L2 friendly, then rank 1 in the same order, and so on up to rank 7.
A cPC already taken gains the type of the new category and keeps the level of its first one, otherwise it is appended while fewer than eight are taken.
With every category full, each category therefore gets two slots, and a short category leaves its share to the others.

A candidate whose cPC was already in the candidate table keeps its slot and its learned PC tag.
New candidates take the free slots in ascending order with no PC tag.
Every candidate starts the epoch unaliased, with a use count of ``use_count``, and slots not filled become invalid.
A target candidate is also a producer candidate.

The candidate table never sees a full PC.
A candidate learns its PC tag from the first committed load (integer or floating point) with its cPC.
The load that teaches the tag is matched with it, so it can be a trigger or a target.
A later committed load with that cPC and another PC tag marks the candidate aliased until the next selection, and lanes of the same cycle are taken in lane order.
An aliased candidate opens no tree and marks no target.
Every correlation table entry with the cPC of a newly aliased candidate is alias-marked, and alias marks are sent one a cycle, lowest slot first.
A mark on a slot whose previous mark is still waiting to be sent is lost, which can only happen just after the slot changes owner at a selection, and the next load with the other tag repeats it.

Detection
~~~~~~~~~

A committed integer load is a trigger when its cPC and PC tag match a target or friendly producer candidate that is not aliased and has a nonzero use count.
A trigger opens a tree when the detector is idle and both ``CTRL.enable`` and the correlation engine enable are set, and the candidate's use count is decremented.
Only the first trigger of a cycle can open the tree, and later lanes of that cycle already belong to it.
A trigger that arrives while the detector is not idle, or after the root lane of its cycle, is counted ``EV_TRIGGER_BUSY`` and decrements nothing.
A trigger that arrives while the engine is disabled is neither opened nor counted.
The decrement reaches the candidate table two cycles after the root is committed, so a load of the same candidate committed in either of the next two cycles still sees the old use count.
When the root spent the last use, such a load is still a trigger, and it is counted ``EV_TRIGGER_BUSY`` because the tree is open.

The root load is node 0, and the produce map starts with the root's ``rd``.
The window is 128 instructions: the root and the 127 instruction records that follow it in program order.
Records with no integer destination that are not loads count towards the window but do not enter the detector FIFO.
The window ends early at the first event record or the first record of another context tag or privilege than the root, and that record aborts the tree (``EV_TREE_ABORT``).
An invalidate of the tree's context tag also aborts it.
A tree that closed earlier in program order than the aborting record is still recorded.

Records are decided one by one in program order.
A record becomes a child node when all of these hold:

* it is a load (integer or floating point, address in ``rs1``) or a supported operation,
* at least one of its sources maps to a node, where loads and immediate forms read only ``rs1``,
* when both sources map to nodes, they map to the same node,
* the tree has fewer than ``NODE_ENTRIES`` nodes.

.. list-table:: Second operand of a child
   :header-rows: 1

   * - case
     - second operand
   * - load or immediate form
     - the immediate
   * - both sources map to the same node
     - the chain value itself
   * - one source maps and the other is ``x0``
     - zero
   * - one source maps and the other is another register
     - that register, through the source predictor

When only ``rs2`` maps, the chain value is the second operand of the operation (subtrahend or shift amount).
A child writes its ``rd`` into the produce map.
A record that writes ``rd`` and does not become a child clears ``rd`` from the map, so an overwritten register never links a later consumer to a stale producer.
A floating-point load ends its path and never writes the map.
A load child is a target when its cPC and PC tag match a target candidate that is not aliased, as for a trigger.
A load with the candidate's cPC and another PC tag is therefore never a target, and the alias that it raises already holds for the later lanes of its cycle.

The tree closes at the end of the window, when the ``NODE_ENTRIES``-th node (root included) is inserted, or when the detector FIFO drops a record.
Records of the window after a full node table are discarded.
The detector FIFO holds 64 records.
When the records of one cycle do not fit, those that fit are written, and the first that does not and every later record of the window that would be written are dropped and counted ``EV_COMMIT_DROP``.
The tree then closes at the last accepted record and is recorded.

On close, every edge on a path from the root to a target is written to the correlation table, one edge a cycle, in the program order of the successor records.
The root is never a successor.
A tree with no target writes no edge, and every recorded tree is counted ``EV_TREE_RECORDED``.
Each edge is counted ``EV_EDGE_WRITTEN``.
The next tree can open in the cycle in which the previous tree's ``EV_TREE_RECORDED`` or ``EV_TREE_ABORT`` is reported.
That depends on how fast the detector drains its FIFO (four records a cycle) and walks the tree (one node a cycle), so ``EV_TRIGGER_BUSY`` and ``EV_COMMIT_DROP`` are timing-dependent counts.
The detector must be idle again no later than ``NODE_ENTRIES`` + 8 cycles after the edge that samples the record closing the tree, plus one cycle for every four records the detector FIFO holds ahead of that record.
A trigger sampled between the closing record and that bound either opens a tree or is counted ``EV_TRIGGER_BUSY``, and both outcomes are correct, together with the use count each one leaves.
A testbench must therefore accept any split of a candidate's use count between the trees opened inside such intervals, which matters most at ``NODE_ENTRIES`` 8, where a tree closes after a few loop iterations and a candidate shared by two contexts can run out of uses in either of them.
The root of a tree opened inside such an interval is free in the same way, and so is everything that the tree writes.
A block that is busy at one trigger and idle at a later one roots its tree at the later trigger, which can belong to another candidate and give other nodes and edges, while a trigger in the window of that tree finds the detector busy.
A slot that two loop iterations update with different fields, such as the immediate of a load whose offset changes from one iteration to the next, holds the fields of the iteration that the block recorded last.
An entry, a slot's fields or a source-predictor entry that only some of the trees allowed inside such intervals would write may therefore be present in the block or not, and a testbench must accept the requests of each.

.. list-table:: Edge contents
   :header-rows: 1

   * - field
     - value
   * - key
     - the parent node's cPC and PC tag, with the root's context tag and privilege
   * - producer attributes
     - the parent's load flag, width and sign, and its candidate's friendly flag and level (not friendly and L1 for a parent without a candidate)
   * - successor
     - the child's cPC, PC tag, operation, W form, width and sign, the second operand from the table above, its 12-bit immediate or shift amount, and the target flag
   * - source-predictor index
     - for a predicted operand, the entry found or allocated for the child's cPC, PC tag, register and context tag

Correlation table
~~~~~~~~~~~~~~~~~

The table has ``CT_ENTRIES`` entries in 4 ways of ``CT_ENTRIES``/4 sets.
The set is the low log2(``CT_ENTRIES``/4) bits of the cPC and the entry index is set x 4 + way.
An entry is keyed by the producer's cPC, PC tag, context tag and privilege, and holds the producer's attributes, a 2-bit confidence, an alias mark, a 4-bit probation count, a 2-bit late counter with a 4-bit late-turn count, a 2-bit early counter with a 4-bit early-turn count, a recent bit and two successor slots with 2-bit counters.

An edge whose key is in the table refreshes the producer attributes and updates a slot.
An edge with a new key takes the lowest invalid way of its set.
In a full set it takes the way with the lowest confidence among the ways whose recent bit is clear, the oldest allocation among equals.
When every way of a full set is recent, it takes the way with the lowest confidence of the four, the oldest allocation among equals, and clears the recent bits of the other three ways.
The new entry has confidence ``conf_init``, the successor in slot 0 with count 1, slot 1 empty, probation count 0, late counter and late-turn count 0, early counter and early-turn count 0, its recent bit set, and no alias mark unless an alias mark for its cPC arrives in the same cycle.

.. list-table:: Successor slot update (first matching case)
   :header-rows: 1

   * - case
     - result
   * - a valid slot holds the same successor cPC, PC tag and operation (slot 0 first)
     - its count increments, saturating at 3, and its other fields take the new edge
   * - a slot is empty (slot 0 first)
     - it takes the successor with count 1
   * - both slots hold other successors
     - both counts decrement, saturating at 0, and the first slot then at 0 takes the successor with count 1, otherwise the edge is not kept

A slot at count 0 stays live.
Re-recording never changes confidence.

The recent bit tells the ways of code that still runs from those of code that has stopped, whose confidence no longer moves.
An entry's recent bit is set at the end of every cycle in which an edge allocates or refreshes the entry, a demand lookup matches it, a hop or friendly-producer lookup hits it, or a lookup of the chain executor finds it, by key or by index with its key checked.
It is cleared only by an allocation in its set that finds every way recent, and a set in the same cycle wins over that clear.
The victim is chosen from the valid bits, recent bits, confidences and allocation ages as they were at the start of the cycle of the edge write.
A set whose ways hold entries that nothing looks up any more therefore gives those ways to new keys, even at confidence 3, by the second allocation that needs one at the latest.

.. list-table:: Confidence verdicts
   :header-rows: 1

   * - verdict
     - new confidence
   * - increment
     - conf + 1, saturating at 3
   * - decrement
     - conf - 1, saturating at 0
   * - restore
     - 1

A confidence or late verdict names an entry by index, so a verdict that arrives after its entry was reallocated applies to the new owner.
Verdicts reach the table one a cycle, in the order given under Same-cycle order of the prefetch queue.

Every fill lookup that hits a zero-confidence entry is counted in that entry's probation count.
The lookup is a probation turn when the count before it is at least ``probation_period``, and the count then restarts at 0.
The count is 0 whenever confidence is nonzero, so the (``probation_period`` + 1)-th counted lookup after the entry reaches zero is the first probation turn, and every (``probation_period`` + 1)-th after that.
Lookups of alias-marked entries are counted too.
A demand lookup that matches two entries is counted in each of them, and a turn of either restarts its count but starts nothing.

An entry is alias-marked by an alias mark for its cPC (every context, privilege and PC tag), or by a demand lookup that matches it together with another entry.
The mark is kept through the end of the epoch in which it was set and is cleared at the end of the next epoch unless it is set again.
A mark set in the cycle of an epoch end counts towards the new epoch.

The late counter learns whether the demand-beat chains of an entry arrive after the core has asked for the line.
The queue sends at most one late verdict a cycle, naming the root entry by index.
A verdict with ``late`` set increments the counter, saturating at 3, and one with ``late`` clear decrements it, saturating at 0.

Each entry also holds a 4-bit late-turn count, 0 after reset and when the entry is allocated.
A demand lookup is a late candidate when it would start a chain (exactly one entry matches, the entry is not alias-marked, and its confidence is nonzero or the lookup is its probation turn) and that entry's late counter is 3.
For a late candidate whose beat does not hit the tracker, the lookup runs when its entry's late-turn count is 15 and that count then wraps to 0, and otherwise the entry's count increments and the trigger is held back and counted ``EV_LATE_HELD``.
Every entry held at late counter 3 therefore runs one in 16 of its own late candidates, whatever the order of the lookups of other entries.
A late candidate whose beat hits the tracker leaves the count unchanged and counts nothing.
The hold reads the late counter and the late-turn count as they were at the start of the cycle.
A held-back lookup still advances or restarts the entry's probation count like any other fill lookup.
Hop and friendly-producer lookups never read or change the late counter or the late-turn count.
A demand-beat start that runs carries ``late_report`` set in its start, and hop and friendly-producer starts carry it clear.

The early counter learns whether the friendly-producer chains of an entry run so far ahead that their lines are evicted from the L1 before the core loads them.
The lead of such a chain is the baseline distance of its producer's line plus the chain, and an entry whose friendly requests keep being evicted unused sends them to the L2 instead.
Every correlation request carries the index of its root entry in ``load_id``, and the L1 returns it with its feedback events.
Only the L1 feedback port changes the counter, one event a cycle:

* ``FEEDBACK_UNUSED_EVICT`` with requester ``REQ_CORR_FRIENDLY`` increments the counter of the entry whose index equals ``load_id``, saturating at 3,
* ``FEEDBACK_USED`` with requester ``REQ_CORR_FRIENDLY`` decrements it, saturating at 0,
* every other requester, every event of the L2 port, and an event whose ``load_id`` is not the index of a valid entry change nothing.

An event sampled at edge t changes the counter at the end of cycle t+1, so the friendly-producer trigger of a fill beat sampled at edge t+1 or later sees it, and that of a beat sampled at edge t or earlier does not.
The counter is 0 after reset and is set to 0 when its entry is allocated.
An event names an entry by index, so an event that arrives after its entry was reallocated applies to the new owner, as a verdict does.
Flushes, traps, context switches and privilege changes leave the counters and turn counts unchanged, and an entry invalidated with its context tag keeps no state that a later owner can see.

Each entry also holds a 4-bit early-turn count, 0 after reset and when the entry is allocated.
A friendly-producer lookup is early when it would start chains (its entry hits by index and full key, the tracker entry's context tag and privilege are current, the entry is not alias-marked, and its confidence is nonzero or the lookup is its probation turn) and that entry's early counter is 3.
An early lookup whose entry's early-turn count is 15 starts its chains at the entry's level and that count wraps to 0.
Every other early lookup increments its entry's count and starts its chains at L2.
The lookup reads the early counter and the early-turn count as they were at the start of the cycle, and the count advances at the end of that cycle whether or not the job of the beat then finds a line buffer (see Triggering and extraction), so a lookup of the next cycle sees it.
An allocation of the entry in the cycle of a lookup leaves both turn counts of the new entry at 0.
Demand and hop lookups never read or change the early counter or the early-turn count.
A chain started at L2 follows the rules of an L2-level chain (see Execution): its candidates are at L2, carry no hop continuation and allocate no tracker entry, and their feedback comes from the L2 and does not change the counter.
The one early lookup in 16 that starts at L1 therefore keeps measuring the entry, and a line that it brings and the core uses brings the counter below 3.

Source predictor
~~~~~~~~~~~~~~~~

The source predictor has eight entries, each keyed by the consumer's cPC, PC tag, register and context tag, with a 64-bit prediction and a confident bit.
An edge with a predicted operand finds its entry by full key or allocates the lowest invalid entry, otherwise the least recently allocated one, in the cycle in which the detector writes the edge.
A new entry takes the register's committed value after every lane of that cycle (zero for ``x0``) with confident clear.
The detector writes its edges between the closing record and its idle bound (see Detection), at a pace that the ports do not show.
The first prediction of a new entry is therefore the committed value of any cycle in that interval, and the consumers committed in that interval before the write do not train it, so a testbench must accept the chains of every such allocation cycle.

Each entry is trained by the committed lanes, in lane order.
A lane whose cPC, PC tag and context tag equal those of a valid entry matches it.
At most two matches a cycle are consumers, the first two in lane order, and the matches of one lane are taken in entry index order.
A consumer compares the register's committed value as of its lane with the prediction, and sets confident when they are equal, otherwise it takes the value as the new prediction and clears confident.
A lane that writes the register with a value other than the prediction clears confident, in every context, and leaves the prediction, whether or not the lane is a consumer.
A consumer is compared before its own register write.
After a base register changes, the second consumer commit with the new value restores confidence.
The executor reads an entry by the index stored in the edge together with the consumer's cPC, PC tag and context tag, and the entry answers confident only when they equal its own, so an edge whose entry was reallocated to another consumer ends its path (``EV_SOURCE_UNCONFIDENT``).

Triggering and extraction
~~~~~~~~~~~~~~~~~~~~~~~~~

Every fill beat presents its physical line to the issued-prefetch tracker.
A beat that hits a live tracker entry consumes it, and the tracker entry takes precedence over a demand trigger of the same beat.

.. list-table:: Chain starts from a fill beat
   :header-rows: 1

   * - trigger
     - condition
     - start
   * - demand
     - ``demand`` set, ``asid`` and ``priv`` equal to the current ones, no tracker hit, exactly one load producer entry with the beat's cPC, context tag and privilege (no PC tag), and that entry's late counter below 3 or its late-turn count at 15
     - one chain from the element at ``offset``, budget 13, with ``late_report`` set
   * - hop
     - tracker hit on an entry with a hop continuation
     - one chain from the element at the recorded offset, with the recorded width, sign and remaining budget, from the recorded entry
   * - friendly producer
     - tracker hit on an entry with a friendly-producer trigger
     - one chain, budget 13, from each qualifying word of the recorded mask, and from both 32-bit halves of each word for a 4-byte producer, at L2 when the lookup is early and not its turn (see Correlation table)

The entry of a hop or friendly trigger is read by its recorded index with its full key checked, and a miss is counted ``EV_TABLE_MISS``.
A tracker entry carries either a continuation or a friendly trigger, never both.
A chain starts only when the entry is not alias-marked and has nonzero confidence or the lookup is its probation turn, otherwise the beat is counted ``EV_ALIAS`` or ``EV_ZERO_CONFIDENCE``.
A demand lookup that matches two entries starts nothing and counts ``EV_ALIAS``.
A demand beat of another ASID or privilege starts nothing and counts ``EV_CONTEXT``.
A tracker entry of another context or privilege than the current is consumed and counted ``EV_FLUSHED``.
The demand lookup of a beat that also hits the tracker is still made, so it counts a probation turn and can set alias marks, but it starts and counts nothing.
A demand beat that would start a chain from an entry whose late counter is saturated is held back and counted ``EV_LATE_HELD``, except one such beat in 16 of that entry, which runs (the entry's late-turn count in the correlation table).
A held-back beat counts nothing else.

A poisoned beat starts and continues nothing, still consumes a matching tracker entry, and is counted ``EV_POISON`` whether or not it would have started a chain.
It makes no demand lookup, so it counts no probation turn.

The element is read little-endian from the line at the start offset and extended by the producer's width and sign.
Bytes of a misaligned element past the end of the line read as zero.
A friendly start from a 1- or 2-byte producer uses the lowest element of its word, and an 8-byte producer the whole word.
A demand-beat start carries ``late_report`` set, and a hop or friendly start carries it clear.

A beat that starts chains gives one job, which holds the line and the offsets still to start, and the starts of a job leave in ascending offset order.
Jobs are handled in beat order, and the extractor hands out at most one start a cycle to the executor's start queue.
A start that the queue does not accept waits in the extractor, so a start of a job already taken is never lost except by the context rule (``EV_FLUSHED``).
The extractor holds two line buffers of waiting jobs, and the oldest job always goes first.
A job is formed in cycle 2 of its beat (cycle 0 being the edge that samples the beat), and a start chosen in cycle t is presented from cycle t+1 until the queue accepts it.
A new job sends its first start at once only when no job waits and the presented start, if any, is accepted or dropped in that cycle, and otherwise it takes a line buffer.
A line buffer is free when it is empty, when its job hands out its last start in that cycle, or when its job is dropped by the context rule.
A new job that finds both line buffers holding unfinished jobs is dropped and counted ``EV_TRIGGER_BUSY`` once, whatever the number of its starts.
Whether a buffer is free depends on how fast the executor drains its start queue, so this is a timing-dependent count.
The extractor never counts ``EV_START_FULL``.

The offset histogram has 16 entries keyed by cPC and context tag, each with eight 4-bit word counters.
It learns from committed integer loads whose cPC matches a friendly producer candidate, whatever the candidate's use count, by their word ``addr[5:3]``.
Of the lanes of one commit cycle that carry such a load, the two lowest are counted and the others are not.
A load is counted in the cycle after its commit cycle, and a load whose context tag is invalidated in its commit cycle is not counted and takes no place among the two lowest lanes, so no load of a newly allocated tag is counted in the cycle of the allocation, whether or not the tag was in use before.
When a counter would pass 15, all eight counters of the entry are halved before the new counts are added.
One entry is allocated a cycle, for the key of the lower counted load that misses, and the other counted load of that cycle with the same key goes to it.
A counted load of that cycle with another missing key is not counted.
The entry taken is an invalid entry, otherwise the entry with the lowest total at the start of the cycle (lower index on a tie), and never the entry allocated in the cycle before.
A counted load that matches the entry taken in its cycle is lost with the old entry and does not count towards the new key.
The entry taken in one cycle still matches its old key in the next cycle, so a counted load of that key in the next cycle is lost as well and allocates nothing, while a load of the new key counts towards the entry from that cycle on.
A word qualifies when its count times ``offset_div`` is greater than the sum of the entry's eight counters.

A friendly-producer trigger is captured when a stride, stream or spatial candidate at L1 is queued.
In the cycle after insertion, the candidate's trigger cPC is looked up under its context tag and privilege among the friendly load producer entries of the correlation table.
The trigger is recorded in the queue entry when exactly one entry matches, it is not alias-marked, and the histogram entry of that cPC and context has at least one qualifying word, and the queue entry does not hold a hop continuation by then.
The recorded trigger holds the entry index, cPC, PC tag, width and sign, and the word mask.
A baseline candidate whose trigger is not found is issued without one, and nothing is counted.
The lookup sees the table and the histogram as they were at the start of the cycle after insertion, and the mask of a histogram entry allocated or reallocated in the cycle before is empty.
An edge that sets or clears an entry's friendly flag (see Correlation table) is seen by this lookup only from the cycle in which the detector writes it, which depends on how fast the detector drains and walks its tree, so the trigger of a candidate queued near the close of such a tree is timing-dependent.
A trigger whose queue entry is dropped by a flush or a context change in that cycle is not recorded.
The lookup marks no alias, counts no probation turn and sets no recent bit.

Execution
~~~~~~~~~

The start queue (8 entries) holds the starts of the extractor in arrival order.
It accepts a start (``executor_extractor_start_ready_s2`` high) while at least one entry is free, judged at the end of the cycle before, so an accepted start is never refused.
Each chain context holds at most one waiting fork.
The intake gives one start a cycle to the lowest idle context, in this order: the waiting fork of the lowest-numbered context, then the head of the start queue, then the arriving start, which passes the queue only when the queue is empty and no fork waits.
The intake shares the two table lookup ports with the contexts in round-robin order, and a start waits while the intake has no port.
A start that passes the queue follows the slots it carries, and a queued start or a fork reads its entry again by index.

A chain starts at its entry with the start's value and budget.
At each entry it takes the live slot with the higher counter, slot 0 on a tie, and computes the successor's result with the same 64-bit semantics as the RV64 instruction.
The second operand is given by the slot (see Detection), and a predicted operand is used only while its source-predictor entry is confident.
A load successor computes the chain value plus its sign-extended immediate, whatever its operands.

Every operation, including the address add of a load successor, costs one unit of a 13-unit budget per trigger.
When an entry has two live slots and R units are left before the successor operation, floor(R/2) units go to a fork that takes the other slot and R - floor(R/2) stay with the chain.
When floor(R/2) is zero no fork is made.
A fork never forks again at the entry where it was made.
A load successor's address becomes a correlation candidate.
It carries a hop continuation when the start that began the trigger is at level L1, the successor has a load producer entry of its own (full key) and at least one unit is left after its address add.
The candidates of an L2-level chain never carry one, and nothing is counted.
The continuation holds that entry's index, the address's byte offset in its line, the load's width and sign, and the units left.
A floating-point load never carries a continuation.
The candidate's level, probation flag and root entry are those of the start that began the trigger.
A start takes the level of the entry it begins at, so a hop start takes the level of the entry that its continuation names, except that the starts of an early friendly-producer lookup that is not its turn are at L2 (see Correlation table).
The candidate carries the ``late_report`` of its start, and a fork or a chain continued from a hop carries it clear.
Fills start chains whatever the enables are, and the candidates of a disabled correlation engine are dropped by the arbiter.

.. list-table:: Path ends
   :header-rows: 1

   * - case
     - counted
   * - a load successor (integer or floating point) offers its candidate
     - nothing, or ``EV_BUDGET`` when no unit is left
   * - the start's entry misses, has no live slot, or the slot a fork must take is empty
     - ``EV_TABLE_MISS``
   * - a non-load successor has no entry or no live slot
     - ``EV_TABLE_MISS``
   * - a non-load successor is reached with one unit left, or a start arrives with zero budget
     - ``EV_BUDGET``
   * - a fork is skipped because floor(R/2) is zero
     - ``EV_BUDGET``
   * - a predicted operand is not confident
     - ``EV_SOURCE_UNCONFIDENT``
   * - a fork is made while its context holds a live earlier fork that the intake does not take in that cycle
     - ``EV_START_FULL``
   * - a flush, or a change of context tag or privilege
     - ``EV_FLUSHED``

When several ends apply, the first of these is counted: at a start, a missing entry or slot, then a zero budget; at a successor, a predicted operand that is not confident, then the budget, then a missing entry or slot.

Baseline engines
~~~~~~~~~~~~~~~~

The stride, stream and spatial engines train on both demand lanes every cycle, lane 0 first, and create new work only while ``CTRL.enable`` and their own engine enable are set.
A ``stride_degree`` or ``stream_degree`` of 0 turns that engine off in the same way, and its table still trains.
A stride access sampled at edge t reads the enables, ``stride_degree`` and ``stride_distance`` in cycle t+2, and a stream access reads the enables, ``stream_degree`` and ``stream_distance`` in cycle t+1.
The trigger of that access keeps the values of that cycle for all its lines.
Every candidate is a line address at L1, with the cPC of its triggering access and the context tag and privilege current when it is offered.
When both lanes meet on one stride entry, stream tracker or spatial region, lane 1 sees lane 0's result.
Each table makes at most one allocation a cycle, which lane 0 takes first, and a lane 1 access that needed one neither trains nor allocates (a spatial trigger on lane 1 can still replay).
An allocation never takes an entry hit by the other lane of the cycle.

The stride table has 16 entries keyed by cPC, each with the last address VA[47:0], a 16-bit signed stride and a 2-bit confidence.
An access that hits trains its entry with delta, the difference between its address and the last address:

#. If delta fits in 16 signed bits and equals the stride, confidence increments, saturating at 3.
#. Otherwise, at confidence 0, the stride takes delta (0 when delta does not fit).
#. Otherwise confidence decrements.
#. The last address takes the access address in every case.

A missing access with a miss or prefetch-hit outcome allocates the lowest free entry, otherwise the entry at a 4-bit round-robin pointer, which then moves past it, with stride and confidence 0.
An access triggers when rule 1 applied, the new confidence is at least 2, the stride is nonzero and the outcome is a miss or a prefetch hit.
The step is the stride when its magnitude is at least 64, otherwise 64 or -64 in its direction.
The candidates are the lines of address + step x (stride_distance + k) for k = 0 to stride_degree - 1.
A candidate outside the trigger's 4 KB page, and every later candidate of that trigger, is offered with ``page_cross`` set.

Eight stream trackers follow accesses with a miss or prefetch-hit outcome, each with a page VA[47:12], the last line index in the page, a direction and a 2-bit confidence.
An access to a tracked page with line index L moves in the direction (confidence increments, saturating at 3) or against it (confidence decrements, or at 0 the direction turns and confidence becomes 1).
An access to the same line changes only the last index, which takes L in every case.
An access to an untracked page allocates the lowest free tracker, otherwise the one at a 3-bit round-robin pointer, ascending with confidence 0.
An access that moved in the direction with a new confidence of at least 2, while the engine is enabled with a nonzero stream_degree, triggers the lines L + (stream_distance + k) ascending, or L - (stream_distance + k) descending, for k = 0 to stream_degree - 1, that lie in the same page.

The spatial engine tracks 2 KB regions in a 16-entry generation table, each with a footprint of 32 lines and a trigger (cPC and line offset VA[10:6]), and keeps footprints in a 32-entry pattern table keyed by trigger.
The region tag is VA[35:11] XOR VA[47:36], so regions with one tag share an entry.

#. Every access to a held region sets its line's footprint bit.
#. An access with a miss or prefetch-hit outcome to a region not held is a trigger and allocates a generation entry (lowest free, else a 4-bit round-robin pointer) with its own line in the footprint.
#. A trigger whose key is in the pattern table offers the stored footprint, except its own line, in its own region, lowest line first.
#. An evicted generation stores its footprint under its key, over the entry with that key, else the lowest free entry, else the entry at a 5-bit round-robin pointer. A footprint of only the trigger line updates an entry of its key but never allocates one.

A pattern stored in a cycle is seen by lookups from the next cycle.
The footprint of a generation evicted by an access sampled at edge t is seen by triggers sampled from edge t+3.
Each engine holds one trigger per demand lane, and a trigger that finds its lane buffer full is counted ``EV_ENGINE_FULL`` once.
A lane buffer frees at the end of the cycle in which the working trigger takes its trigger, so a trigger that arrives in that cycle finds it full.
The working trigger takes a buffered trigger, lanes in round-robin order from the lane after the one last taken, when it holds none or in the cycle in which its last candidate moves into the register offered to the arbiter.
A flush or a change of context tag or privilege drops every buffered trigger, the working trigger and a candidate not accepted in that cycle, each counted ``EV_FLUSHED``.
A demand access belongs to the context tag and privilege that the commit records of its own edge leave.
A trigger whose access was sampled at an edge before the one that samples a flush or such a change is therefore dropped and counted ``EV_FLUSHED`` even when it reaches its lane buffer after the change, and an access sampled at that edge or later trains and triggers under the new context tag and privilege.
The first stride candidate is visible 6 cycles after its access is sampled, and the first stream or spatial candidate 5 cycles after it, with empty buffers and a free arbiter.

Load usefulness
^^^^^^^^^^^^^^^

The stride engine keeps a usefulness counter and a probe count for each load ID, in a table of 16 entries indexed by bits 3:0 of the load ID (bits 3:0 of the cPC), each with a 6-bit counter and a 6-bit probe count.
The table is kept apart from the stride entries, so a load keeps its record when its stride entry is replaced.
Every counter is 8 and every probe count 0 after reset, and flushes, traps, context and privilege changes and APB writes leave the table unchanged.

A load pays for each request it issues and earns for each line that a demand access uses:

* an issued request with requester ``REQ_STRIDE`` (accepted with cancel low, at either level) subtracts 1 from the counter of bits 3:0 of its ``load_id``,
* a ``FEEDBACK_USED`` event with requester ``REQ_STRIDE``, of either level, adds 2 to the counter of bits 3:0 of its ``load_id``, whatever bits 6:4 hold,
* ``FEEDBACK_UNUSED_EVICT`` events and the events of other requesters leave the table unchanged.

The changes to one counter in one cycle are added together and the result is held between 0 and 63.
An event applies however long ago its request was issued.
A request accepted at edge a and a feedback event sampled at edge a both change the counter at the end of cycle a+1, so a trigger that reads the counter in cycle a+2 or later sees the change.

A stride access sampled at edge t that triggers is judged in cycle t+2, when it reads its load's counter together with the enables, and only when the engine is enabled with a nonzero ``stride_degree``.
A trigger whose counter is nonzero makes its candidates as described above.
A trigger whose counter is 0 is judged by the probe count of the same entry.
When that probe count is 63, the trigger is a probe: it makes only its last candidate (k = stride_degree - 1), the one furthest ahead, and the probe count becomes 0.
Otherwise the trigger makes no candidates, is counted ``EV_LOAD_SILENCED``, and the probe count increments.
When both lanes trigger in one cycle, lane 0 is judged first, and a lane 1 trigger of the same entry sees the probe count that lane 0 leaves.
The triggers of other entries never move an entry's probe count, so a silenced load probes once in 64 of the silenced triggers of its entry, whatever the order in which the loads trigger.
A trigger is judged before it enters its lane buffer, so a trigger with candidates that then finds the buffer full is counted ``EV_ENGINE_FULL`` after its judgement.
A flush or a change of context tag or privilege sampled at edge t+1 drops the trigger unjudged (``EV_FLUSHED``) and leaves the probe count unchanged, and one sampled at edge t+2 or later comes after the judgement, so a silenced trigger is then counted ``EV_LOAD_SILENCED`` only and a trigger with candidates is dropped as ``EV_FLUSHED`` by the discard rule.

A used line earns twice what an issue costs, so a load whose lines are used less often than one in two drifts to 0.
That is stricter than the reset value of ``accuracy_low`` (one in four), so a load near the boundary is silenced before its requests can take the whole stride requester to LOW.
The cost is taken at issue rather than at an unused eviction, because an unused line leaves the L1 only after about as many fills as the L1 has lines, long after the arbiter has judged a window of 256 issues.
The reset value allows eight requests before the first line is used, so a load that never uses its lines is silent after its eighth request, and a new stream may pause until its first used lines come back.
A probe makes one request in 64 silenced triggers of its load, so a silenced load costs little, and its used line lets the load rise again when its pattern changes or ``stride_distance`` is rewritten.
An access that breaks a stride makes no request, so it never lowers the counter.

Arbitration
~~~~~~~~~~~

The arbiter takes candidates from seven inputs: the four chain contexts (engine 0), then stride, stream and spatial.
The engine of an input is fixed by the input and selects the enable and the priority.
The requester ID of a candidate selects its accuracy class.
A baseline input uses its engine ID, and a chain context uses the trigger kind of the candidate: ``REQ_CORR_FRIENDLY`` for ``TRIGGER_BASELINE``, ``REQ_CORR_HOP`` for ``TRIGGER_HOP`` and ``REQ_CORR_DEMAND`` otherwise.
Every cycle each valid candidate is placed in one group, in this order:

.. list-table::
   :header-rows: 1

   * - group
     - condition
     - action
   * - stale
     - a flush is in progress, the candidate's context tag or privilege is not the current one, or its context tag is being invalidated
     - not taken, and its engine withdraws and counts it
   * - disabled
     - ``CTRL.enable`` or the engine's enable is 0
     - dropped, ``EV_DISABLED``
   * - dropped
     - the action of its requester is drop
     - dropped, ``EV_THROTTLED``
   * - shadow
     - the action of its requester is shadow (class LOW)
     - one candidate a cycle enters the shadow filter (``EV_SHADOW``), the others are dropped (``EV_THROTTLED``)
   * - competing
     - every other candidate
     - arbitration

Every disabled, dropped and shadow candidate of a cycle is taken in that cycle without using the grant.
Among the competing candidates, only those of the highest engine priority compete, and a round-robin pointer picks the first at or after it in input order, then moves past the winner.
The four chain contexts share the correlation priority.
Priority between classes is strict: an input waits as long as a class of higher priority keeps requesting.
Among candidates of equal priority an input that keeps requesting is granted within seven cycles.
At most one candidate is granted a cycle, and the queue never refuses it.

Accuracy classes
^^^^^^^^^^^^^^^^

Each of the six requester IDs has its own issued count, used count and accuracy class.
Issued prefetches are counted in windows of 256, and ``FEEDBACK_USED`` events of either level that carry the requester are counted as used (unused evictions are not counted, the used count saturates at 511).
When the 256th issue of a window is counted, the requester's class is set from the used count of that window, including used events of that cycle, and the used count restarts.
The new class applies from the next cycle.
Because issued is then 256, the class is HIGH when used >= accuracy_high, LOW when used < accuracy_low, and MID otherwise.
Every class is HIGH after reset.
While a requester is LOW its issued and used counts stay at zero, and issues and used events that carry it are not counted.
It leaves LOW only through its shadow window, described below, and then starts a new issue window.

.. list-table:: Action by DRAM pressure and accuracy class
   :header-rows: 1

   * - pressure
     - HIGH
     - MID
     - LOW
   * - 0
     - issue
     - issue
     - shadow
   * - 1
     - issue
     - issue
     - shadow
   * - 2
     - issue
     - demote to L2
     - shadow
   * - 3
     - demote to L2
     - drop (``EV_THROTTLED``)
     - shadow

A demoted candidate competes like any other and issues to L2.
A demoted hop loses its continuation (``EV_HOP_DEMOTED``).
A LOW requester issues nothing at any pressure level, so a useless trigger kind of the correlation engine is silenced while its other trigger kinds keep issuing.

Shadow sampling
^^^^^^^^^^^^^^^

Each requester has a 7-bit sample state, which is all ones (``7'h7f``) whenever the requester is not LOW.
One step of the state is the linear feedback shift of the polynomial x^7 + x^6 + 1, ``{state[5:0], state[6] ^ state[5]}``, which runs through all 127 nonzero values.
In a cycle, every shadow candidate whose requester's state has bits 6:3 all ones is eligible for the shadow filter, which holds for 8 of the 127 values.
A 3-bit shadow pointer (0 to 6, 0 after reset) picks the first eligible candidate at or after it in input order, and that candidate enters the filter and is counted ``EV_SHADOW``.
The pointer then moves past the input that entered, wrapping from 6 to 0, and it is unchanged in a cycle in which no candidate enters.
Every other shadow candidate of the cycle, eligible or not, is dropped and counted ``EV_THROTTLED``.
A requester that has eligible candidates in a cycle of which none enters keeps its state, so its next shadow candidate is eligible again.
The state of every other requester, including the one whose candidate enters, advances by one step for each of its shadow candidates in the cycle, so two chain contexts with the same requester in one cycle advance it by two steps.

A requester therefore samples about one candidate in 16.
Because the state does not repeat within 127 candidates, the candidates of several loads, entries or chains of one requester that come in a fixed order are each sampled in turn, unless the period of that order is a multiple of 127.
An input that keeps an eligible candidate enters the filter within seven cycles, and a requester whose eligible candidate loses keeps its turn, so two LOW requesters whose turns meet are sampled in turn.

The shadow filter has 16 entries, each with a valid bit, the 12-bit line hash of a virtual line (defined under Queue, translation and issue), a requester ID, a 6-bit age and a 2-bit fill count.
Every entry is invalid after reset, and flushes and context changes do not clear it.
A candidate that enters the filter writes the line hash of VA[47:6], its requester ID, age 0 and fill count 0, valid, into the entry at a 4-bit pointer, whether that entry is valid or not, and the pointer moves to the next entry.
An insert decided in cycle c is in the filter from cycle c+1.

An entry stands for the request that its candidate would have made, so it is used only by an access that such a request would have turned from a miss into a hit.
The filter has two timers, and the tick of a timer in cycle t acts from cycle t+1 on every valid entry except one that an insert writes in cycle t.

* The fill timer ticks in every 16th cycle from reset (cycles 15, 31, 47 and so on). Each tick raises the fill count of an entry until it is 2, which is between 18 and 33 cycles after the cycle of the insert. An access before then comes before the request could have been filled from the L2.
* The age timer counts the demand accesses of both lanes that have the outcome ``DEMAND_MISS``, sampled at edge t and counted in cycle t, modulo 8, and it ticks in every cycle in which the count wraps. Each tick raises the age of an entry. A valid entry of age 63 in a tick cycle is invalid from the next cycle, so an entry expires at the 64th tick after its insert, after 505 to 513 demand misses.

The age stands for the life that the request's line would have had in the L1, where an unused line is evicted after about as many fills as the L1 has lines (1,024 in the 64 KB L1).
The filter sees demand misses but not prefetch fills, so its life is half that number.
The life also keeps an unrelated line with the same hash from counting a use long after the candidate.

A demand access sampled at edge t, of either lane and any outcome, is compared in cycle t with every entry valid in cycle t.
Every entry that a lane matches is invalid from cycle t+1, unless an insert writes that entry in cycle t, in which case the insert wins.
An entry matched by both lanes is one match.
A match is a use when at least one lane that matches the entry has the outcome ``DEMAND_MISS`` and the entry's fill count in cycle t is 2.
A hit or a prefetch hit shows that the line was already in the L1, where the request would have been redundant.
In cycle t+1 every entry with a use in cycle t whose requester is LOW in cycle t+1 is counted ``EV_SHADOW_USE`` (one count per entry) and gives its requester one shadow use.
A match that is not a use, and a use of an entry whose requester is no longer LOW, invalidate the entry and count nothing.

Shadow window
^^^^^^^^^^^^^

A LOW requester counts its shadow inserts and its shadow uses, and both counts are zero when it enters LOW.
A shadow use counted in cycle u enters the use count in cycle u+1, and is discarded when the requester is no longer LOW in that cycle.
The use count saturates at 31.
In the cycle in which a requester makes the 16th insert of its window, the uses that enter the count in that cycle are included, and the requester rises to MID when uses x 16 >= accuracy_high and otherwise stays LOW.
Both counts then restart from zero, and the uses that would enter the count in the next cycle go to the new window.
A requester that rises is MID from the next cycle with an empty issue window.
A class changes only at the end of an issue window of a requester that is not LOW, or at the end of a shadow window of a LOW requester, and the two never meet.

Queue, translation and issue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The queue holds 16 entries and takes the granted candidate in the next cycle.
An entry is untranslated from insertion until its DTLB response passes the response checks, and translated (ready) after.
It checks the candidate in this order, and the first failing check names its drop:

.. list-table:: Insertion checks
   :header-rows: 1

   * - check
     - event
     - verdict
   * - a flush is in progress, or the candidate's context tag is being invalidated
     - ``EV_FLUSHED``
     - none
   * - context tag or privilege differs from the current one
     - ``EV_CONTEXT``
     - none
   * - not canonical
     - ``EV_NONCANONICAL``
     - decrement
   * - in the first page
     - ``EV_FIRST_PAGE``
     - none
   * - ``page_cross`` set, baseline engine, page_cross_allow 0
     - ``EV_PAGE_CROSS``
     - none
   * - same context tag as a live entry, and the same virtual line VL = VA[47:6] as an untranslated entry or the same recent-line filter hash as a translated one
     - ``EV_DUP_QUEUE``
     - none
   * - no free entry
     - ``EV_QUEUE_FULL``
     - none

Probation candidates skip the duplicate check, and probation entries are never matched by it.
Insertion sees the entries as they were at the start of the cycle, so a candidate that matches an entry issued or dropped in that cycle is still a duplicate.
A new entry takes the lowest-numbered free entry.
The queue takes one candidate a cycle, so two candidates never meet at insertion.

The oldest pending entry is loaded into the probe register, or the inserted candidate directly when no entry is pending.
A probe is loaded only when an outstanding slot is sure to be free once the DTLB accepts it.
An entry is matched against the two line filters in the first cycle in which its probe is presented, which is the cycle after the one in which it is chosen for the probe register.
The first failing check names the drop:

.. list-table:: Probe-cycle checks
   :header-rows: 1

   * - check
     - event
     - late verdict
   * - the recent-line filter holds the entry's hash
     - ``EV_DUP_FILTER``
     - none
   * - correlation entry (requester 0, 4 or 5), and the demand-line filter holds the line hash of its virtual line
     - ``EV_LATE``
     - late = 1 when ``late_report``

Neither check sends a confidence verdict.
Probation entries and track-only entries skip both checks.
An L1 entry that carries a hop continuation and hits the recent-line filter is counted ``EV_DUP_FILTER`` and becomes a track-only entry instead of being dropped (see Hop continuations).
Any other entry that fails a check is dropped and never presented, but its probe stays presented and its response is discarded.
The filters are matched as they were at the start of that cycle.
A request accepted at edge a is in the recent-line filter for probe-cycle checks from cycle a, and a demand access sampled at edge t is in the demand-line filter from cycle t+1.
An entry dropped in that cycle by the flush and context rule is counted ``EV_FLUSHED`` only.
The probe-cycle checks see the entry as it was at the start of the cycle, so a continuation attached to it in that cycle is dropped with it.

The demand-line filter holds the line hash of the virtual line of every demand access, of both lanes and any outcome.
It has 32 entries replaced in FIFO order, lane 0 written before lane 1, and nothing clears it.
The line hash is 12 bits wide.

.. code-block:: text

   line_hash[11:0] = VL[11:0] ^ VL[23:12] ^ VL[35:24] ^ {6'd0, VL[41:36]}

Each response is checked in this order:

.. list-table:: Response checks
   :header-rows: 1

   * - check
     - event
     - verdict
   * - DTLB miss
     - ``EV_TLB_MISS``
     - none
   * - DTLB fault (any status other than hit or miss)
     - ``EV_TLB_FAULT``
     - decrement, or none for requester 4
   * - ``CTRL.enable`` or the engine's enable is 0
     - ``EV_DISABLED``
     - none
   * - physical page in no enabled window
     - ``EV_WINDOW``
     - decrement
   * - probation candidate
     - ``EV_PROBATION``
     - restore
   * - physical line held by a ready entry, a live tracker entry or the tracker allocation of that cycle
     - ``EV_DUP_QUEUE``
     - none

A DTLB fault of a friendly-producer chain sends no confidence verdict, because the index array of a gather often holds values that lead to unmapped addresses (negative or sentinel indices) next to good ones, and that requester's accuracy class limits what its chains issue.
An entry that passes becomes ready.
The oldest ready entry that is neither presented, nor waiting for a recheck, nor demanded is loaded into the request register, or the entry that passes its response checks in that cycle when there is none and it is not demanded.
The request carries the requester ID of its candidate and the ASID current when it is loaded.

When a request is accepted with cancel low, the queue frees its entry, writes its hash into the recent-line filter, sends an increment verdict for a correlation request, counts ``EV_ISSUED`` (and ``EV_HOP_ISSUED`` when it carries a continuation) and counts the issue for the arbiter's accuracy window in the next cycle.
A request at L1 that carries a continuation or a friendly trigger also allocates a tracker entry in the next cycle.
A request at L2 allocates nothing, so a continuation it carries ends there.
The recent-line filter has 32 entries replaced in FIFO order, and flushes do not clear it.

A line is in flight from the cycle its entry becomes ready until the request is accepted, and while a live tracker entry holds it.
The queue never holds one physical line twice among its ready entries, the presented one included, and a translation that would add a line in flight is dropped.
An issued line with no tracker entry can be requested again, from another virtual line or once its filter entry is replaced.

In every cycle, every entry of another context tag or privilege than the current, or of a tag being invalidated, is dropped and counted ``EV_FLUSHED``, and a flush drops every entry.
The presented request of such an entry is cancelled and counted ``EV_FLUSHED`` when it is accepted.

Demanded entries
^^^^^^^^^^^^^^^^

A correlation request that waits in the queue after the core has asked for its line only repeats the core's own miss, so the queue watches the demand accesses while its correlation entries wait.
Every live entry of requester 0, 4 or 5 is compared with each demand access, of both lanes and any outcome, unless it is a probation entry or a track-only entry or holds a hop continuation.
A demand access sampled at edge t is compared in cycle t+1 with the entries live in that cycle, by the recent-line filter hash of its virtual line and the current context tag, and a matching entry is demanded from cycle t+2 until it leaves the queue.
An entry inserted in cycle c is live from cycle c+1.
An entry is demanded whatever its state, but only a ready entry is dropped for it.
An untranslated demanded entry is probed and checked as usual, and drops by its own checks still apply.
A demanded entry that becomes track-only or takes a hop continuation is no longer demanded, so entries with a continuation keep the rules of Hop continuations.

In every cycle, the lowest-numbered demanded entry that is ready, not presented and not dropped by the flush and context rule in that cycle is dropped and counted ``EV_LATE``, with a late verdict (late = 1) when its candidate has ``late_report`` set.
The recheck skips demanded entries, so a demanded entry that waits for a recheck is dropped ``EV_LATE`` only.
At most one entry a cycle is dropped this way, and the drop sends no confidence verdict.
A demanded entry is never loaded into the request register.
When the entry of the presented request is demanded, the request is cancelled from that cycle and counted ``EV_LATE`` when it is accepted, with the same late verdict.
The request keeps its entry until the edge that accepts it, and the entry is freed at that edge.
When the flush and context rule drops the entry of a cancelled demanded request before its acceptance, the request counts ``EV_FLUSHED`` only and sends no late verdict.

Hop continuations
^^^^^^^^^^^^^^^^^

Three rules keep a continuation whose line is already queued or issued.
A continuation attaches to a queued entry only on a match of the full virtual line and context tag, never on a hash match.

* A hop candidate counted ``EV_DUP_QUEUE`` that has the virtual line of an untranslated entry hands its continuation to that entry when the entry holds none, replacing a friendly-producer trigger the entry holds, and the entry's level is raised to L1. When that entry already holds a continuation, the candidate's continuation is lost.
* A hop candidate at L1 counted ``EV_DUP_QUEUE`` that matches no untranslated entry, only translated entries by hash, is inserted as a track-only entry when an entry is free. A translated entry of the candidate's own virtual line is matched by its hash like any other, so the candidate becomes track-only beside it and does not hand its continuation to that entry.
* An L1 entry that carries a hop continuation and hits the recent-line filter in its probe cycle is counted ``EV_DUP_FILTER`` and becomes a track-only entry instead of being dropped.

A track-only entry is translated and checked like any other but never presented, and once it passes the DTLB, enable and window checks it hands its continuation to the tracker in a cycle in which no issued request allocates.
A track-only entry that fails a check is not counted again.

The chains and forks of one trigger can reach one line by different paths, so two hop candidates of one line can carry different continuations.
The order in which they reach the queue depends on how the contexts share the table ports and the arbiter, and it is free.
The continuation that is kept is then decided by the rules above for the candidate that arrives second.

Late verdicts
^^^^^^^^^^^^^

An entry whose candidate has ``late_report`` set sends one late verdict (``cpf_late_verdict_t``) for its root index: late = 1 when it is dropped ``EV_LATE`` (in its probe cycle, as a demanded entry, or as a demanded request accepted with cancel high), and late = 0 when its request is accepted with cancel low.
No other outcome sends one.
A candidate's late verdict and its confidence verdict pass together through one FIFO of 17 entries, which the queue never overflows, and one entry a cycle reaches the correlation table, its late verdict on ``queue_table_late_valid_s12`` and its confidence verdict in the same cycle.
The verdict of a drop in cycle c, or of an acceptance at edge c+1, is presented in cycle c+2 at the earliest.
When an issue and an ``EV_LATE`` drop send verdicts in one cycle, the issue's verdict goes first.

Same-cycle order
^^^^^^^^^^^^^^^^

In one cycle the queue can insert one candidate, run the probe-cycle checks of one entry, check one response, recheck one entry, drop one demanded entry and accept one request, each on a different entry.

* A drop by the flush and context rule wins over every other action on the entry.
* Insertion, the probe-cycle checks and the response checks see the entries and both filters as they were at the start of the cycle.
* A friendly-producer trigger captured in the cycle of an attach, or for an entry that already holds a continuation, is discarded.
* The verdicts of one cycle enter the FIFO in the order issue (or a cancelled demanded request), response, probe-cycle drop, demanded drop, insertion.

Issued-prefetch tracker
~~~~~~~~~~~~~~~~~~~~~~~

The tracker holds 16 entries, each a physical line with its context tag, privilege, and either a hop continuation or a friendly-producer trigger.
An allocation whose line is held by a live entry merges into it and restarts its age, and the entry takes the allocation's continuation when it holds a friendly-producer trigger.
Otherwise it takes the lowest entry that was free at the start of the cycle.
When every entry is live the allocation is refused and counted ``EV_TRACKER_FULL``, and the request has still issued.
An allocation of another context tag or privilege than the current, or one with a continuation in a flush cycle, is discarded and counted ``EV_FLUSHED``.

An entry is freed at the end of a cycle in which:

* a fill beat hits it (the first matching beat consumes it, poisoned or not, and this is not counted),
* its age expires: ages count ticks of a timer that ticks once every 16 cycles from reset, and an entry expires at the (A + 1)-th tick after its allocation or last merge, where A is ``tracker_age`` / 16 rounded down, so it is live for between 16 A + 1 and 16 A + 16 cycles,
* a flush is in progress and it carries a continuation,
* its context tag or privilege differs from the current ones, or its tag is invalidated.

Entries with a friendly trigger survive a flush.
An entry allocated for a request accepted at edge a matches fill beats sampled at edges a+1 to a+L, where L is between 16 A + 1 and 16 A + 16 and depends on the phase of the timer (1,025 to 1,040 at the reset value).

Flush, context and privilege
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A flush discards every chain start, chain, fork, candidate, queued entry and hop continuation, and aborts the tree.
A change of context tag or privilege discards the work of the old context or privilege in the same way.
The current context tag and privilege are those that the last valid lane of a commit cycle leaves, and work is discarded when they differ from those of the cycle before.
Records of one cycle that change the privilege or context tag and change it back, such as a trap and its return, therefore abort the tree and discard nothing else.
A trap aborts the tree only.
The tables, the source predictor and the histogram survive every event, except that a reallocated context tag invalidates their entries of that tag.
The recent-line filter holds only hashes and survives every event, a reallocated context tag included, so an entry of the new address space whose hash equals that of a line issued under the old one still hits the filter in its probe cycle until that filter entry is replaced.
Each discarded item is counted ``EV_FLUSHED`` once.

Correctness rules
~~~~~~~~~~~~~~~~~

These hold at the ports in every case:

* no request is issued for an address that is not canonical, outside the enabled windows, derived from a poisoned beat, of another ASID or privilege than the current, or whose probe missed or faulted;
* every chain ends within 13 operations, and the commit port is never back-pressured;
* the queue never holds one physical line twice, and no line is presented twice while it is in flight.

Timing
------

Fill-to-request latency
~~~~~~~~~~~~~~~~~~~~~~~

Edge 0 is the rising edge that samples the fill beat.
The latency is the number N of the edge after which ``cpf_l1_req_valid_s12`` is first high with the resulting request, so the request is visible in cycle N and first sampled at edge N+1.
It is measured with an empty queue, idle chain contexts, a DTLB that is ready and hits with its response one cycle after the probe, and ``l1_cpf_req_ready_s12`` high.
For a three-operation chain (two operations and the address add of the target load) the latency is 12 for each of the three trigger kinds.
A start that waits in the start queue adds one cycle for the entry read plus its time in the queue.

Settle delays
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - cause, sampled at edge t
     - in force
   * - flush, change of context tag, or privilege change
     - from cycle t+1 throughout the block. The presented request of the old context is cancelled at every edge from t+2, and a request accepted at edge t+1 or earlier was issued. At edge t+1 a demand beat that hits no tracker entry starts nothing and counts ``EV_FLUSHED`` (``EV_CONTEXT`` when it carries the new ASID or privilege) whether or not an entry matches it, and a prefetch beat that hits no tracker entry counts nothing. Beats from edge t+2 are judged against the new context
   * - committed write that changes a predicted base register
     - the source-predictor entry loses confidence at edge t+2, so chains of fill beats sampled at edge t+1 or later never use the old value, while chains of earlier beats can still produce requests with it
   * - demand access that ends an epoch
     - commit records sampled from edge t+51 are matched against the new candidates, and fill beats sampled from edge t+52 see the alias marks of the new epoch. A record sampled after the scan of the last sample entry and before edge t+51 may be matched against either the old or the new candidates, and both outcomes are correct
   * - committed load that aliases a candidate
     - the correlation table marks come from a queue that sends one a cycle, the earliest at edge t+4, so fill beats sampled from edge t+4 can see it
   * - APB write completed in cycle t
     - decisions from cycle t+1
   * - feedback event or pressure level
     - cycle t+1, except the load usefulness counters and the early counters of the correlation table, whose timing is given with them

Same-cycle collisions
---------------------

.. list-table::
   :header-rows: 1

   * - what meets
     - outcome
   * - two commit lanes write one register
     - the higher lane wins
   * - context-switch records of one cycle that miss the ASID map
     - all take one newly allocated tag, which keeps the ASID of the highest of them
   * - a candidate table rewrite at selection and an alias mark or use decrement
     - the rewrite wins, and the alias mark is still sent to the correlation table
   * - a tag learn, an alias mark and a use decrement on one candidate
     - all apply
   * - a candidate table rewrite at selection and a PC tag learned in that cycle by a candidate that the rewrite keeps
     - the kept candidate keeps the tag. A tag learned by a candidate that the rewrite drops is lost with it
   * - a fill lookup and a detector write on one table entry
     - the lookup sees the old contents
   * - a chain's table read and an edge write on one table entry
     - the read sees the contents from before the write. The cycle of an edge write is not visible at the ports and is bounded only by the detector's idle bound (see Detection), so a chain that runs before that bound can follow either contents
   * - a fill lookup and a confidence verdict for one entry
     - the lookup sees the confidence from before the verdict, and both apply. A verdict reaches the table through the verdict FIFO, so the ports give only its earliest cycle (see Late verdicts)
   * - an edge write that hits an entry, and a verdict, late verdict, early-counter event, alias mark or probation count for it
     - all apply
   * - an edge write that allocates over an entry, and a verdict, late verdict, early-counter event, alias mark or probation count for the old owner
     - the allocation wins. The cycle of the allocation is not visible at the ports and is bounded only by the detector's idle bound (see Detection), so an early-counter event for the entry's index sampled between the closing record and that bound may be cleared by the allocation or counted for the new owner, and every counter value between those outcomes is correct. An allocation into an invalid way leaves the same choice, because the event is then ignored or counted for the new owner
   * - an edge write that allocates in a set and a confidence verdict for a way of that set
     - the victim is ranked by the confidences from before the verdict. The ports show neither cycle, only the bounds given in Detection and Late verdicts
   * - a confidence verdict, a late verdict, an early-counter event and an alias mark for one entry
     - all apply
   * - a confidence or late verdict or an early-counter event for an entry that is invalid or whose context tag is invalidated in that cycle
     - the verdict or event is ignored
   * - an edge write whose context tag is invalidated in that cycle
     - the edge is dropped and counted ``EV_FLUSHED``
   * - both fill lookups hit one zero-confidence entry
     - the demand lookup is counted first and the tracker lookup sees the count after it
   * - a consumer commit and a source-predictor allocation of one entry
     - the allocation wins
   * - a source-predictor allocation and an invalidate of a context tag
     - an allocation of the invalidated tag leaves its entry invalid, and an allocation of another tag over an entry of the invalidated tag takes the entry
   * - a chain's source-predictor read and an allocation or consumer update of that entry
     - the read sees the entry from before the update. The cycle of the read is not visible at the ports, so only bounds are given: a consumer update takes effect at the edge given for a committed write in Settle delays, and an allocation within the detector's idle bound (see Detection)
   * - an edge write to a root entry after a demand lookup and before its chain's first step
     - the chain follows the slots read by the lookup, unless its start waited in the start queue and reread the entry
   * - an issued request and a track-only entry both allocating the tracker
     - the issued request goes first
   * - a fill hit on a tracker entry and its age-out or flush
     - the fill hit wins
   * - both demand lanes access one line, or one cPC
     - each access acts on its own, as the rules for two lanes of the sample table, the baseline engines, the shadow filter and the demand-line filter state
   * - a fill beat and a demand access of one line
     - they act independently, because the fill path sees physical lines and the demand port virtual ones, and their events of one cPC go to one sample-table entry
   * - a sample-table allocation over the entry that the selection scans in that cycle
     - the old owner is judged and halved, and the new entry starts with the counts of its events, not halved
   * - a stride, stream or spatial allocation whose round-robin pointer names an entry that the other lane hits
     - the allocation takes the next entry in pointer order that the other lane does not hit, and the pointer moves past that entry
   * - a tree trigger and an event record in one commit cycle
     - lane order decides. When the first trigger of the cycle lies below the event record, the tree it opens is aborted by the record (``EV_TREE_ABORT``). When it lies above the record, its tree opens after the record, under the context and privilege that the record leaves
   * - a fill beat sampled at the edge that samples a flush, context switch or privilege change
     - the beat consumes a matching tracker entry and makes its demand lookup, but every start it would give is discarded. A beat sampled one edge later also consumes its tracker entry but makes no demand lookup (see Settle delays)
   * - an L1 and an L2 used event of one requester
     - both are counted, so the used count rises by two
   * - two chain contexts offer candidates for one line
     - which of them the arbiter grants first is free, because it depends on how the contexts share the table ports, and the later one meets the earlier one at insertion like any duplicate (see Queue, translation and issue)
   * - a candidate at insertion and an entry freed in that cycle
     - the freed entry is free from the next cycle, so a queue that was full at the start of the cycle refuses the candidate (``EV_QUEUE_FULL``)
   * - a hop candidate that attaches to an untranslated entry in the cycle in which that entry's response passes its checks
     - both take effect. The entry is ready from the next cycle, holds the continuation at L1 and is no longer demanded
   * - a demanded entry whose response passes its checks
     - the entry is ready only from the next cycle, which is the first cycle in which it can be dropped ``EV_LATE``
   * - a tracker allocation and a fill hit, age-out or drop of the live entry of its line
     - the allocation does not merge into that entry, which is freed, and takes an entry that was free at the start of the cycle, or is refused (``EV_TRACKER_FULL``)
   * - an APB read of an event counter and an increment of it
     - the read returns the count at the start of the setup cycle, without the increments of that cycle
   * - a counter clear and an increment
     - the clear wins, and the increments reported in that cycle are lost
