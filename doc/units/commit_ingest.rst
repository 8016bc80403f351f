Commit ingest
=============

The commit ingest (``cpf_commit_ingest``) takes up to COMMIT_WIDTH retired
records every cycle and broadcasts them, classified and tagged, to every unit
on the commit side. The port has no ready signal and the ingest never stalls.
Each record is registered, decoded and matched against the candidate table in
one stage, and the classified lanes leave from flops two cycles after the
records arrive. The ingest also owns the ASID map that turns 16-bit ASIDs into
3-bit context tags, the current privilege, and the committed value of every
writable integer register.

The unit is built from four submodules.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``cpf_ingest_decode``
     - RV64 classifier for one lane, instantiated COMMIT_WIDTH times
   * - ``cpf_ingest_cand_match``
     - candidate match of every load lane, PC-tag learning and alias marking
   * - ``cpf_ingest_context``
     - ASID map, context tag of every lane, privilege and event pulses
   * - ``cpf_ingest_regfile``
     - committed values of x1 to x31

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - s0
     - The PC of every lane is folded into its cPC and PC tag. The folded
       record is captured in the s1 flops of lanes with valid set.
   * - s1
     - Each lane is decoded. Load lanes are matched against the candidate
       table. Context-switch records are looked up in the ASID map and a
       victim is chosen. Every lane receives its context tag. Privilege steps
       and event kinds are collected. Each lane's instruction flag, cPC, PC
       tag and context tag go to the source predictor
       (``ingest_sp_insn_s1``, ``ingest_sp_consumer_s1``), which compares them
       with its entries a cycle ahead of the lane. The control word of the
       next cycle goes to the arbiter (``ingest_arbiter_control_s1``) and to
       the prefetch queue (``ingest_queue_control_s1``), and each registers
       its own copy.
   * - s2
     - ``ingest_all_lane_s2`` and ``ingest_all_control_s2`` are presented
       from flops, with ``ingest_sample_tag_learn_s2``,
       ``ingest_sample_tag_s2`` and ``ingest_sample_alias_s2``. At the end of
       the cycle the register file takes the writes of the s2 lanes.

A record presented in cycle *t* at the commit port appears in the same lane of
``ingest_all_lane_s2`` in cycle *t* + 2. Lanes must arrive packed from lane 0,
and they leave in the same positions.

Classification
--------------

The register indices of a lane are always taken from the record's ``rd``,
``rs1`` and ``rs2`` fields. The class, the immediate and the choice of which
sources are read come from the instruction word. A write to x0 is not a write,
and x0 is never reported as a source, so ``rd_write``, ``rs1_used`` and
``rs2_used`` are clear for it. Register-register forms carry an immediate of
zero, so an operand read from x0 can be treated as the immediate zero.

.. list-table::
   :header-rows: 1

   * - Instructions
     - ``op``
     - Other fields
   * - lb, lh, lw, ld, lbu, lhu, lwu
     - OP_LOAD
     - width from funct3[1:0], sign set for lb, lh, lw and ld, imm = I-type
       immediate, rs1 used
   * - flh, flw, fld
     - OP_FP_LOAD
     - width half, word or double, sign clear, imm = I-type immediate, rs1
       used, no integer destination
   * - add, sub, sll, srl, sra, and, or, xor
     - OP_ADD to OP_XOR
     - rs1 and rs2 used, imm zero
   * - addw, subw, sllw, srlw, sraw
     - OP_ADD, OP_SUB, OP_SLL, OP_SRL, OP_SRA
     - ``word_form`` set
   * - addi, xori, ori, andi, addiw
     - OP_ADD, OP_XOR, OP_OR, OP_AND
     - ``imm_form`` set (``word_form`` for addiw), imm = I-type immediate
   * - slli, srli, srai
     - OP_SLL, OP_SRL, OP_SRA
     - ``imm_form`` set, imm[5:0] = 6-bit shift amount, imm[11:6] zero
   * - slliw, srliw, sraiw
     - OP_SLL, OP_SRL, OP_SRA
     - ``imm_form`` and ``word_form`` set, imm[4:0] = shift amount, imm[11:5]
       zero
   * - lui, auipc, jal, jalr, slt, sltu, slti, sltiu, M extension, A
       extension, CSR accesses, hypervisor loads, FP compares, FP to integer
       conversions and moves, vsetvl forms, vector moves to an integer
       register, custom opcodes, every other OP, OP-32, OP-IMM and OP-IMM-32
       encoding
     - OP_OTHER
     - ``rd_write`` set unless rd is x0
   * - stores, branches, fences, ecall, ebreak, xRET, wfi, sfence.vma,
       FP operations writing an f register, vector operations, flq and vector
       loads, any word whose low two bits are not 11
     - OP_NONE
     - no integer destination

A shift whose upper immediate bits are not exactly the RV64 pattern (funct6 of
000000 or 010000 for slli, srli and srai, funct7 of 0000000 or 0100000 for the
W forms) is OP_OTHER. This is how the 5-bit shift amount of the W forms is
enforced. Any instruction other than a load whose only destination is x0
becomes OP_NONE. A load to x0 keeps OP_LOAD with ``rd_write`` clear.

Width and sign are zero for everything except loads. Event records (trap,
flush, context switch) are broadcast as OP_NONE, and only their ``valid``,
``kind``, ``ctx`` and ``priv`` fields are meaningful.

Candidate match
---------------

Every lane with OP_LOAD or OP_FP_LOAD compares its cPC with every valid entry
of ``sample_ingest_cand_s1``. When more than one candidate holds the cPC, the
lane reports the lowest index, while tag learning and alias marking run for
every matching candidate.

The candidate state seen by the match is the table from the sample table, with
the ingest's own learn and alias outputs of the previous cycle applied on top,
because the sample table writes them one edge later. A pending update is
forwarded only while the candidate slot is still valid and holds the same cPC.

Within one cycle the lanes are handled in lane order.

* A candidate without a learned tag learns the PC tag of the first matching
  lane. That lane and every later lane with the same tag see the tag as
  learned.
* A matching lane whose PC tag differs from the learned tag (or from the tag
  learned earlier in the same cycle) raises ``ingest_sample_alias_s2`` for the
  candidate. That lane and every later lane see the candidate as alias-marked.

``producer`` is set when the lane is OP_LOAD and the matched candidate is a
target or a friendly producer with a nonzero use count, a matching tag and no
alias mark. ``target`` is set when the candidate is a target with a matching
tag and no alias mark, for integer and floating-point loads alike.
``friendly`` and ``level`` copy the candidate. All ``cand_*`` fields are clear
for lanes that are not loads.

The learn and alias outputs describe the candidate slot as it stood in the
cycle before they are presented. When the sample table reloads a slot at that
edge, it must drop the learn and alias of that slot in the following cycle.

Context, privilege and events
-----------------------------

The ASID map has eight entries, each a valid bit and a 16-bit ASID, with a
pairwise age matrix for least-recently-used replacement. After reset, entry 0
is valid with ASID 0, the current context tag is 0, the current ASID is 0 and
the privilege is M (``PRIV_M``).

The ASID changes only at a context-switch record, and the ASID field of every
other record is ignored. Every context-switch record is looked up in the map
as it stood at the start of the cycle. A hit gives that entry's tag. When one
or more records of the cycle miss, a single victim is chosen:

#. the lowest-numbered invalid entry,
#. otherwise the least recently used valid entry that is neither the current
   context at the start of the cycle nor the hit of another context-switch
   record of the same cycle,
#. otherwise the least recently used valid entry other than the current
   context.

Every missing record of the cycle takes the victim's tag, and the entry keeps
the ASID of the last missing record in lane order. The allocation raises
``invalidate`` with ``invalidate_ctx`` set to the victim, so every table drops
that tag's entries in the same cycle. Only one tag can be invalidated in a
cycle. The current context is never the victim. After a context switch, the
victim (when one was allocated) and then the final context are marked as
most recently used.

The context tag of a lane is the tag of the last context-switch record at or
below it in the same cycle, or the current tag. A context-switch record
carries the tag of its new ASID. The privilege of a lane is the record's own
``priv`` field.

.. list-table::
   :header-rows: 1

   * - Field of ``ingest_all_control_s2``
     - Meaning in the cycle the lanes are presented
   * - ``flush``, ``trap``, ``context_switch``
     - a valid lane of this cycle carries that record kind
   * - ``priv_change``
     - the privilege of a valid lane differs from that of the valid lane
       before it, or for the first lane from the previous cycle's privilege
   * - ``invalidate``, ``invalidate_ctx``
     - the ASID map allocated that tag in this cycle
   * - ``ctx``, ``asid``, ``priv``
     - the current context after the last lane, held when no lane is valid

The order of events within a cycle is the lane order, given by the ``kind`` of
each lane.

Register file
-------------

``ingest_sp_regfile_s2`` holds the committed value of x1 to x31 after every
lane presented in earlier cycles. The lanes presented in the same cycle are
not included, so a consumer forwards within the cycle in lane order. Each
register takes the value of the last lane, in lane order, that writes it. The
register file resets to zero.

Because eight records a cycle are taken with no ready, every bit of the file
selects among eight lane values and its own value in each cycle, and this
write select is most of the unit's logic.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Structure
     - Fields
     - Entries
     - Bits
     - Bytes
   * - committed register file
     - value 64
     - 31
     - 1,984
     - 248
   * - ASID map
     - valid 1, ASID 16
     - 8
     - 136
     - 17
   * - ASID map age matrix
     - one bit per ordered pair
     - 56
     - 56
     - 7
   * - pending candidate updates
     - learn 1, alias 1, tag 6, cPC 10
     - 8
     - 144
     - 18
   * - s1 record
     - valid 1, kind 2, cPC 10, PC tag 6, instruction 32, register indices
       15, value 64, address offset 6, privilege 2, ASID 16
     - COMMIT_WIDTH
     - 154 per lane
     - 154 at width 8
   * - s2 lane
     - ``cpf_lane_t``
     - COMMIT_WIDTH
     - 141 per lane
     - 141 at width 8
   * - control broadcast
     - ``cpf_control_t``
     - 1
     - 29
     - 4

The register file, the ASID map and the control broadcast are reset. The s1
record, the s2 lane data and the candidate tag and cPC flops are not reset,
because nothing reads them before their valid or learn bit is set.

Drops
-----

The ingest drops nothing. Every valid record appears in its lane two cycles
later. Records that the detector cannot keep are counted by the detector.
