Correlation detector
====================

The correlation detector (``cpf_corr_detector``) watches the committed instruction stream for the
loads that consume the value of a producer candidate. When a trigger load commits, it builds a
dependency tree rooted at that load over at most 128 committed instructions and then writes every
root-to-target edge of the tree into the correlation table. The unit contains the 64-record
detector FIFO (``cpf_detector_fifo``), the node table with its produce map and the four-wide drain
pipeline (``cpf_detector_build``), and the path walk (``cpf_detector_walk``). Only one tree is
handled at a time.

Opening a tree
--------------

A lane is a trigger when it is an instruction record with ``producer`` set and ``op`` equal to
``OP_LOAD``. A trigger opens a tree when the detector is idle at the start of the cycle and both
``regs_all_cfg.enable`` and ``regs_all_cfg.engine_enable[ENGINE_CORR]`` are set. Only the first
trigger lane of that cycle opens the tree, and the lanes after it in the same cycle already belong
to the tree. ``detector_sample_use_valid_s3`` is asserted in the next cycle with the root lane's
``cand_idx``.

The root becomes node 0. Its key is the lane's ``cpc``, ``pctag``, ``ctx`` and ``priv``, and its
producer attributes are the lane's ``width``, ``sign``, ``friendly`` and ``level``. The produce map
is cleared except for the root's ``rd``.

The window
----------

The window holds 128 instructions: the root and the 127 instruction records that follow it in
lane order, counting records that are not written to the FIFO. A record is written to the FIFO only when it can affect
the tree, that is when ``op`` is not ``OP_NONE`` or ``rd_write`` is set. The FIFO accepts up to
``COMMIT_WIDTH`` records a cycle, packed in lane order.

The window also ends at the first lane inside it that is an event record (``kind`` other than
``REC_INSN``) or whose ``ctx`` or ``priv`` differs from the root's. Such a lane marks the tree for
abort. The abort is decided after every record ahead of the lane has been processed, because a
tree that closed earlier in program order is still recorded.

Building the tree
-----------------

The drain pipeline takes up to ``DETECT_WIDTH`` (4) records a cycle from the FIFO head and decides
each record in program order. A record becomes a child node when all of the following hold:

* it is a load (``OP_LOAD`` or ``OP_FP_LOAD``, address in rs1) or one of ``OP_ADD`` to ``OP_XOR``,
  in register, immediate or W form,
* at least one of its register sources maps to a node, where only rs1 is a source for loads and
  immediate forms,
* when both sources map to nodes, they map to the same node,
* the node table is not yet full.

Register fields are taken as zero when their ``rs1_used``, ``rs2_used`` or ``rd_write`` flag is
clear, and x0 never maps to a node. The operand fields of the child follow the table below.

.. list-table:: Child operand
   :header-rows: 1

   * - Case
     - ``operand``
     - ``chain_second``
     - ``imm``
   * - load, or immediate form
     - ``OPERAND_IMM``
     - 0
     - the record's ``imm``
   * - both sources map to the same node
     - ``OPERAND_CHAIN``
     - 0
     - 0
   * - rs1 maps, rs2 is x0
     - ``OPERAND_IMM``
     - 0
     - 0
   * - rs1 maps, rs2 is another register
     - ``OPERAND_PREDICTED`` (register rs2)
     - 0
     - 0
   * - rs2 maps, rs1 is x0
     - ``OPERAND_IMM``
     - 1
     - 0
   * - rs2 maps, rs1 is another register
     - ``OPERAND_PREDICTED`` (register rs1)
     - 1
     - 0

A child's parent is the node its chain source maps to. A child writes its ``rd`` into the produce
map. A record that writes ``rd`` and does not become a child clears the map entry of ``rd``, so an
overwritten register never links a later consumer to a stale producer. A floating-point load never
writes the map and ends its path. A load child whose lane had ``target`` set is a target.

The tree closes when the window ends, when the ``NODE_ENTRIES``-th node (root included) is inserted,
or when the FIFO drops a record. A full node table discards every later record of the window and
the FIFO contents.

FIFO overflow
-------------

When the records of one cycle do not fit in the FIFO, the records that fit are written, and the
first record that does not fit and every later record of the window that would be written are
dropped and counted ``EV_COMMIT_DROP``. The tree closes at the last accepted record and is
recorded. Space is taken from the FIFO occupancy at the start of the cycle, so at least 64 records
of the tree are accepted before the first drop. A window of 128 records that all reach the FIFO at
eight a cycle overflows by about twelve records.

FIFO banks
----------

The FIFO is split into ``COMMIT_WIDTH`` banks of 64 / ``COMMIT_WIDTH`` rows (eight banks of eight
rows by default). Slot s of the circular order is placed in bank s mod ``COMMIT_WIDTH`` at row
s / ``COMMIT_WIDTH``. The records written in one cycle take consecutive slots, and the four records
read at the head are consecutive too, so every bank sees at most one write and one read a cycle.

A written lane goes to the bank given by the low pointer bits plus its rank among the offered
lanes. A bank below the low bits of the write pointer writes the next row, and the others write the
row of the pointer. The read side uses the same rule with the read pointer, and the four head
records are rotated from the banks starting at the read pointer's bank. The write decode therefore
grows with the number of banks instead of the number of slots, and each head record is one
eight-way bank select after a row select.

Recording
---------

Each node keeps an ancestor mask with one bit per node. When a target is inserted, its mask and
its own bit are added to the marked set. After the close, the walk scans the marked set from node 1
upwards, one node a cycle, and writes the edge from each marked node's parent to that node. The
root is never a successor. Edges therefore appear in the program order of their successor
instructions.

.. list-table:: Edge fields
   :header-rows: 1

   * - Field
     - Value
   * - ``key.cpc``, ``key.pctag``
     - the parent node's lane ``cpc`` and ``pctag``
   * - ``key.ctx``, ``key.priv``
     - the root lane's ``ctx`` and ``priv``
   * - ``producer.is_load``
     - 1 when the parent is an ``OP_LOAD`` node
   * - ``producer.width``, ``producer.sign``
     - the parent's lane ``width`` and ``sign``
   * - ``producer.friendly``, ``producer.level``
     - the parent's lane ``friendly`` and ``level`` when ``cand_hit`` was set, else 0 and
       ``LEVEL_L1``, and for the root its lane fields as given
   * - ``succ.cpc``, ``succ.pctag``, ``succ.op``, ``succ.word_form``, ``succ.width``,
       ``succ.sign``
     - the successor's lane fields
   * - ``succ.operand``, ``succ.chain_second``, ``succ.imm``
     - from the child operand table
   * - ``succ.target``
     - 1 when the successor is a target
   * - ``succ.sp_idx``
     - 0, the index is presented beside the edge

An edge with a predicted operand asserts ``detector_sp_alloc_valid_s4`` in the same cycle, with
the successor's ``cpc`` and ``pctag``, the predicted register and the root's ``ctx``. The walk
presents the same key on ``detector_sp_lookup_key_s3`` in the cycle before, while it builds the
edge, and otherwise repeats the key of ``detector_sp_alloc_key_s4``, so the source predictor can
register its key compare and its index starts from flops. The index goes to the table on a bus
of its own (``detector_table_sp_index_s4``), ``sp_detector_alloc_index_s4`` for an edge with a
predicted operand and 0 otherwise, and the edge itself comes from flops. The table searches for
the edge's key early in the cycle but needs the index only for the slot it writes, and on one
bus the index that passes through the detector would set the timing of the key. The first edge
is presented two cycles after recording starts, and the last no more than ``NODE_ENTRIES`` cycles
after it. ``EV_TREE_RECORDED`` is counted once per recorded tree, including a tree with no target.

Pipeline
--------

.. list-table:: Detector stages
   :header-rows: 1

   * - Stage
     - Work
   * - s2
     - lane classes, root pick, window membership and abort detection by prefix counts over the
       lanes
   * - s3
     - FIFO bank of each written lane by its rank, accept or drop, FIFO write, candidate use,
       root node registered
   * - d0
     - up to four records read from the FIFO head
   * - d1
     - produce map read for rs1 and rs2, writer search among the earlier records of the group and
       the group in d2
   * - d2
     - node decision in lane order, node numbers, node table and produce map write
   * - d3
     - ancestor masks in lane order, marked set update
   * - w0
     - lowest pending marked node picked, child node read
   * - w1
     - parent node read, edge and allocation key built
   * - s4
     - edge and source-predictor allocation presented

Four records drained in one cycle can depend on each other. Stage d1 reads the produce map as it
stands and records, for every source, whether an earlier record of its own group or a record of
the group in d2 writes that register. Stage d2 then takes the outcome of an earlier record of the
group from the same cycle, the outcome of the group ahead from its registered result, and the
map value otherwise. The d2 decision is a chain of four small steps with no table lookup, so
the drain sustains four records every cycle whatever the dependences are. Ancestor masks are built
one stage later in the same way, from the node table or from a parent inserted in the same group.

Storage
-------

.. list-table:: Detector storage
   :header-rows: 1

   * - Structure
     - Fields (bits)
     - Entries
     - Bits
     - Bytes
   * - detector FIFO
     - op 4, imm_form 1, word_form 1, width 2, sign 1, rd 5, rs1 5, operand 12, cpc 10,
       pctag 6, target 1, friendly 1, level 1 (50)
     - 64
     - 3,200
     - 400
   * - node table
     - valid 1, cpc 10, pctag 6, op 4, word_form 1, operand 2, chain_second 1, imm 12, width 2,
       sign 1, target 1, friendly 1, level 1, parent 5, ancestor mask ``NODE_ENTRIES``
       (48 + ``NODE_ENTRIES``)
     - ``NODE_ENTRIES``
     - 1,024 at 16 nodes
     - 128
   * - produce map
     - valid 1, node 5
     - 31
     - 186
     - 23.25
   * - marked set, node count, full flag
     - ``NODE_ENTRIES`` + 5 + 1
     - 1
     - 22 at 16 nodes
     - 2.75

A FIFO record keeps one ``operand`` field, which holds rs2 for a register-register operation and
the immediate for every other record. The drain reads no immediate of a register-register
operation and no rs2 of any other record, so it sees the same tree as from the full record.

The node table takes 448 bits at 8 nodes and 2,560 bits at 32 nodes. For a predicted operand the
node's ``imm`` field holds the register index. The FIFO pointers and count (19 bits), the tree
state and the pipeline registers of stages s3 to s4 are counted with the pipeline registers.

Same-cycle rules
----------------

* A trigger in a cycle in which the detector is not idle at the start of the cycle, or after the
  root lane, is counted ``EV_TRIGGER_BUSY`` and ignored. The first cycle in which a new tree can
  open is the cycle in which the previous tree's ``EV_TREE_RECORDED`` or ``EV_TREE_ABORT`` is
  presented on ``detector_regs_events``.
* An event record in the root's cycle but ahead of the root lane has no effect on the tree.
* ``ingest_all_control_s2.invalidate`` with ``invalidate_ctx`` equal to the tree's ``ctx`` aborts
  the tree at once, in any cycle after the opening cycle until the tree's outcome is reported. An
  edge presented in the same cycle as that invalidate is still presented, and the correlation
  table's own rule for an invalidate and a write in one cycle applies to it.
* The per-cycle ``flush``, ``trap``, ``context_switch`` and ``priv_change`` pulses are not used,
  because the lanes give the position of every event.

Events
------

.. list-table:: Detector events
   :header-rows: 1

   * - Code
     - Counted when
   * - ``EV_COMMIT_DROP``
     - a record of the window that would be written finds no FIFO space, or follows such a record
   * - ``EV_TRIGGER_BUSY``
     - a trigger lane arrives while a tree is open, closing or recording, or after the root lane
       of its own cycle
   * - ``EV_TREE_ABORT``
     - a tree is discarded by an event or mismatched lane inside its open window, or by an
       invalidate of its context tag
   * - ``EV_TREE_RECORDED``
     - a tree finishes recording
   * - ``EV_EDGE_WRITTEN``
     - an edge is presented, counted one cycle later

Counts are registered, so every event appears on ``detector_regs_events`` one cycle after its
cause. A trigger that arrives while the engine is disabled is neither opened nor counted, also
when the engine is disabled with a tree still open.

A busy trigger leaves its candidate's use count alone, so it costs no tree of that candidate. The
count grows with the time a tree stays open, which is mostly the time the core takes to commit the
128 instructions of the window. On a pointer-chasing loop at low IPC nearly every trigger load
that is not a root is counted, for example about 27 for every recorded tree on linked_list.
