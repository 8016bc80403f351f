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
  ``fill.offset`` with the producer's width and sign, with a budget of 13.
* A tracker hit whose trigger is a hop continuation (``trigger.kind`` is ``TRACK_HOP``) reads
  ``trigger.index`` on port 1 with the key checked and continues the chain from
  ``detail.hop.offset`` with ``trigger.width``, ``trigger.sign`` and ``detail.hop.budget``.
* A tracker hit whose trigger is a friendly producer reads ``trigger.index`` on port 1 and starts
  one chain, with a budget of 13, at every word set in ``detail.friendly.word_mask``. For a 4-byte producer
  both 32-bit elements of each such word start a chain. Narrower and 8-byte producers use the
  lowest element.

The start carries the entry index as both ``index`` and ``root_index``, the entry's cPC and PC
tag, the producer's level, the table's probation flag and the trigger kind (``TRIGGER_DEMAND``,
``TRIGGER_HOP`` or ``TRIGGER_BASELINE``). It also carries both successor slots of the entry as
read by the extractor (the port 0 result for a demand beat, the port 1 result for a tracker hit),
with ``slot_valid`` set on every start. The executor uses them to run the first operation without
reading the entry again.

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
     - tracker lookup, port 0 root lookup for demand beats, demand word select with width and
       sign, demand start into the start register
   * - 2
     - port 1 read by index for a tracker hit, word select at the recorded offset with width and
       sign, start into the start register
   * - 2 or 3
     - start presented to the executor

A demand start is presented in cycle 2 and a hop or friendly start in cycle 3. The tracker answer
arrives in cycle 1 as a combinational response, so the read by index on port 1 cannot be issued
before cycle 2. The full fill-to-request count per trigger kind is given in the chain executor
section.

Line buffers and the start register
-----------------------------------

Starts leave through one start register, at most one a cycle. A start that cannot go out at once
waits in one of two line buffers, which hold the line, the byte offsets still to start, the width
and sign, and the start record. The start register is loaded in this order: the oldest line
buffer, then a tracker start from cycle 2, then a demand start from cycle 1. A friendly line sends
its first start directly when the register is free and keeps the rest in a buffer. A start that
finds neither the register nor a free buffer is dropped and counted ``EV_START_FULL``, one count
per start lost.

Offset histogram
----------------

The histogram holds 16 entries keyed by cPC and context tag. Every cycle it takes every lane that
carries a committed integer load of a friendly producer candidate (``cand_hit`` and ``friendly``
set) and adds one to the counter of the word ``addr_offset[5:3]``. The lane's ``producer`` flag
is not required, so the histogram keeps learning after the candidate's use count reaches zero. When one of an
entry's counters would pass 15, all eight counters of that entry are halved before the new
counts are added.

A new key is allocated over two cycles. In the first cycle the first missing lane, together with
the later lanes of the same key, is captured in a pending entry, and its victim is chosen from the
table as it stands in that cycle. In the second cycle the pending entry is written into the victim,
with the counts of that cycle's lanes that carry the pending key. Those lanes are not misses, so a
key is never allocated twice, and one new key can still start in every cycle. The victim is an
invalid entry, else the entry with the lowest total, the lowest index on a tie, leaving out the
entry that the previous pending key is written into in the same cycle. An invalidate of a context tag clears its entries and drops a pending
entry of that tag in either cycle. A mask lookup finds a new key from the cycle after its entry is
written.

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
   * - Qualifying-word masks, 16 entries
     - 8
     - 128
   * - Line buffers, 2
     - line 512, offsets 64, width 2, sign 1, start record 200
     - 1,558
   * - Beat register
     - valid 1, fill beat 603, ASID match 1, context tag 3
     - 608
   * - Tracker register
     - valid 1, tracker entry 92, line 512
     - 605
   * - Start register
     - valid 1, start record 200
     - 201

The start record is 107 bits of chain state plus ``slot_valid`` and two 46-bit slots. The
histogram holds 736 bits (92 bytes) and its pending entry 50 bits. The masks, line buffers and
pipeline registers add 3,100 bits (387.5 bytes). Starts waiting in a line buffer keep their slots, so every start of a
friendly line can bypass the executor's root read.

Collisions and ordering
-----------------------

* The port 0 lookup is issued for every live demand beat before the tracker answer is known, so a
  beat that also hits the tracker still counts toward the table's probation turns and alias marks.
  Its result is ignored.
* A poisoned beat still presents its line, so it consumes a matching tracker entry.
* A histogram entry chosen as the victim loses the increments of other lanes in that cycle.
* A lane that carries the pending key counts into the pending entry, never into the table, and
  its increments are lost when an invalidate drops the pending entry in that cycle.
* A mask lookup sees the masks registered at the start of the cycle, so the counts of the lanes
  in that cycle and of the cycle before are not yet in its answer.
* A tracker start from cycle 2 is older than a demand start from cycle 1 and takes the start
  register first. When both need a buffer, the tracker line takes the lower free buffer.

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
   * - ``EV_START_FULL``
     - a start with no room in the start register or the line buffers
   * - ``EV_FLUSHED``
     - a beat whose context changed on the way, a tracker entry of another context or privilege,
       a start register or line buffer entry of another context or privilege, or any of them on a
       flush
   * - ``EV_CHAIN_START``
     - every start taken by the executor
