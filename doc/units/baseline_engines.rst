Baseline engines
================

Two units train on both demand lanes in every cycle and offer prefetch candidates to the
arbiter: ``cpf_stride_stream`` (a stride table and stream trackers, engines
ENGINE_STRIDE and ENGINE_STREAM) and ``cpf_spatial`` (spatial-region footprints,
ENGINE_SPATIAL). Every candidate is a line address (bits [5:0] zero) at level L1 with
``trigger`` set to TRIGGER_BASELINE, ``trigger_cpc`` set to the cPC of the triggering
access, and the context tag and privilege of ``ingest_all_control_s2`` at the time the
candidate entered the engine. No hop, root or friendly field is set. The demand port
carries no context, so no table in these engines holds a context tag, and
``invalidate`` does not apply to them.

An engine creates new work only while CTRL.enable and its own engine_enable bit are
set. Training continues while it is disabled.

Within a cycle, demand lane 0 is taken as older than lane 1.

The stride table (``cpf_stride_table``), the stream trackers
(``cpf_stride_stream_table``) and the spatial tables (``cpf_spatial_table``) are built
around the same parts, and so are the output stages of the three engines.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``cpf_baseline_demand``
     - s1 registers of both demand lanes (valid, miss, cPC, address), one per table
   * - ``cpf_baseline_victim``
     - allocation victim (lowest free entry, else the round-robin pointer stepped past
       the entries hit) and its pointer, one per table (the generation table in the
       spatial engine)
   * - ``cpf_baseline_issue``
     - lane buffers, working and presented registers, context drop and drop counts, one
       per engine, and in the stride engine the judgement of silenced loads
   * - ``cpf_stride_usefulness``
     - usefulness counters and probe counts of the stride loads, with their update pipeline
   * - ``cpf_stride_generator``
     - next address, count and page crossing of a stride or stream trigger
   * - ``cpf_spatial_replay``
     - lowest remaining line of a replay

Stride table
------------

The stride table has 16 fully associative entries keyed by cPC.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - valid
     - 1
     - entry in use
   * - cpc
     - 10
     - key
   * - last
     - 48
     - va[47:0] of the last access
   * - stride
     - 16
     - signed byte stride
   * - conf
     - 2
     - saturating confidence

Every access whose cPC hits an entry trains it. With delta the 48-bit difference between
the access address and ``last``:

1. If delta fits in 16 signed bits and equals ``stride``, ``conf`` is incremented
   (saturating at 3).
2. Otherwise, if ``conf`` is zero, ``stride`` takes delta (zero when delta does not fit
   in 16 bits).
3. Otherwise ``conf`` is decremented.
4. ``last`` takes the access address in every case.

An access that misses the table allocates an entry only if its outcome is a miss or a
prefetch hit. The new entry has ``stride`` and ``conf`` zero. The victim is the lowest
free entry, or else the entry named by a 4-bit round-robin pointer, which then advances
past the victim.

A trained access triggers when rule 1 applied, the new ``conf`` is at least 2,
``stride`` is nonzero, and its outcome is a miss or a prefetch hit. The step is
``stride`` when its magnitude is at least 64, and otherwise one line (64 or -64) in the
direction of ``stride``. The trigger asks for ``stride_degree`` candidates at

  address + step × (stride_distance + k), for k = 0 to stride_degree − 1,

each rounded down to its line. A distance of zero includes the line of the trigger
itself. A stride_degree of zero creates nothing.

A candidate outside the 4 KB page of the trigger, and every later candidate of that
trigger, is offered with ``page_cross`` set. The prefetch queue applies the page-cross
policy to it at insertion and counts EV_PAGE_CROSS there, so the engine counts no
page-cross drop.

Load usefulness
---------------

A stride trigger makes its candidates only while its load has proved useful. The load ID is
bits [3:0] of the cPC, and ``cpf_stride_usefulness`` holds a 6-bit counter and a 6-bit probe
count per load ID, apart from the stride entries, so a load keeps its record when its entry is
replaced. Loads whose cPCs share the low four bits share both. Every counter is 8 and every
probe count 0 after reset, and nothing else clears the table.

A load pays 1 for each stride request issued under its load ID and earns 2 for each
``FEEDBACK_USED`` event of requester REQ_STRIDE that carries its load ID, from either level.
The queue fills in the load ID when it takes a stride candidate (``trigger_cpc`` [3:0], and 0
for every other requester) and returns it with the issue report, and the L1 and L2 return it
in their feedback events. The feedback field is 7 bits wide because correlation requests carry
their root entry in it, and the table reads bits [3:0]. Unused evictions change nothing.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Update
   * - a
     - edge a accepts a request or samples a feedback event. The feedback input register
       keeps only used events of REQ_STRIDE, and the queue's issue report for the request is
       visible in this cycle
   * - a+1
     - both are registered once more. Each counter adds its credits (0, 2 or 4) and its
       charge (0 or 1), and the sum is held to 0..63
   * - a+2
     - the new value is visible to the trigger read

The counter and the probe count are read in cycle 3 of the stride pipeline, beside the trigger
decision and the enables, at the load ID of the triggering access. A flag that the counter is
zero and the probe count travel with the trigger to stage 4. The judgement is made in
``cpf_baseline_issue`` (with ``LOAD_PROBE`` set) before the trigger enters its lane buffer, and
stands for cycle 3. The state of the buffer therefore has no part in it, and a trigger with
candidates that then finds its buffer full is counted EV_ENGINE_FULL after its judgement. A
trigger is not judged when a flush or a change of context tag or privilege comes into force in
cycle 3, which the stage-4 stale drop removes. A change that comes into force in cycle 4 is
later than the judgement, so it drops a judged trigger (EV_FLUSHED) but leaves a silenced
trigger counted EV_LOAD_SILENCED. A trigger whose flag is clear goes on to its buffer as
before. A trigger whose flag is set is judged by the probe count of its load. When the count is
63 the trigger is a probe, goes on with its last candidate only (k = stride_degree - 1), and
the count returns to 0. Otherwise the trigger is discarded and counted EV_LOAD_SILENCED, and
the count increments. Lane 0 is judged first, and a lane 1 trigger of the same load sees the
count that lane 0 leaves.

The judgement writes the new probe count back to ``cpf_stride_usefulness`` at the end of
stage 4. A trigger in cycle 3 reads the table after those writes, so a trigger one cycle behind
another of the same load sees the count that the first one left, and the stage-4 judgement
works only on registered values.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - count
     - 16 x 6
     - usefulness of each load ID
   * - probe
     - 16 x 6
     - silenced triggers of each load ID since its last probe

A used line pays for two issues, so a load holds its counter only while at least one line in
two of its requests is used, and a load below that drifts to zero. That is stricter than the
reset value of ``accuracy_low`` (one in four), so a load near that boundary is silenced
before its requests can take the whole stride requester to LOW, while the other loads of the
stride engine keep issuing. Every 64th silenced trigger of a load probes with one request,
which lets a silenced load earn its way back when its pattern or ``stride_distance`` changes.
The triggers of other loads never move its probe count, so loads that trigger in a fixed order
cannot keep one of them from probing.
The charge is taken at issue, because an unused line is evicted only after about as many
fills as the L1 has lines, later than the arbiter closes its window of 256 issues.

The reset value of 8 allows a new load eight requests before its first used line comes back.
Because a trigger reads its counter before the requests of the triggers just ahead of it
are accepted, a load that triggers every few cycles can issue several more than eight. A new
stream may pause once its counter reaches zero, and it resumes when its first used lines are
credited.

The counter is held at zero, so charges that arrive after a load's counter has reached zero
are lost.

Stream trackers
---------------

Eight trackers follow line misses within a 4 KB page. Only accesses whose outcome is a
miss or a prefetch hit train them.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - valid
     - 1
     - tracker in use
   * - page
     - 36
     - va[47:12]
   * - last
     - 6
     - line index in the page of the last access
   * - direction
     - 1
     - 0 ascending, 1 descending
   * - conf
     - 2
     - saturating confidence

An access to a tracked page compares its line index L with ``last``. A move in
``direction`` increments ``conf`` (saturating at 3). A move against it decrements
``conf``, or, when ``conf`` is zero, sets ``direction`` to the move and ``conf`` to 1.
An access to the same line changes nothing except ``last``. ``last`` takes L in every
case. An access to an untracked page allocates a tracker with ``conf`` zero and
``direction`` ascending (lowest free tracker, else a 3-bit round-robin pointer).

An access triggers when it moved in ``direction`` and the new ``conf`` is at least 2.
The candidates are the lines L ± (stream_distance + k), for k = 0 to stream_degree − 1,
that lie in the same page. Lines beyond the page are never generated and not counted.

Spatial engine
--------------

The spatial engine learns which lines of a 2 KB region are used after a trigger access
and replays them when the same trigger (cPC and line offset in the region) opens a new
region.

.. list-table::
   :header-rows: 1

   * - Table
     - Field
     - Bits
   * - generation (16 entries)
     - valid
     - 1
   * -
     - region tag
     - 25
   * -
     - footprint, one bit per line
     - 32
   * -
     - trigger cPC
     - 10
   * -
     - trigger line offset
     - 5
   * - pattern (32 entries)
     - valid
     - 1
   * -
     - trigger cPC
     - 10
   * -
     - trigger line offset
     - 5
   * -
     - footprint
     - 32

The region tag is va[35:11] XOR va[47:36] (zero-extended), so two live regions whose
tags fold together share one generation entry and merge their footprints. This only
affects prediction quality.

1. Every access to a region held in the generation table sets its line's footprint bit.
2. An access with a miss or prefetch-hit outcome to a region not held is a trigger. It
   allocates a generation entry (lowest free entry, else a 4-bit round-robin pointer)
   with its own cPC and offset and a footprint of its own line. An access with a hit
   outcome to a region not held does nothing.
3. A trigger whose key (cPC, offset) hits the pattern table replays the stored footprint
   without its own line, in the trigger's region.
4. A generation ends when its entry is the victim of an allocation. Its footprint is
   stored into the pattern table under its key: over the entry with the same key, else
   into the lowest free entry, else over the entry named by a 5-bit round-robin pointer.
   A footprint holding only the trigger line updates an existing entry of its key but
   never allocates one.

A replay offers one line a cycle, lowest line offset first.

Buffers and drops
-----------------

Each engine has one trigger buffer per demand lane (one entry each), a working register
and a presented-candidate register. A stride or stream trigger holds its first address,
step, count and cPC. A spatial trigger holds the region, the lines to replay and the
cPC. The working register takes buffered triggers in round-robin order between the two
lanes and offers one candidate a cycle to the presented register whenever that is empty
or being accepted. The presented candidate stays, unchanged, until the arbiter accepts
it, except for the drop below.

.. list-table::
   :header-rows: 1

   * - Event
     - Counted when
   * - EV_ENGINE_FULL
     - a trigger arrives at a lane buffer that is full. One count per trigger,
       whatever the number of candidates it would have made.
   * - EV_FLUSHED
     - in a cycle with ``flush`` set, or with ctx or priv different from the
       previous cycle, every buffered trigger, the working trigger, a trigger
       arriving in that cycle and a presented candidate not accepted in that cycle
       are dropped. Each counts one, except an arriving stride trigger that its
       load's judgement silenced, which counts EV_LOAD_SILENCED only. A stride trigger
       arriving in the cycle after such a cycle is dropped and counted in the same way,
       before any judgement.
   * - EV_LOAD_SILENCED
     - a stride trigger whose load's usefulness counter was zero enters no lane buffer
       because it is not a probe (see Load usefulness).

All engine work ever buffered carries the context of the cycle in which it was created,
and any change of context empties the buffers, so every buffered item always has the
context and privilege of the previous cycle. A presented candidate whose context has
just changed is still valid in the cycle of the change and is withdrawn in the next
cycle. If the arbiter accepts it in the cycle of the change, the arbiter owns the drop.

A stride trigger reaches its lane buffer at stage 4, in cycle a+3 for an access sampled
at edge a, and a change recorded at edge t clears the buffers in cycle t+1. The trigger
of an access sampled at edge t-1 therefore arrives one cycle after the clear, so
``cpf_baseline_issue`` keeps dropping arriving triggers for ``TRIGGER_STAGE`` - 3 cycles
after a clear (one for stride, none for the stream and spatial triggers at stage 3).

The event counts are registered and reach the register block one cycle after the cycle
they describe. Stride and stream report on ``stride_regs_events``.

Same-cycle rules
----------------

* When both lanes hit or create one stride entry, one stream tracker or one generation
  region, lane 1 is applied after lane 0 and sees lane 0's result (its delta is taken
  from lane 0's address). Both lanes can trigger.
* At most one allocation is made per table per cycle. If both lanes need one, lane 0
  gets it and lane 1 neither trains nor allocates. In the spatial engine lane 1 is still
  a trigger and can replay.
* An allocation never takes an entry hit by the other lane in the same cycle. The
  round-robin victim steps over such entries.
* An access sees every table update made by accesses in earlier cycles. A lookup of the
  pattern table sees a footprint stored in the same cycle only from the next cycle on.
* An allocation of a stride entry in the same cycle as a late stride or confidence
  update of the evicted entry leaves the new entry with stride and confidence zero.

Pipeline
--------

Cycle 0 is the cycle in which the access is on the demand port. The figures hold with
empty buffers and a ready arbiter.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stride
     - Stream
     - Spatial
   * - 1
     - cPC match, 16 entries
     - page match, 8 trackers
     - region match (16) and key match (32)
   * - 2
     - resolve against the previous cycle's writes, allocate, write ``last``, 48-bit
       delta
     - resolve, train, allocate, write
     - resolve, set footprint bit, allocate, pick the victim
   * - 3
     - stride and confidence update, trigger, step × distance, usefulness read
     - first line and count in the page, push
     - pattern store of the victim, replay request push
   * - 4
     - 64-bit first address, page check, load judgement, push
     -
     -
   * - 5, 6
     - working register, presented register
     - working register, presented register (cycles 4, 5)
     - working register, presented register (cycles 4, 5)

The first candidate is presented in cycle 7 for stride and in cycle 6 for stream and
spatial.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Structure
     - Entries
     - Bits each
     - Bits
     - Bytes
   * - stride table
     - 16
     - 77
     - 1,232
     - 154
   * - stream trackers
     - 8
     - 46
     - 368
     - 46
   * - stride and stream round-robin pointers
     -
     -
     - 7
     - 0.9
   * - load usefulness counters and probe counts
     - 16
     - 12
     - 192
     - 24
   * - stride and stream trigger buffers
     - 4
     - 94
     - 376
     - 47
   * - generation table
     - 16
     - 73
     - 1,168
     - 146
   * - pattern table
     - 32
     - 48
     - 1,536
     - 192
   * - spatial round-robin pointers
     -
     -
     - 9
     - 1.1
   * - spatial trigger buffers
     - 2
     - 95
     - 190
     - 23.8

The stride and stream tables come to 1,799 bits (about 225 bytes) and the spatial tables
to 2,713 bits (about 339 bytes). The trigger buffers, the working and presented
registers and the pipeline registers are counted separately.
