Correlation table
=================

The correlation table (``cpf_corr_table``) holds the learned producer-to-successor edges.
Each entry describes one producer node, keyed by its cPC, PC tag, context tag and privilege,
and names up to two successors with a 2-bit counter each. The detector writes edges, the data
extractor looks producers up for fills, the chain executor follows entries from one operation
to the next, and the prefetch queue moves each entry's confidence and finds the friendly
producer behind each baseline prefetch. The table has CT_ENTRIES
entries (8, 32, 64 or 128), organised as 4 ways by CT_ENTRIES/4 sets. The set is the low
log2(CT_ENTRIES/4) bits of the cPC and an entry index is set x 4 + way, so every size uses
the same logic. All lookups are answered from flops in the cycle they are presented
(``cpf_ct_lookup`` is the shared lookup block), and all writes take effect at the clock edge
that ends the cycle.

Storage
-------

.. list-table:: Entry fields
   :header-rows: 1

   * - Field
     - Bits
     - Reset
     - Meaning
   * - valid
     - 1
     - yes
     - entry in use
   * - cpc (upper bits)
     - 10 - set bits
     - no
     - the set index supplies the low cPC bits
   * - pctag, ctx, priv
     - 6 + 3 + 2
     - no
     - rest of the key
   * - producer
     - 6
     - no
     - is_load, width, sign, friendly, level
   * - alias_mark
     - 1
     - yes
     - fills do not start chains from this entry
   * - alias_recent
     - 1
     - yes
     - marked again during the current epoch
   * - conf
     - 2
     - no
     - confidence
   * - probation
     - 4
     - yes
     - lookups counted at zero confidence
   * - slot[0..1]
     - 2 x 46
     - no
     - valid, successor (``cpf_succ_t``, 43 bits), count (2 bits)

Each set also holds a 2-bit allocation age per way (reset to the way number, 0 newest,
3 oldest). Datapath fields are only read behind a valid bit, so they are not reset.

.. list-table:: Storage count
   :header-rows: 1

   * - CT_ENTRIES
     - Bits per entry
     - Ages
     - Total bits
     - Bytes
   * - 8
     - 127
     - 16
     - 1,032
     - 129
   * - 32
     - 125
     - 64
     - 4,064
     - 508
   * - 64
     - 124
     - 128
     - 8,064
     - 1,008
   * - 128
     - 123
     - 256
     - 16,000
     - 2,000

Ports and stages
----------------

.. list-table:: Requests served every cycle
   :header-rows: 1

   * - Request
     - Stage
     - Match
     - Result
   * - fill lookup, port 0, by key
     - s1
     - valid, is_load, cpc, ctx, priv (no PC tag)
     - hit, multiple, probation, index, entry (combinational)
   * - fill lookup, port 1, by index
     - s1
     - valid, full key at the index
     - hit, probation, index, entry (combinational)
   * - friendly lookup, by key
     - s10
     - valid, is_load, friendly, cpc, ctx, priv (no PC tag)
     - hit, index, PC tag, width, sign (combinational)
   * - chain lookups, 2 ports
     - s3
     - by key: valid and full key; by index: valid and full key at the index
     - hit, index, entry (combinational)
   * - edge write
     - s4
     - valid and full key
     - update or allocate at the edge
   * - verdict
     - s12
     - valid entry at the index
     - confidence update at the edge
   * - alias mark by cPC
     - s1
     - valid entries with that cPC (every ctx, privilege and PC tag)
     - alias_mark and alias_recent set at the edge
   * - epoch end
     - s1
     - every entry
     - alias_mark := alias_recent, alias_recent cleared
   * - invalidate by context tag
     - s2
     - valid entries with that ctx
     - valid cleared at the edge

A by-key lookup selects the set by cPC and compares the four ways, then reads the matching
entry. The friendly lookup is made by the prefetch queue for a baseline candidate's trigger
cPC. It compares only entries whose producer is a friendly load and hits when exactly one of
them matches and that entry is not alias-marked. Two or more matches give a miss and mark
nothing, and the lookup does not count towards probation turns. A by-index lookup reads the entry and compares its whole key. An index at or above
CT_ENTRIES misses. Either fill port honours ``by_index``, and ``multiple`` can only be set by a
by-key lookup. A by-key lookup that matches two or more ways returns hit clear, multiple set
and the lowest matching way in index and entry.

Edge writes
-----------

The detector presents at most one edge a cycle. The key is looked up in its set. On a hit the
producer attributes are refreshed and the successor slots are updated. On a miss a way is
allocated: the lowest invalid way, otherwise the lowest confidence, and among equal confidences
the oldest allocation. The new entry takes the key, the producer attributes, confidence
``conf_init``, slot 0 with the successor and count 1, slot 1 empty, a clear probation count
and a clear alias mark (set if an alias pulse for the same cPC arrives in that cycle).

.. list-table:: Successor slot update
   :header-rows: 1

   * - Case (checked in this order)
     - Result
   * - a valid slot has the same successor cpc, pctag and op (slot 0 first)
     - its count increments, saturating at 3, and its other fields take the new edge
   * - a slot is empty (slot 0 first)
     - it takes the successor with count 1
   * - both slots hold other successors
     - both counts decrement, saturating at 0, and the first slot whose count is then 0 takes
       the successor with count 1; if neither reaches 0 the edge is not kept

A slot whose count falls to 0 stays valid and is the first to be replaced. Re-recording never
changes confidence.

Confidence and probation
------------------------

.. list-table:: Verdicts
   :header-rows: 1

   * - Kind
     - New confidence
   * - ``VERDICT_INCREMENT``
     - conf + 1, saturating at 3
   * - ``VERDICT_DECREMENT``
     - conf - 1, saturating at 0
   * - ``VERDICT_RESTORE``
     - 1

A verdict for an invalid entry is ignored. The verdict carries only an index, so a verdict
that arrives after its entry was reallocated applies to the new owner.

Every fill lookup (either port) that hits an entry with confidence 0 is counted in that
entry. The lookup is a probation turn when the count before it is at least
``probation_period``, and the count then restarts at 0; otherwise the count increments. With
the reset value 15 every 16th lookup is a probation turn. Alias-marked entries are counted
like any other. The count is held at 0 while confidence is nonzero and after an allocation,
so every stay at zero confidence starts a fresh period. When both fill ports hit one
zero-confidence entry in a cycle, port 0 is counted first and port 1 sees the count after it.

Alias marks
-----------

An entry is marked by an alias pulse from the sample table for its cPC, or by a by-key fill
lookup that matches it together with another entry. A marked entry stays marked through
the end of the epoch in which it was marked and is cleared at the end of the next epoch
unless it is marked again. A mark that arrives in the cycle of an epoch end counts towards the
new epoch.

Same-cycle rules
----------------

.. list-table:: Requests that meet on one entry in one cycle
   :header-rows: 1

   * - Requests
     - Outcome
   * - any lookup and an edge write, verdict, mark or invalidate
     - the lookup sees the contents from before the edge
   * - edge write that hits, and a verdict
     - both apply: the edge updates producer and slots, the verdict updates confidence
   * - edge write that allocates over the entry, and a verdict, mark or probation count
     - the allocation wins and the others are discarded
   * - edge write whose ctx is invalidated in the same cycle
     - the edge is dropped and counted ``EV_FLUSHED``
   * - edge write that allocates over an entry of the invalidated ctx
     - the new entry is valid
   * - alias mark and epoch end
     - the entry stays marked and counts as marked in the new epoch

Events
------

.. list-table:: Events (``table_regs_events``, one cycle after the cause)
   :header-rows: 1

   * - Code
     - Counted when
   * - ``EV_FLUSHED``
     - an edge write is dropped because its context tag is invalidated in the same cycle

Alias and zero-confidence outcomes of fill lookups are counted by the data extractor, and
edge writes by the detector.
