Chain executor
==============

The chain executor (``cpf_chain_executor``) turns a producer value into prefetch addresses by
following correlation-table entries. It contains an eight-entry start queue, four chain contexts
and a round-robin arbiter for the two correlation-table lookup ports. Each context has its own
two-stage 64-bit ALU and its own lane to the arbiter, so four chains run at once. The submodules
are ``cpf_executor_start_queue``, ``cpf_executor_context`` and ``cpf_executor_alu``.

Operation
---------

A start is accepted when ``executor_extractor_start_ready_s2`` is high and the start belongs to the
current context and privilege. Ready is a flop that is set while at least one queue entry is free
after the pushes and pops of the cycle before, and only the extractor pushes into the queue, so an
accepted start is never refused.

Each context holds at most one fork in its own fork register. The intake hands one start a cycle
to the lowest idle context, in this order: the waiting fork of the lowest-numbered context, the
queue head, and the arriving start, which passes the queue only when the queue is empty and no
fork waits. The intake competes with the contexts for a lookup port, and the context is loaded in
the cycle its port is granted. What the intake reads depends on where the start comes from:

* An arriving start that finds the queue empty carries the root entry's slots (``slot_valid``).
  The intake chooses the slot, looks up that successor's own entry by key, and the context runs
  EXEC1 of the first operation in the same cycle. The root entry is not read again. The lookup
  of an arriving start comes from the extractor in its own register beside the start
  (``extractor_executor_start_lookup_s2``), so the slot select is made before the start crosses
  to the executor.
* A start taken from the queue or a fork register has no slots, because neither stores them. The
  intake reads its entry by index with the full key checked, and the context enters EXEC1 in the
  next cycle. A fork takes the slot it was made for.

An arriving start with ``slot_valid`` low takes the second path without a queue cycle.

Each operation then takes two cycles in the context.

.. list-table:: Context pipeline
   :header-rows: 1

   * - State
     - Work
   * - Intake
     - entry read by index (queued starts), slot choice, budget split. A start with carried slots
       does its EXEC1 work in this cycle
   * - EXEC1
     - operand select (immediate, chain value or source predictor), ALU stage 1 (subtrahend
       inversion, shift decode), lookup of the successor's own entry by key
   * - EXEC2
     - ALU stage 2 (64-bit add, logic ops, shifts, W-form sign extension), then either a
       candidate for a load successor or the next EXEC1 with the slot chosen from the entry read
       in EXEC1

A context in EXEC1 that needs a lookup waits until a port is granted. The lookup is skipped for a
floating-point load successor, for an integer load successor of an L2 path, and when no budget
would remain after the operation.

The port grant, the table search and the use of its answer by the granted context fall in one
cycle, so the grant is kept shallow. Each requester's grant and port are taken from the requests
ahead of it in round-robin order, through a multiplexer of constant masks on the decoded pointer,
and the lookup keys are steered onto the ports by an AND-OR tree on the grants. The grants are
worked out twice, with and without an intake request, and the intake request picks one of the
two, so the arriving start's valid passes a single select on its way to the ports. The start
queue presents its head from a register of its own, loaded with the next head in the cycle of a
pop or a push into an emptied queue, so no read by the head pointer sits in front of the port
steering. The port requests
read their own copies of the idle and EXEC1 states, because the state register also drives every
operand select and its buffer tree would otherwise sit in front of the grant. The source
predictor entry is selected through a third copy of the idle state for the same reason, since
the entry enters the operand select of the same cycle. Whether a
context in EXEC1 asks for a port is a flag loaded together with the budget, successor and level
registers, so no budget compare sits in front of the grant. The intake loads a context's path
registers on the grant alone. A start whose entry misses leaves the context in
IDLE, where these registers are not read.

The ALU stage register loads in every cycle in which the context is not in EXEC2, from the path
registers or, in IDLE, from the start and its carried slots. Its enable therefore depends on
neither the port grant nor the context check, and EXEC2 reads it only after a stage-1 step.
Stage 1 only selects and registers the two operands, and the whole add is made in stage 2. The
operand of a start with carried slots can be a source prediction selected by that start in its
arrival cycle, and an add behind that select did not fit in the cycle with the wire from the
extractor.

The slot with the higher counter continues, and slot 0 wins a tie. The context does not compare
the counters itself. A chain result brings the choice and that slot's successor in ``choice``,
computed in the table for every entry before its read, and a start with carried slots brings it
in ``second``, so the answer of the table and the arriving start reach the context's registers
and the source predictor index through selects only. A fork still takes the slot it names from
the slots of the entry. The operand fields follow the successor slot. ``OPERAND_IMM`` uses the sign-extended 12-bit immediate, or ``imm[5:0]`` as the
shift amount for shifts (``imm[4:0]`` for W forms). ``OPERAND_CHAIN`` uses the chain value for both
operands. ``OPERAND_PREDICTED`` takes the source predictor entry at ``succ.sp_idx`` from the
entries that the predictor presents (``sp_executor_prediction_s3``), and the context compares the
entry's owner (``sp_executor_owner_s3``) with the consumer's key (``succ.cpc``, ``succ.pctag``
and the path's context tag). The operand is confident only when the entry is confident and
belongs to that consumer, so an edge whose entry has since been reallocated to another consumer
ends its path, as does an entry that is not confident. When ``chain_second``
is set the chain value is the second operand (subtrahend or shift amount). A load successor
always computes the chain value plus the sign-extended immediate.

Budget
------

Every trigger has 13 units. Every operation costs one unit, including the address add of a load
successor. An entry with two live slots forks: of the ``R`` units left before the successor
operation, ``floor(R/2)`` go to the fork and the rest stay with the context. The fork is written
into the context's fork register with the chain value, the entry index and the slot it must take,
and ``slot_valid`` low. It re-reads the entry by index and never forks again at that entry. A fork
made while the register still holds an earlier fork that the intake does not take in that cycle
is dropped and counted ``EV_START_FULL``. Waiting instead could deadlock four busy contexts that
all hold a fork. When
``floor(R/2)`` is zero no fork is made. A load successor carries a hop continuation when the path is at level L1, its own
producer entry exists and at least one unit is left after its address add, and ``hop.budget`` is
that remainder. A continuation is only followed from a snooped L1 fill, and an L2 request is not
snooped, so the candidates of an L2 path never carry one. Nothing is counted for this, because
no work is lost. Because every split and every hop hands on only what is left, the operations of
one trigger never exceed 13.

Candidates
----------

.. list-table:: Candidate fields
   :header-rows: 1

   * - Field
     - Value
   * - ``addr``
     - chain value plus the load's immediate
   * - ``engine``, ``root_valid``
     - ``ENGINE_CORR``, 1
   * - ``level``, ``probation``, ``root_index``, ``trigger``, ``ctx``, ``priv``
     - from the start that began the trigger
   * - ``late_report``
     - from the start of the path, so set only on the path of a demand start (forks clear it)
   * - ``trigger_cpc``
     - cPC of the start that began the trigger (forks keep it)
   * - ``hop``
     - successor entry index, its cPC and PC tag, ``addr[5:0]``, the load's width and sign, units
       left (L1 paths only)
   * - ``friendly_valid``
     - 0

A candidate stays on its lane until the arbiter takes it. A context whose lane is still occupied
waits in EXEC2 before it writes another candidate.

Fill-to-request latency
-----------------------

The table counts cycles for a three-operation chain (two ALU operations and the address add of
the target load) with idle contexts, an empty start queue and a free lookup port. Cycle 0 is the
cycle in which the fill beat is registered at the port. Demand, hop and friendly-producer beats
take the same cycles.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - beat registered
   * - 1
     - port 0 root lookup or tracker match, verdicts registered
   * - 2
     - port 1 read by index for a tracker hit, word select, start register loaded
   * - 3
     - start presented, intake with carried slots, operation 1 EXEC1 and successor lookup
   * - 4
     - operation 1 EXEC2
   * - 5
     - operation 2 EXEC1
   * - 6
     - operation 2 EXEC2
   * - 7
     - operation 3 EXEC1 (address add)
   * - 8
     - operation 3 EXEC2, candidate register loaded
   * - 9
     - candidate valid to the arbiter
   * - 10, 11
     - arbiter and queue
   * - 12
     - request valid

The arbiter and queue take three cycles from a valid candidate to a valid request with a DTLB
hit, so every trigger kind yields its request in cycle 12. A start that waits in the start queue,
or arrives with ``slot_valid`` low, adds one cycle for the root read plus its time in the queue.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Structure
     - Fields (bits)
     - Bits
   * - Start queue, 8 entries and the head register
     - value 64, index 7, cPC 10, PC tag 6, budget 4, level 1, probation 1, trigger 2, late
       report 1 (96), plus ctx 3 and priv 2 for the whole queue
     - 869
   * - Path state, 4 contexts
     - value 64, budget 4, ctx 3, priv 2, level 1, probation 1, root index 7, root cPC 10,
       trigger 2, late report 1, successor 43, state 2
     - 560
   * - Fork register, 4 contexts
     - valid 1, value 64, index 7, cPC 10, PC tag 6, budget 4, ctx 3, priv 2, level 1,
       probation 1, root index 7, trigger 2, slot 1, root cPC 10
     - 476
   * - Successor entry read, 4 contexts
     - hit 1, index 7, load flag 1, live 1, chosen successor 43, fork flag 1, fork slot 1
     - 220
   * - ALU stage register, 4 contexts
     - kind 2, logic operation 2, word 1, operands 128, carry 1, shift 2, amount 6
     - 568
   * - Candidate lane, 4 contexts
     - valid 1, candidate 167
     - 672
   * - Event flag register
     - queue clear count 4, fork drops 4, flushed 12, table miss 4, budget 8, unconfident 4
     - 36
   * - Event count register, 5 codes
     - count 8
     - 40

The queue drops the slots of every start. It keeps no root index, because only the extractor
pushes and each of its starts begins at its root entry, so the root index is the entry index. It
holds one context tag and privilege, those of the last start pushed, because a start is accepted
only under the current ones and a change empties the queue. A fork keeps no late report, which
forks always clear. The queue with its head register, the fork registers and the path state come to 1,905 bits
(238.1 bytes). The entry-read, ALU, lane and event
registers are pipeline registers and add 1,536 bits (192 bytes). The idle and EXEC1 copies of
the state (2 bits a context) repeat the state register and are not counted.

Collisions and ordering
-----------------------

* Two lookup ports serve five requesters (four contexts and the intake) in round-robin order from
  a pointer that moves past the last grant, so no requester waits more than two cycles.
* A fork is written into the fork register in the cycle it is made and can be taken by the
  intake from the next cycle. A fork register whose fork is taken in a cycle can take a new fork
  in the same cycle.
* Only the extractor pushes into the queue, one start a cycle.
* The queue holds work of one context tag and privilege only. When a non-empty queue's tag or
  privilege differs from the current ones, or a flush is signalled, every stored entry is dropped and counted
  ``EV_FLUSHED``. A start accepted in that cycle is written to the emptied queue, because an
  accepted start belongs to the current context and privilege, so it waits one cycle in the queue
  before the intake takes it. A fork register of another context or privilege is dropped and
  counted on its own.
* Only one context is loaded per cycle.
* The contexts and the intake ask for a lookup port before the context and privilege check, which
  only gates what the grant starts. A path or start that is dropped in a cycle can therefore take a
  port in that cycle, and the port's result is ignored. A live path carries the context and
  privilege of the cycle before, so this happens only in the cycle of a flush or a change, when a
  start of the new context may wait one cycle longer.
* A lookup that meets a table write to the same entry sees the old contents, as the table defines.
* A start with carried slots follows the slots as the extractor read them. An edge write to the
  root entry between the extractor's read and the intake is not seen by that start, while a
  start that waited in the queue sees it.

Drops
-----

.. list-table::
   :header-rows: 1

   * - Event
     - Counted when
   * - ``EV_TABLE_MISS``
     - the start's entry misses or has no live slot (or the forced slot is empty), or a non-load
       successor's entry misses or has no live slot
   * - ``EV_BUDGET``
     - a non-load successor is reached with one unit left, a fork is skipped for lack of budget,
       a start arrives with zero budget, or a load candidate leaves with no units left
   * - ``EV_SOURCE_UNCONFIDENT``
     - a predicted operand is read while its source-predictor entry is not confident or belongs
       to another consumer
   * - ``EV_FLUSHED``
     - a queue entry, a context, a waiting fork or a waiting candidate whose context or privilege
       differs from the current one, or any of them on a flush
   * - ``EV_START_FULL``
     - a fork made while its context's fork register holds a live earlier fork that the intake
       does not take in that cycle

A start presented with another context or privilege, or during a flush, is never accepted. The
extractor drops it and counts it. The event flags of a cycle, one per context and cause of a
path end, are registered, summed and
registered again, added to the carried counts in the next cycle and presented from a register
after that, so an event reaches ``executor_regs_events`` three cycles after it occurs. A code with more than 15 in one cycle carries
the rest into later cycles.

Unit testbench
--------------

The executor has its own testbench (``make test-unit_executor SEED=n``). It drives starts with
a held valid and the lookup of each start's chosen successor beside it, answers the lookup ports from a table model in the same cycle, presents the source
predictor entries from its model, and applies random back-pressure on the four arbiter lanes. A reference model follows
every start through the table and predicts its candidates and its operation count.

Accepted candidates are compared with the model as multisets, together with the number of
operations. A fork that its context drops is run through the model in the cycle of the drop, and its
candidates and operations are taken out of the expectation. The number of dropped forks must
equal the ``EV_START_FULL`` total, and a refused start is an error.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``alu_extremes``
     - every operation, W form and operand source on extreme values
   * - ``self_feeding_chain``
     - a load feeding its own address runs hop by hop to exactly 13 requests
   * - ``latency``
     - cycles from the start to the candidate, for a re-read and a carried-slot start
   * - ``source_owner``
     - a predicted operand is used only by its owning consumer and context
   * - ``l2_no_hop``
     - an L2 chain makes one lookup and carries no continuation
   * - ``random_forks``
     - random tables with forks, self loops and predicted operands, serial and back to back,
       at 100, 40 and 10 percent lane ready
   * - ``full_queue``
     - a full start queue with all four contexts busy and both lookup ports used
   * - ``flush``, ``context_switch``
     - nothing of the old context survives the event, and the executor runs normally after it
   * - ``reset_midflight``
     - reset with work in every stage
   * - ``clear_with_start``
     - a start of the new context accepted in the cycle the queue is cleared of the old one is
       kept, and ``EV_FLUSHED`` counts every start of the old context held in lanes, contexts and
       the queue
