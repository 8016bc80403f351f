Sample table and classifier
===========================

The sample table (``cpf_sample_table``) counts, per compressed PC, how often a load misses
and how often a prefetch saves it, at the L1 and at the L2. At the end of every epoch it picks
the loads worth chasing (targets) and the loads whose values are already prefetched well
(friendly producers), and publishes them in the 8-entry candidate table that the commit
ingest matches every committed load against. The unit is built from three modules:
``cpf_sample_table`` (counters, allocation, epoch length), ``cpf_sample_select``
(selection and decay) and ``cpf_sample_cand`` (candidate table and alias pulses).

Storage
-------

.. list-table:: Sample table entry (16 entries, fully associative)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - valid
     - 1
     - entry in use (reset)
   * - cpc
     - 10
     - compressed PC
   * - l1_miss
     - 6
     - L1 demand misses, saturating
   * - l1_pf_hit
     - 6
     - L1 prefetch hits, saturating
   * - l2_miss
     - 6
     - demand fill beats with source ``FILL_FROM_MEMORY``, saturating
   * - l2_pf_hit
     - 6
     - demand fill beats with source ``FILL_FROM_L2_PREFETCHED``, saturating

.. list-table:: Candidate table entry (``cpf_cand_t``, 8 entries, every field reset)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - valid
     - 1
     - slot in use
   * - cpc
     - 10
     - compressed PC of the candidate
   * - tag_valid, pctag
     - 1 + 6
     - PC tag learned from the first committed load with this cPC
   * - alias_seen
     - 1
     - a load with this cPC and another tag committed during the current epoch
   * - target, friendly
     - 1 + 1
     - type; a target is also a (non-friendly) producer
   * - level
     - 1
     - ``LEVEL_L1`` or ``LEVEL_L2``
   * - use_count
     - 4
     - trees that may still be opened from this candidate in the epoch

.. list-table:: Storage count
   :header-rows: 1

   * - Structure
     - Bits
     - Bytes
   * - sample table, 16 x 35 bits
     - 560
     - 70
   * - candidate table, 8 x 26 bits
     - 208
     - 26
   * - total tables
     - 768
     - 96
   * - epoch counter
     - 16
     - 2
   * - ranking totals (16 x 8, kept equal to the counter sums)
     - 128
     - 16
   * - selection state (scan snapshot 36, four sorted lists 544, build buffer 144,
       sequencer 8, counter 4)
     - 736
     - 92
   * - alias pulse queue (8 x 11) and output flops
     - 100
     - 13
   * - port event registers
     - 41
     - 6

Counting
--------

Every cycle the unit takes both demand lanes and the fill beat. The port signals are
registered once (stage s1) and then matched against all 16 entries in the same cycle, so an
event presented in cycle t is in the counters from cycle t+2.

.. list-table:: Counted events
   :header-rows: 1

   * - Source
     - Condition
     - Counter
   * - demand lane
     - outcome ``DEMAND_MISS``
     - l1_miss
   * - demand lane
     - outcome ``DEMAND_PREFETCH_HIT``
     - l1_pf_hit
   * - fill beat
     - ``demand`` set, source ``FILL_FROM_MEMORY``
     - l2_miss
   * - fill beat
     - ``demand`` set, source ``FILL_FROM_L2_PREFETCHED``
     - l2_pf_hit

Demand hits, prefetch-type beats and beats with source ``FILL_FROM_L2`` count nothing and
never allocate. Poisoned beats are counted like any other beat, because poison says nothing
about the miss itself. Events of one cycle on one entry add together (an L1 counter can gain
two in a cycle, an L2 counter one), and every counter saturates at 63.

A counted event whose cPC is in no valid entry allocates an entry, and every event of the
cycle with that cPC goes to the same entry, so two lanes with one new cPC allocate once.
Victims are ranked from the state at the start of the cycle: invalid entries first, then the
lowest total of the four counters, with ties going to the lower index. An entry that one of
the cycle's events hits is skipped, and the allocations of a cycle take the best remaining
victims in event order (lane 0, lane 1, fill). A new entry starts with the counts of its
events. The ranking is a pairwise compare over the 16 entries, each pair compared once,
computed from the flops beside the cPC match, so the whole update fits in one stage. Each entry
keeps the total of its four counters in an 8-bit register written with the counters, so the
ranking starts from stored totals instead of an adder tree. The total of an entry that stays is
summed from the hit path, and an allocation selects the total of its events at the end.

Epochs and selection
--------------------

The epoch counter counts valid demand lanes, hits included. An epoch ends in the first
cycle in which the count reaches ``epoch_length`` (a value of 0 acts as 1) while no selection
is running. The lanes of that cycle belong to the ending epoch, and the counter restarts at
zero. If a selection is still running, the counter keeps counting and the end is taken in the
first cycle after the selection finishes.

Selection then runs as a fixed sequence while counting continues:

.. list-table:: Selection sequence (cycle E is the epoch end)
   :header-rows: 1

   * - Cycles
     - Step
   * - E+1 to E+16
     - scan: entry k is read in cycle E+1+k and halved at the end of that cycle
   * - E+2 to E+17
     - qualify entry k and insert it into the four sorted lists
   * - E+18 to E+49
     - merge one list position a cycle into the build buffer
   * - E+50
     - write the candidate table
   * - E+51
     - ``sample_table_epoch_end_s1`` pulses, the new candidates are visible

The bound is therefore exactly 51 cycles from the epoch end to the pulse, and the next epoch
can end at E+51 at the earliest. Seen at the ports, cycle E is the cycle after the one in
which the demand lane that completes the epoch is presented.

An entry is read just before it is halved, so it is judged on everything counted up to its
own scan cycle. Events that hit an entry in its halving cycle are added after the shift
(new = min(63, old / 2 + events)), so no event is lost. Events on entries scanned earlier
count in full towards the next epoch.

An entry qualifies in a category as follows (per level, with the counters of that level):

.. list-table:: Categories
   :header-rows: 1

   * - Category
     - Qualifies when
     - Sorted by
   * - target
     - misses >= theta_miss of the level and misses >= 1
     - misses
   * - friendly producer
     - hits >= 1 and hits x 256 >= theta_cov x (hits + misses)
     - prefetch hits

Each category keeps its eight best entries, highest key first. An equal key keeps the entry
scanned first, that is the lower index. The coverage test uses a multiplier and never
divides.

The eight candidate slots are shared in rank order. The merge visits rank 0 of the four
lists in the order L1 target, L1 friendly, L2 target, L2 friendly, then rank 1 in the same
order, and so on up to rank 7. A cPC that is already in the build buffer only gains the type
bit of the new category and keeps the level of its first category. Otherwise it is appended
while fewer than eight are built. When every list is full, each category therefore gets two
slots, and a category with fewer entries leaves its share to the others. The lists are eight
deep because the L1 and L2 target lists often name the same loads: several loads of one
missing line tie on their miss counts, and with four ranks the load that produces the next
address could be left out while four of the eight slots stayed empty.

At the write, a candidate whose cPC is already in the candidate table stays in its slot and
keeps its learned PC tag (including a tag learned in the write cycle). New candidates take
the free slots in ascending order and start with ``tag_valid`` clear. Every candidate starts
the epoch with ``alias_seen`` clear and ``use_count`` equal to ``use_count`` of the
configuration. Slots not filled become invalid.

Candidate updates
-----------------

.. list-table:: Candidate table inputs (applied at the clock edge after the cycle presented)
   :header-rows: 1

   * - Input
     - Effect
   * - ``ingest_sample_tag_learn_s2[c]``
     - sets ``tag_valid`` and ``pctag`` of a valid slot that has no tag yet
   * - ``ingest_sample_alias_s2[c]``
     - sets ``alias_seen`` of a valid slot and queues an alias pulse with its cPC
   * - ``detector_sample_use_valid_s3``
     - decrements ``use_count`` of a valid slot, saturating at zero

A tag, an alias mark and a use decrement on one slot in one cycle all apply. In the cycle
the candidate table is rewritten, the rewrite wins over a same-cycle alias mark and use
decrement, but the alias pulse of that mark is still sent.

Alias pulses
------------

``sample_table_alias_valid_s1`` pulses for one cycle with ``sample_table_alias_cpc_s1`` for
every slot that becomes alias-marked. Marks are queued per slot and leave one a cycle, lowest
slot first, two cycles after the mark is presented at the earliest. A mark on a slot whose
previous pulse is still queued is refused and the slot stays unmarked. This can only happen
right after a slot changes owner at an epoch turnover, and the ingest reports the alias again
on the next load with the other tag. A pulse queued before the epoch end pulse can leave after
it, in which case the correlation table keeps the mark for one more epoch.

Drops
-----

The unit drops no port event. The only losses are by design: a new cPC evicts the
lowest-total entry, a candidate beyond the eight slots is not kept, and a refused alias mark
as described above. The unit has no event counter port.
