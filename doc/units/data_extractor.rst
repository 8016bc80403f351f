Data extractor
==============

The data extractor (``cpf_data_extractor``) picks the producer's value out of every filled line and
hands chain starts to the chain executor. It takes one fill beat every cycle and never stalls the
fill snoop. It also contains the per-PC offset histogram of friendly producers
(``cpf_extractor_histogram``). The word select is ``cpf_extractor_word_select``.

Triggers
--------

Every beat presents its physical line to the tracker. A tracker hit takes precedence over a demand
root of the same beat.

* A demand beat whose ASID and privilege equal the current ones looks up the correlation table by
  cPC, context tag and privilege on port 0. A single hit starts one chain from the bytes at
  ``fill.offset`` with the producer's width and sign, with a budget of 13. The table reports no
  hit for a beat that it holds back by its entry's late counter, and counts that beat
  ``EV_LATE_HELD`` itself.
* A tracker hit whose trigger is a hop continuation (``trigger.kind`` is ``TRACK_HOP``) reads
  ``trigger.index`` on port 1 with the key checked and continues the chain from
  ``detail.hop.offset`` with ``trigger.width``, ``trigger.sign`` and ``detail.hop.budget``.
* A tracker hit whose trigger is a friendly producer reads ``trigger.index`` on port 1 and starts
  one chain, with a budget of 13, at every word set in ``detail.friendly.word_mask``. For a 4-byte producer
  both 32-bit elements of each such word start a chain. Narrower and 8-byte producers use the
  lowest element.

A hit of either port starts nothing when the entry is alias-marked, or has zero confidence and
the lookup is not its probation turn (see Drops).

The start carries the entry index as both ``index`` and ``root_index``, the entry's cPC and PC
tag, the producer's level, the table's probation flag and the trigger kind (``TRIGGER_DEMAND``,
``TRIGGER_HOP`` or ``TRIGGER_BASELINE``). It also carries both successor slots of the entry as
read by the extractor (the port 0 result for a demand beat, the port 1 result for a tracker hit),
with ``slot_valid`` set on every start, and the table's choice of the slot that continues as
``second``. The executor uses them to run the first operation without reading the entry again. A demand start sets ``late_report``, and hop and friendly starts leave it
clear.

The starts of a friendly line are sent to L2 when their entry runs too far ahead. The early
counter of an entry saturates after its friendly requests have been evicted from the L1
unused, and the entry's own early-turn count in the correlation table lets one in 16 of its
early lookups start at the entry's level. Port 1 returns ``early`` when the counter is
saturated and the lookup is not the turn, and a friendly job then sets the level of all its
starts to L2. The chains of an L2 start carry no hop continuation and their requests allocate
no tracker entry, so the turn at L1 is what brings the used or unused feedback that lets the
entry return. In s2 the extractor raises ``extractor_table_friendly_s1`` for a live friendly
job with a nonzero word mask, from its registers and the control word, and the table advances
the entry's count when the job is an early lookup, whether or not the job then finds a line
buffer. Demand and hop jobs never read or change the count. The level select follows the
port 1 read by one multiplexer.

The element is taken from the line at the start offset, little-endian, and extended by width and
sign. Bytes of a misaligned element that lie past the end of the line read as zero.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - beat registered with the ASID and privilege comparison and the current context tag
   * - 1
     - tracker lookup, port 0 root lookup for demand beats, verdicts registered with the line, the
       root entry and the tracker entry
   * - 2
     - port 1 read by index for a tracker hit, job built from the root or the tracker entry, word
       select with width and sign, start register loaded
   * - 3
     - start presented to the executor

A start of either kind is presented in cycle 3. The line, the root entry and the tracker entry are
registered on every beat, and only the two valid bits depend on the lookups, so neither the table
nor the tracker answer drives a register enable. The tracker answer arrives in cycle 1 as a
combinational response, so the read by index on port 1 cannot be issued before cycle 2. The full
fill-to-request count per trigger kind is given in the chain executor section.

Line buffers and the start register
-----------------------------------

A beat gives at most one job in cycle 2, either a demand job (one offset) or a tracker job (the
hop offset, or every start offset of a friendly line). A job holds the line, the byte offsets still
to start, the width and sign, and the start record. Starts leave through one start register, at
most one a cycle, lowest offset first.

The start register holds its start until ``executor_extractor_start_ready_s2`` is high. It is free
in a cycle when it is empty, when its start is accepted in that cycle, or when its start is
dropped by the context rule. In every cycle in which it is free it loads the next start:

* the next start of the head line buffer (the older one when both hold a job), or
* when no buffer holds a job, the first start of the new job of that cycle.

With the start the register loads the executor's lookup of its chosen successor
(``extractor_executor_start_lookup_s2``), the successor's cPC and PC tag with the start's context
tag and privilege, because the executor sends that lookup to the table in the cycle it takes the
start.

A new job that still has starts left after that takes the lower free line buffer. A buffer is free
when it is empty, when its job hands out its last start in that cycle, or when its job is dropped
by the context rule. A new job that finds no free buffer is dropped and counted
``EV_TRIGGER_BUSY`` once. A start of a job already taken is never dropped, except by the context
rule, because the start register waits for the executor.

One word select serves the start register. It reads the head buffer when a buffer holds a job,
and the new job otherwise. The new job is written into its buffer whatever its lookup said, and
only the buffer's valid bit takes the verdict, so the port 1 answer drives no enable either.

Every valid buffer holds work of the current context and privilege or, in the cycle of a flush or
a change, of the old ones. A buffer is written only by a live job, and a change drops every job of
the old context in the cycle it is seen, so the head choice never has to skip a dead buffer.

Offset histogram
----------------

The histogram holds 16 entries keyed by cPC and context tag. Every cycle it picks the two lowest
lanes that carry a committed integer load of a friendly producer candidate (``cand_hit`` and
``friendly`` set) and registers their cPC, context tag and word ``addr_offset[5:3]``. Other lanes
of that cycle are not counted, because a sampled statistic loses nothing that matters and an
eight-lane match is the largest logic of the unit. A lane whose context tag is invalidated in its
commit cycle is not picked. In the next cycle each picked load adds one to the counter of its
word. The lane's ``producer`` flag is not required, so the histogram keeps learning after the
candidate's use count reaches zero. When one of an entry's counters would pass 15, all eight
counters of that entry are halved before the new counts are added.

A new key is allocated over two cycles. In the first cycle the first missing picked load,
together with the other one when it has the same key, is captured in a pending entry, and its
victim is chosen from the table as it stands in that cycle. In the second cycle the pending entry
is written into the victim, with the counts of that cycle's picked loads that carry the pending
key. Those loads are not misses, so a key is never allocated twice, and one new key can still
start in every cycle. The victim is an invalid entry, else the entry with the lowest total, the
lowest index on a tie, leaving out the entry that the previous pending key is written into in the
same cycle. An invalidate of a context tag clears its entries and drops a pending entry of that
tag in either cycle. A mask lookup finds a new key from the cycle after its entry is written.

A word qualifies when ``count * cfg.offset_div > total``, where the total is the sum of the entry's
eight counters. The qualifying-word masks of all entries are registered one cycle after the
counts change. The mask of an entry is zero in the cycle after the entry is allocated or
reallocated, because the registered mask then still belongs to the old key.

The prefetch queue reads the masks for a baseline candidate in the cycle after its insertion
(``queue_extractor_friendly_valid_s10`` with ``queue_extractor_friendly_key_s10``). The answer,
``extractor_queue_friendly_word_mask_s10``, is the registered mask of the valid entry with that
cPC and context tag, or zero when there is none, in the same cycle. The privilege in the key is
not compared.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Structure
     - Fields (bits)
     - Bits
   * - Offset histogram, 16 entries
     - valid 1, cPC 10, context tag 3, eight counters of 4
     - 736
   * - Pending histogram entry
     - valid 1, cPC 10, context tag 3, eight counters of 4, victim index 4
     - 50
   * - Picked loads, 2
     - valid 1, cPC 10, context tag 3, word 3
     - 34
   * - Qualifying-word masks, 16 entries
     - 8
     - 128
   * - Line buffers, 2
     - line 512, offsets 64, width 2, sign 1, start record without the value 138
     - 1,434
   * - Beat register
     - valid 1, fill beat 604, ASID match 1, context tag 3
     - 609
   * - Verdict registers
     - demand and tracker valid 2, line 512, root entry 123 (index, cPC, PC tag, producer,
       probation, slots, continuing slot), offset 6, context tag 3, privilege 2, tracker entry 92
     - 740
   * - Start register
     - valid 1, start record 202, executor lookup 29
     - 232
   * - Event flag register
     - thirteen flags, two buffer popcounts of 7
     - 27

The start record is 108 bits of chain state plus ``slot_valid``, two 46-bit slots and
``second``. The histogram holds 736 bits (92 bytes) and its pending entry 50 bits. The picked
loads, masks, line buffers and pipeline registers add 3,204 bits (400.5 bytes). Starts waiting in a line buffer keep
their slots, so every start of a friendly line can bypass the executor's root read.

Collisions and ordering
-----------------------

* The port 0 lookup is issued for every live demand beat before the tracker answer is known, so a
  beat that also hits the tracker still counts toward the table's probation turns and alias marks.
  Its result is ignored.
* A poisoned beat still presents its line, so it consumes a matching tracker entry.
* A histogram entry chosen as the victim loses the increments of other picked loads in that
  cycle. It still holds its old key in the next cycle, when the pending entry is written into it,
  so a picked load of the old key in that cycle is lost as well and allocates nothing.
* A picked load that carries the pending key counts into the pending entry, never into the table,
  and its increment is lost when an invalidate drops the pending entry in that cycle.
* A mask lookup sees the masks registered at the start of the cycle, so the counts of the loads
  committed in that cycle and in the two cycles before are not yet in its answer.
* Jobs are taken in beat order, one per beat, so a tracker job and a demand job never meet in one
  cycle.

Drops
-----

.. list-table::
   :header-rows: 1

   * - Event
     - Counted when
   * - ``EV_POISON``
     - every poisoned beat
   * - ``EV_CONTEXT``
     - a demand beat of another ASID or privilege
   * - ``EV_ALIAS``
     - a port 0 lookup with two matches, or a hit on an alias-marked entry
   * - ``EV_ZERO_CONFIDENCE``
     - a hit on a zero-confidence entry that is not a probation turn
   * - ``EV_TABLE_MISS``
     - a tracker entry whose port 1 read misses
   * - ``EV_TRIGGER_BUSY``
     - a new job that needs a line buffer while both hold unfinished jobs, once per job
   * - ``EV_FLUSHED``
     - a beat whose context changed on the way, a tracker entry of another context or privilege, a
       job, start register or line buffer entry of another context or privilege, or any of them on
       a flush (a line buffer counts one per start it still holds)
   * - ``EV_CHAIN_START``
     - every start taken by the executor

The extractor never counts ``EV_START_FULL``. The event flags of a cycle are registered, summed and
registered again, added to the carried counts in the next cycle and presented from a register
after that, so an event reaches ``extractor_regs_events`` three cycles after it occurs. A code
with more than 15 in one cycle carries the rest into later cycles.
