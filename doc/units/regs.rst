Registers and counters
======================

The register block (``cpf_regs``) is a 32-bit APB3 slave on ``clk``. It holds the
configuration that the units read from ``regs_all_cfg`` and the 37 event counters.
The arbiter keeps its own copy of its fields instead, loaded from the configuration that a
completing write leaves (``regs_arbiter_cfg_written``) at the edge of the write
(``regs_arbiter_cfg_write``).
The reset that the block and every other unit see comes from ``cpf_reset_sync``, a
two-flop synchronizer that asserts asynchronously with ``rst_n`` and releases on the
second rising edge of ``clk`` after ``rst_n`` rises. The response and hold flops, which
drive PREADY, PSLVERR and PRDATA, take the synchronizer's second output instead, which
is asserted at the first rising edge after ``rst_n`` falls and released with the first,
so the APB master never samples them changing between edges.

Bus timing
----------

The response to an access is decoded in the setup phase and registered, so PREADY,
PRDATA and PSLVERR are driven from flops in the access phase. A transfer that does not
touch a held register completes with zero wait states.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Bus
     - Block
   * - setup
     - PSEL high, PENABLE low
     - offset decoded, read data or error captured
   * - access
     - PSEL and PENABLE high
     - PREADY high, PRDATA and PSLVERR valid
   * - next
     - idle or next setup
     - a write is visible in ``regs_all_cfg``

A write takes effect at the clock edge that ends its access phase, so ``regs_all_cfg``
shows the new value from the following cycle. Read data are sampled in the setup cycle.
PRDATA is zero for every write and for every access that ends in an error.

While the synchronized reset is asserted PREADY is low. The decode starts from PSEL
alone, so an access whose setup phase fell within reset is decoded in its first access
cycle after reset and completes one cycle later. An access in the first cycle after
reset therefore sees one wait state.

Errors
------

An access completes with PSLVERR high when its offset is not in the map (including any
offset with bits [1:0] nonzero), or when it writes a read-only register (ID or an
EVENT register). Such a write changes nothing. A read of COUNTER_CLEAR returns zero
without an error.

Held writes
-----------

A write to CTRL or to any WIN register is held, because a request already checked
against the old windows or enables may be presented on the request port.

1. In the setup cycle ``regs_queue_hold_req`` is set, and it stays high through the
   access phase.
2. PREADY stays low until ``queue_regs_hold_ack`` is high. The write completes in the
   first cycle in which the acknowledge is high, and PREADY is high in that cycle only.
3. ``regs_queue_hold_req`` falls at the edge that ends the access.
4. ``regs_queue_cfg_changed`` is high for exactly the one cycle after the access, which
   is the first cycle in which the new value is in ``regs_all_cfg``. It pulses after
   every held write, including one that writes the value already held.

The hold never completes without the acknowledge. The queue guarantees that the
acknowledge arrives once no request is presented.

Register map
------------

Offsets are in bytes. Every register is 32 bits wide and word aligned. Bits not listed
read as zero and ignore writes.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
   * - 0x000
     - ID
     - RO
     - 0x43504601
   * - 0x004
     - CTRL
     - RW, held
     - 0x0000001F
   * - 0x008
     - THETA
     - RW
     - 0x00200404
   * - 0x00C
     - EPOCH
     - RW
     - 0x00040800
   * - 0x010
     - EXTRACT
     - RW
     - 0x0000000A
   * - 0x014
     - CONF
     - RW
     - 0x000000F2
   * - 0x018
     - TRACKER
     - RW
     - 0x00000400
   * - 0x01C
     - ARBITER
     - RW
     - 0x00409A57
   * - 0x020
     - BASELINE
     - RW
     - 0x000042C2
   * - 0x024
     - COUNTER_CLEAR
     - WO
     - 0x00000000
   * - 0x040 + 16w
     - WIN\ *w*\ _BASE_LO
     - RW, held
     - 0x00000000
   * - 0x044 + 16w
     - WIN\ *w*\ _BASE_HI
     - RW, held
     - 0x00000000
   * - 0x048 + 16w
     - WIN\ *w*\ _LIMIT_LO
     - RW, held
     - 0xFFFFFFFF for w = 0, else 0
   * - 0x04C + 16w
     - WIN\ *w*\ _LIMIT_HI
     - RW, held
     - 0x80000FFF for w = 0, else 0
   * - 0x100 + 4e
     - EVENT\ *e*
     - RO
     - 0x00000000

There are four windows (w = 0 to 3) and 37 event registers (e = 0 to 36, the codes of
``cpf_event_e``). The offsets 0x028 to 0x03C, 0x080 to 0x0FC and 0x194 to 0xFFC are
unmapped.

Fields
------

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Reset
   * - CTRL
     - [0]
     - enable
     - 1
   * - CTRL
     - [4:1]
     - engine_enable, bit 1 + engine ID
     - 0xF
   * - CTRL
     - [8]
     - page_cross_allow
     - 0
   * - THETA
     - [5:0]
     - theta_miss_l1
     - 4
   * - THETA
     - [13:8]
     - theta_miss_l2
     - 4
   * - THETA
     - [23:16]
     - theta_cov, fraction of 256
     - 32
   * - EPOCH
     - [15:0]
     - epoch_length
     - 2048
   * - EPOCH
     - [19:16]
     - use_count
     - 4
   * - EXTRACT
     - [3:0]
     - offset_div
     - 10
   * - CONF
     - [1:0]
     - conf_init
     - 2
   * - CONF
     - [7:4]
     - probation_period
     - 15
   * - TRACKER
     - [11:0]
     - tracker_age
     - 1024
   * - ARBITER
     - [1:0], [3:2], [5:4], [7:6]
     - priority of correlation, stride, stream, spatial
     - 3, 1, 1, 1
   * - ARBITER
     - [15:8]
     - accuracy_high
     - 154
   * - ARBITER
     - [23:16]
     - accuracy_low
     - 64
   * - BASELINE
     - [2:0]
     - stride_degree
     - 2
   * - BASELINE
     - [7:4]
     - stride_distance
     - 12
   * - BASELINE
     - [10:8]
     - stream_degree
     - 2
   * - BASELINE
     - [15:12]
     - stream_distance
     - 4
   * - COUNTER_CLEAR
     - [0]
     - writing 1 clears every event counter
     - 0
   * - WIN_BASE_LO
     - [31:0]
     - base ppn[31:0]
     - 0
   * - WIN_BASE_HI
     - [11:0]
     - base ppn[43:32]
     - 0
   * - WIN_LIMIT_LO
     - [31:0]
     - limit ppn[31:0]
     - all ones for window 0
   * - WIN_LIMIT_HI
     - [11:0]
     - limit ppn[43:32]
     - all ones for window 0
   * - WIN_LIMIT_HI
     - [31]
     - window enable
     - 1 for window 0

The software header ``sw/include/cpf_regs.h`` gives the same offsets, shifts, masks
and reset values.

Event counters
--------------

Nine units report events on ``*_regs_events``, one 4-bit count per event code and
cycle. In every cycle each counter adds the sum of the nine counts for its code, so a
counter can advance by up to 135 in one cycle. The counters are 32 bits wide and wrap.

A write of 1 to COUNTER_CLEAR[0] clears every counter at the edge that ends its access.
The clear wins over the increment of that cycle, so the counts presented by the units in
the completing cycle are lost. Counts presented in the next cycle are added to zero.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Structure
     - Bits
     - Bytes
   * - configuration (``cpf_cfg_t``)
     - 462
     - 57.75
   * - event counters, 37 of 32 bits
     - 1,184
     - 148
   * - bus response and hold state
     - 45
     - 5.6
   * - reset synchronizer
     - 3
     - 0.4
