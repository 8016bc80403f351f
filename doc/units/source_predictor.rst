Source predictor
================

The source predictor (``cpf_source_predictor``) supplies the second operand of
a chain operation whose other source register is written outside the chain,
such as a base address loaded once before a loop. It holds eight entries, each
keyed by the consuming instruction's cPC and PC tag, the register index and
the context tag, with a 64-bit prediction and a confidence bit. The entries
are allocated by the correlation detector, trained by the committed lanes and
read by the four chain contexts.

Entries
-------

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Reset
   * - valid
     - 1
     - 0
   * - cPC
     - 10
     - none
   * - PC tag
     - 6
     - none
   * - register index
     - 5
     - none
   * - context tag
     - 3
     - none
   * - prediction
     - 64
     - none
   * - confident
     - 1
     - 0

Eight entries take 720 bits (90 bytes). A pairwise age matrix of 56 bits
orders the entries by allocation. Only the valid and confident bits and the
age matrix are reset, and every entry is invalid after reset.

Ports and timing
----------------

.. list-table::
   :header-rows: 1

   * - Port
     - Timing
     - Use
   * - ``ingest_sp_insn_s1``, ``ingest_sp_consumer_s1``
     - compared in the cycle, match registered at the edge
     - consumer keys of the lanes of the next cycle
   * - ``ingest_all_lane_s2``, ``ingest_sp_regfile_s2``
     - sampled at the clock edge
     - training from committed lanes
   * - ``ingest_all_control_s2``
     - sampled at the clock edge
     - ``invalidate`` and ``invalidate_ctx`` only
   * - ``detector_sp_lookup_key_s3``
     - compared in the cycle, match registered at the edge
     - allocation key of the next cycle
   * - ``detector_sp_alloc_valid_s4``, ``detector_sp_alloc_key_s4``
     - request in the cycle, entry written at the edge
     - allocation
   * - ``sp_detector_alloc_index_s4``
     - combinational from the registered match and the entry flops
     - index of the found or allocated entry
   * - ``sp_executor_confident_s3``, ``sp_executor_owner_s3``,
       ``sp_executor_prediction_s3``
     - from the entry flops
     - every entry's confident bit, owner key and prediction

The predictor has no read port. It presents all eight entries to the chain
executor as they stand at the start of the cycle, and each chain context
selects its own entry (see Chain executor). A start from the data extractor
chooses the entry in the cycle in which it arrives, and a read index that went
to the predictor and back would place two more unit boundaries on that path.
``sp_executor_confident_s3`` is set for a valid entry whose confident bit is
set, and ``sp_executor_owner_s3`` holds the entry's cPC, PC tag and context tag
(``cpf_sp_consumer_t``). The register index is not presented, because the edge
does not carry it and a consumer has at most one predicted register.

Training
--------

Every cycle, each valid entry processes the lanes of that cycle in lane
order. Within one lane the consumer comparison comes before the lane's own
register write, because an instruction reads its sources before it writes its
destination.

* A lane matches an entry when it is an instruction record whose cPC, PC tag
  and context tag equal those of a valid entry at the start of the cycle.
* Consumer learning takes at most two matches a cycle, the first two in lane
  order, and within one lane in entry order. A learning consumer reads the
  register's committed value as of its lane, which is the value written by
  the last earlier lane of the same cycle, or ``ingest_sp_regfile_s2`` when no
  earlier lane wrote it. When the value equals the prediction, confident is
  set. Otherwise the value becomes the prediction and confident is cleared.
  Later matches of the cycle are not consumers.
* A lane with ``rd_write`` whose ``rd`` is the entry's register and whose value
  differs from the prediction clears confident. The prediction is not changed.
  Every lane is checked for this, consumer or not.

Register writes clear confidence in every context, because the register file
is shared. Consumer matching requires the entry's own context tag.

The key compares are made one cycle ahead, so that the consumer match and the
allocation index start from flops. The ingest sends each lane's instruction
flag, cPC, PC tag and context tag (``ingest_sp_insn_s1``,
``ingest_sp_consumer_s1``) in the cycle before the lane is presented, and the
detector sends the allocation key (``detector_sp_lookup_key_s3``) in the cycle
before it presents the request. Both are compared with every entry's key as it
will stand after the edge, which is the allocation key for an entry allocated
in that cycle, and the matches are registered. A registered match counts only
for an entry that is valid when it is used. The ingest and predictor checkers
assert that the early keys equal the lanes and the request of the next cycle,
and that every registered match equals the compare it replaces.

The two learning matches are the predictor's two learn ports. Each port
selects its entry's register, reads it from ``ingest_sp_regfile_s2`` with the
writes of earlier lanes forwarded, and compares it with the prediction. The
second port compares with the first port's value when both learn the same
entry. Each port also checks that every write of its register from its own
lane on equals the value it read. An entry takes the prediction and
confidence of the last port that learned it, and an entry that no port
learned checks the writes of its register against its own prediction. Lane
values are compared in pairs once per cycle and shared by all entries. The
port picks and the register read use one-hot selects, so the consumer match,
the pick, the forwarded read and the compare fit in one cycle.

Allocation
----------

An allocation request searches the valid entries for the full key. A hit
returns that entry's index and leaves the entry unchanged, and the lanes of
the cycle train it as usual. A miss takes the lowest-numbered invalid entry,
otherwise the least recently allocated entry. At the clock edge the new entry
is written with the key, a prediction equal to the register's value after
every lane of the same cycle (the last lane writing it, else
``ingest_sp_regfile_s2``), and confident clear. The lanes of that cycle do not
train the new entry further. A request for register x0 loads a prediction of
zero.

The victim is picked one cycle ahead, like the key compare. Each cycle the
predictor works out the valid bits and the age matrix as they will stand after
the edge, with that cycle's allocation and invalidates applied, and registers
the lowest invalid entry, else the oldest. The returned index is therefore a
select between the registered match and the registered victim, and the
checker asserts that the victim register always names the entry the rule
gives.

Collisions in one cycle
-----------------------

.. list-table::
   :header-rows: 1

   * - Events on one entry
     - Outcome
   * - allocation over an entry that the lanes also train
     - the allocation is written, the training is discarded
   * - allocation and invalidate of the same context tag
     - the entry is left invalid, and the returned index is still the one
       allocated
   * - invalidate of the tag held by an existing entry
     - the entry is left invalid
   * - read in the same cycle as training or allocation
     - the executor reads the contents from before the edge
   * - several consumers of one entry in one cycle
     - the first two matches of the cycle learn in lane order, later ones
       only check their register writes

Drops
-----

The source predictor drops no requests. An allocation always returns an
index. Entries are lost only to replacement and to the invalidate of their
context tag. Flush, trap, context-switch and privilege events do not change
them.
