Correlation table
=================

The correlation table (``cpf_corr_table``) holds the learned producer-to-successor edges.
Each entry describes one producer node, keyed by its cPC, PC tag, context tag and privilege,
and names up to two successors with a 2-bit counter each. The detector writes edges, the data
extractor looks producers up for fills, the chain executor follows entries from one operation
to the next, the prefetch queue moves each entry's confidence and late counter and finds
the friendly producer behind each baseline prefetch, and the L1 feedback moves each entry's
early counter. The table has CT_ENTRIES entries (8, 32,
64 or 128), organised as 4 ways by CT_ENTRIES/4 sets. The set is the low log2(CT_ENTRIES/4)
bits of the cPC and an entry index is set x 4 + way, so every size uses the same logic. All
lookups are answered from flops in the cycle they are presented, and all writes take effect
at the clock edge that ends the cycle.

The unit is split into the entry storage and update logic (``cpf_corr_table``), the fill
lookups with the probation, late-turn and early-turn decisions (``cpf_ct_fill``), the edge
write with victim choice and allocation ages (``cpf_ct_edge``), and one lookup block
(``cpf_ct_lookup``) used by every port. The stored successor format and its encode and decode
functions are in ``cpf_ct_pkg``.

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
   * - late
     - 2
     - yes
     - late counter of demand-beat chains
   * - late_turn
     - 4
     - yes
     - late candidates of this entry since its last turn
   * - early
     - 2
     - yes
     - early counter of friendly-producer chains
   * - early_turn
     - 4
     - yes
     - early lookups of this entry since its last turn
   * - recent
     - 1
     - yes
     - written or found by a lookup since the set's last clear
   * - slot[0..1]
     - 2 x 39
     - no
     - valid, stored successor (33 bits), count (2 bits)

Each set also holds a 2-bit allocation age per way (reset to the way number, 0 newest,
3 oldest). Datapath fields are only read behind a valid bit, so they are not reset.

A successor is stored in 33 bits instead of the 43 of ``cpf_succ_t``. A load has no operand
layout and an operation has no load shape, so both share a 4-bit form field, and a predicted
operand needs no immediate, so its source-predictor index is kept in the immediate. The
target flag is not stored, because no reader uses it, and reads as 0. The encoding is
lossless for every successor the detector writes, since the detector leaves the fields of the
other shape, the immediate of a non-immediate operand and the index of a non-predicted operand
at 0, and they read back as 0.

.. list-table:: Stored successor
   :header-rows: 1

   * - Field
     - Bits
     - Load or FP load
     - Other operation
   * - cpc, pctag, op
     - 10 + 6 + 4
     - as written
     - as written
   * - form
     - 4
     - {0, sign, width}
     - {word_form, operand, chain_second}
   * - imm
     - 12
     - immediate
     - source-predictor index when the operand is predicted, otherwise the immediate

.. list-table:: Storage count
   :header-rows: 1

   * - CT_ENTRIES
     - Bits per entry
     - Ages
     - Total bits
     - Bytes
   * - 8
     - 126
     - 16
     - 1,024
     - 128
   * - 32
     - 124
     - 64
     - 4,032
     - 504
   * - 64
     - 123
     - 128
     - 8,000
     - 1,000
   * - 128
     - 122
     - 256
     - 15,872
     - 1,984

Ports and stages
----------------

.. list-table:: Requests served every cycle
   :header-rows: 1

   * - Request
     - Stage
     - Match
     - Result
   * - fill lookup, port 0 (demand beat), by key
     - s1
     - valid, is_load, cpc, ctx, priv (no PC tag)
     - hit, multiple, probation, late_report, index, and the entry's PC tag, width, sign,
       level, alias mark, confidence, slots and continuing slot
   * - fill lookup, port 1 (tracker hit), by index
     - s1
     - valid, full key at the index
     - hit, probation, early, index, and the entry's level, alias mark, confidence, slots and
       continuing slot
   * - live friendly job on port 1 (``extractor_table_friendly_s1``)
     - s1
     - the entry that port 1 reads
     - early-turn count update at the edge
   * - friendly lookup, by key
     - s10
     - valid, is_load, friendly, cpc, ctx, priv (no PC tag)
     - hit, index, PC tag, width, sign
   * - chain lookups, 2 ports
     - s3
     - by key: valid and full key; by index: valid and full key at the index
     - hit, index, and the entry's is_load, slots, continuing slot and its successor
   * - edge write
     - s4
     - valid and full key
     - update or allocate at the edge
   * - verdict
     - s12
     - valid entry at the index
     - confidence update at the edge
   * - late verdict
     - s12
     - valid entry at the index
     - late counter update at the edge
   * - L1 feedback of ``REQ_CORR_FRIENDLY``
     - s0, compared and applied in s2
     - valid entry at the index in ``load_id``
     - early counter update at the edge that ends s2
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

A result carries only the fields its reader uses. The other entry fields of a result read as
the request's key (cPC, context tag, privilege and, where matched, PC tag), as valid equal to
hit, as is_load set on port 0, and as 0 otherwise. The demand port searches by key only and the
tracker port reads by index only, whatever ``by_index`` says, and the bound checker asserts
that the extractor asks them that way.

Every port uses ``cpf_ct_lookup``. For a search, each entry compares its own key with the
request in parallel, and because the set bits of the cPC take part in the compare only the
request's set can match, so the four way matches are folded across sets. The fields of the
four ways of the request's set are read through an AND-OR tree on the decoded set while the
compare runs, and only a four-way select on the lowest matching way follows the compare, so a
chain port's answer is ready early enough for the context that uses it in the same cycle. A
by-index read takes its set and way from the index. The tracker port reads through a one-hot
select decoded from the index and compares the key after the read, since it never searches.
Its read ignores the request's valid, which only qualifies the hit, so the valid is not needed
before the read select. A chain port does both and checks a by-index read against the
parallel compare. A search that matches two or more ways returns hit clear, multiple set and
the lowest matching way in index and fields. An index at or above CT_ENTRIES misses.

The search compares every entry with the request rather than reading the request's set
first and comparing its four ways, because the set read in front of the compare made the
chain port's result about 180 ps later in the whole-design synthesis, and the boundary into
the executor had no such margin. A table in RAM would need one more pipeline stage on each
lookup port.

The stored successor is decoded after each read. The load and predicted-operand flags of
every slot are computed from the flops and read with the slot, so the decode after the read
is a single select.

Every entry also decides from its flops which slot continues a path that has no forced slot:
slot 1 when it alone is valid or holds the higher count, else slot 0. The fill results carry
this choice as ``second``, and the data extractor hands it to the executor with the start. The
chain results carry it in ``choice``, with that slot's successor selected before the read and
decoded after it. The executor therefore compares no counts behind the table's answer, and
its own path from the answer into its registers is a few selects. The bound checker asserts
the choice against the entry that a hit names.

A search applies the request's valid after the ways are folded, in the hit and multiple flags,
so the way select of the read follows the key alone. A requester's valid can come later than
its key, as the demand beat's context check does.

The friendly lookup is made by the prefetch queue for a baseline candidate's trigger cPC. It
compares only entries whose producer is a friendly load and hits when exactly one of them
matches and that entry is not alias-marked. Two or more matches give a miss and mark nothing,
and the lookup does not count towards probation turns.

Edge writes
-----------

The detector presents at most one edge a cycle. The key is looked up in its set. On a hit the
producer attributes are refreshed and the successor slots are updated. On a miss a way is
allocated: the lowest invalid way, otherwise the lowest confidence among the ways whose recent
bit is clear, and among equal confidences the oldest allocation. When all four ways are valid
and recent, the allocation takes the lowest confidence and oldest of the four and clears the
recent bits of the set. The new entry takes the key, the producer attributes, confidence
``conf_init``, slot 0 with the successor and count 1, slot 1 empty, its recent bit, clear
probation, late and early counters and turn counts, and a clear alias mark (set if an alias
pulse for the same cPC arrives in that cycle).

The recent bit separates the ways of code that still runs from entries whose code has
stopped. Confidence moves only with verdicts, so without it a set full of dead entries at
confidence 3 would give every new key the way of the one live entry of lower confidence. The
bit is set at the edge that ends a cycle in which an edge writes the entry, a demand lookup
matches it (also when it matches two entries or the beat hits the tracker), port 1 hits it or
a chain lookup hits it. The friendly lookup of the prefetch queue does not set it. A set of
the same cycle wins over the clear. Every set chooses its victim from the valid and recent
bits, confidences and ages in its flops, with a four-way compare of confidence and age among
the candidate ways, so the edge's set bits only select the written way.

Every entry compares both its slots with the new successor beside the key compare, so the
slot update after the read selects counts and slots without a compare of its own. The edge's
key match ignores a same-cycle invalidate, which gates only the write, to keep the context
compare off the update path.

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
Port 1 finds this case without the demand port's select. A demand hit is the only entry that
matches the demand key, so port 1's entry is the same one exactly when the key that port 1
reads at its index matches the demand key. The compare runs beside the demand search, and only
the demand port's zero-confidence flag follows it into port 1's probation flag.

Late counter and late turns
---------------------------

.. list-table:: Late verdicts
   :header-rows: 1

   * - ``late``
     - New late counter
   * - 1
     - late + 1, saturating at 3
   * - 0
     - late - 1, saturating at 0

A late verdict for an invalid entry is ignored, and like a confidence verdict it names its
entry by index only.

A demand lookup on port 0 is a late candidate when it would start a chain (a single match,
no alias mark, and nonzero confidence or a probation turn) and the entry's late counter is 3.
Each entry keeps its own 4-bit late-turn count, so an entry at late counter 3 runs one in 16
of its own late candidates whatever the lookups of other entries. The demand read carries
the flag that the entry's count is 15 beside the late counter.

.. list-table:: Late candidates
   :header-rows: 1

   * - Case
     - Result on port 0
     - Entry's late-turn count
     - Counted
   * - the beat does not hit the tracker and the count is 15
     - hit, the chain runs
     - wraps to 0
     - nothing
   * - the beat does not hit the tracker and the count is below 15
     - hit, probation and late_report clear, so the extractor starts and counts nothing
     - increments
     - ``EV_LATE_HELD``
   * - the beat hits the tracker
     - as the count says, and the extractor ignores it
     - unchanged
     - nothing

The tracker hit of the beat (``tracker_table_hit_s1``) arrives late in the cycle and only
reaches the count and the event, never the result. An allocation of the entry in the same
cycle leaves the new entry's count at 0. A held-back lookup still advances or
restarts the probation count. The tracker port never reads or changes the late counter or the
count. Port 0 sets ``late_report`` on every hit it returns, so a demand-beat start that runs
reports its first request's lateness, and port 1 leaves it clear.

Early counter
-------------

Every correlation request carries its root entry's index in ``load_id``, and the L1 returns
it with its feedback. The table takes only the L1 feedback port, whose events of requester
``REQ_CORR_FRIENDLY`` move the early counter of the entry at that index.

.. list-table:: Early counter updates
   :header-rows: 1

   * - L1 feedback kind
     - New early counter
   * - ``FEEDBACK_UNUSED_EVICT``
     - early + 1, saturating at 3
   * - ``FEEDBACK_USED``
     - early - 1, saturating at 0

The event is registered on arrival with its requester compared (s1) and registered again
(s2), where every entry compares the 7-bit index with its own and the update is applied at
the edge that ends s2, so the compare never sits on the input path. The two registers hold
9 bits each and are pipeline state, not counted in the storage. An
event for an invalid entry or for an index at or above CT_ENTRIES changes nothing, and an
allocation clears the counter and discards an event for the old owner.

Each entry also keeps a 4-bit early-turn count. Port 1 returns ``early`` set when the entry it
reads has its early counter at 3 and its early-turn count below 15, and port 0 leaves it
clear, so the data extractor starts the job at L2 exactly when ``early`` is set. The lookup
is an early lookup when the extractor flags a live friendly job with a nonzero word mask
(``extractor_table_friendly_s1``), port 1 hits, the entry is not alias-marked, its confidence
is nonzero or the lookup is its probation turn, and its early counter is 3. The entry's count
then increments at the edge that ends the cycle, wrapping from 15 to 0, whether or not the
job finds a line buffer, so the lookup of the next cycle sees it. The flag comes from the
extractor's registers and the control word, and the table makes the start decision again from
its own read, so the count's enable does not wait for the extractor's answer.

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
   * - any lookup and an edge write, verdict, late verdict, mark or invalidate
     - the lookup sees the contents from before the edge
   * - edge write that hits, and a verdict, late verdict or early-counter event
     - all apply: the edge updates producer and slots, the verdicts update confidence and the
       late counter, and the event the early counter
   * - edge write that allocates over the entry, and a verdict, late verdict, early-counter
       event, mark, probation count or turn count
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
   * - ``EV_LATE_HELD``
     - a demand lookup is held back by a saturated late counter

Alias and zero-confidence outcomes of fill lookups are counted by the data extractor, and
edge writes by the detector.

Synthesis
---------

The unit was synthesized alone with the reference flow (ASAP7, hierarchical, timed at the slow
corner before placement), with inputs and outputs each given a quarter of the 1,876 ps period
as in the top-level constraints, so a path from a port to a port has 938 ps. The figures are
for CT_ENTRIES 64. The earlier design read the whole entry through a binary multiplexer at
every port, kept the edge's victim choice and slot update in the table module and met
neither the area nor the period.

.. list-table:: Cells of ``cpf_corr_table`` and worst setup slack
   :header-rows: 1

   * - Block
     - Earlier design
     - This design
   * - entries, update logic and fill decisions
     - 51,961 (with the edge update)
     - 30,986
   * - demand fill port
     - 16,919
     - 6,301
   * - tracker fill port
     - 16,919
     - 5,744
   * - chain ports
     - 18,033 and 18,033
     - 8,091 and 9,814
   * - edge write (lookup, victims, ages, slot update)
     - 18,033 (lookup only)
     - 13,237
   * - friendly lookup
     - 16,919
     - 1,968
   * - total
     - 156,817 (16,852 um2)
     - 76,141 (10,263 um2)
   * - worst setup slack
     - -537 ps (fill request to the tracker probation flag)
     - +33 ps (fill request to the tracker probation flag)
