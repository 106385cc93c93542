Registers
---------

The register unit (``asd_regs``) is an APB4 slave with a 12-bit byte
address and 32-bit registers. It holds the staged and active symbol
configuration, the static input lead, the channel descriptor queue, the
control and status bits, the event counters and the interrupt logic.

APB access
~~~~~~~~~~

Every access takes exactly two cycles, a setup cycle (``psel`` high,
``penable`` low) and an access cycle, with no wait state. ``pready`` is
driven from a flop and is high on the access cycle only, so back-to-back
accesses run at one access per two cycles. Address bits 1:0 are ignored and
``pprot`` is not used.

- A read returns the register value on the setup cycle. An update on that
  cycle is seen by the next read.
- A write takes effect on the edge that ends the access cycle, and the
  register holds the new value from the next cycle.
- ``pstrb`` selects the bytes a write changes. A bit with a side effect
  (ARM, ABORT, PUSH, a W1C bit) acts only if its byte is strobed. A write to
  a counter clears it if any strobe bit is set. A write with ``pstrb`` of 0
  changes no byte, but it still counts as a staged write (it clears ARM).
- An unmapped address gives ``pslverr`` high with ``pready`` on the access
  cycle, a read of 0 and no write. Writes to read-only registers are ignored
  without an error.
- While the synchronized reset is asserted ``pready`` is low. An access
  under way when ``rst_n`` falls is lost only to a master that is reset
  with the block. A master that keeps running holds it, and it completes on
  r + 3 as below, so a read returns the reset value and a write takes
  effect once, on the registers after the reset. Software that resets the
  block alone must let such a write complete before it programs the block
  again. If a master holds ``psel`` and ``penable`` through the release of
  reset, ``pready`` rises on cycle r + 3 (with ``rst_n`` high from cycle r),
  one cycle after the synchronized reset is released, and completes that
  access. An access whose setup cycle is r + 2 completes on r + 3 without a
  wait state. An access whose setup cycle is r + 1, the last cycle of the
  synchronized reset, has its access cycle on r + 2 with ``pready`` low and
  also completes on r + 3. Such a read returns the reset value, and such a
  write takes effect on the edge that ends r + 3.

Register map
~~~~~~~~~~~~

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
   * - 0x000
     - ID
     - RO
     - 0x4153_4401
   * - 0x004
     - CTRL
     - RW
     - 0x0000_0000
   * - 0x008
     - STATUS
     - RO
     - see below
   * - 0x00C
     - INPUT_LEAD
     - RW
     - 0x0000_0080
   * - 0x010
     - IRQ_RAW
     - W1C
     - 0x0000_0000
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0x0000_0000
   * - 0x018
     - IRQ_STATUS
     - RO
     - 0x0000_0000
   * - 0x040
     - CFG_LAYOUT
     - RW, staged
     - 0x0020_FF84
   * - 0x044
     - CFG_RE_COUNT
     - RW, staged
     - 0x0000_0CCC
   * - 0x048
     - CFG_LATENCY
     - RW, staged
     - 0x0000_0400
   * - 0x04C
     - CFG_PACING
     - RW, staged
     - 0x0003_A000
   * - 0x050
     - CFG_SEARCH
     - RW, staged
     - 0x0000_8040
   * - 0x054
     - CFG_BUDGET
     - RW, staged
     - 0x0010_0054
   * - 0x058
     - CFG_POOL
     - RW, staged
     - 0x83FF_0100
   * - 0x05C
     - CFG_LLR
     - RW, staged
     - 0x0000_7F40
   * - 0x060
     - CFG_ARM
     - RW
     - 0x0000_0000
   * - 0x080 to 0x09C
     - ACT_LAYOUT to ACT_LLR
     - RO
     - as the staged set
   * - 0x0C0
     - DESC_ID
     - RW
     - 0x0000_0000
   * - 0x0C4
     - DESC_H_BASE
     - RW
     - 0x0000_0000
   * - 0x0C8
     - DESC_NOISE_BASE
     - RW
     - 0x0000_0000
   * - 0x0CC
     - DESC_SHAPE
     - RW
     - 0x0000_0000
   * - 0x0D0
     - DESC_PUSH
     - W, reads count
     - 0x0000_0000
   * - 0x100 to 0x140
     - counters
     - RO, write clears
     - 0x0000_0000

Every other offset is unmapped. Unused bits read 0.

Control, status and input lead
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: CTRL, STATUS and INPUT_LEAD fields
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - CTRL
     - 0
     - ENABLE
     - strobes are sampled while set
   * - CTRL
     - 1
     - ABORT
     - write 1 to abort every in-flight symbol, reads 0
   * - STATUS
     - 0
     - ENABLED
     - copy of CTRL.ENABLE
   * - STATUS
     - 1
     - IDLE
     - no valid symbol table entry and no strobe check running
   * - STATUS
     - 2
     - ARMED
     - the staged set is armed
   * - STATUS
     - 5:4
     - DESC_COUNT
     - descriptors in the queue, 0 to 2
   * - STATUS
     - 11:8
     - LIVE
     - valid symbol table entries, one bit per tag
   * - INPUT_LEAD
     - 15:0
     - F
     - static input lead in cycles

Clearing ENABLE stops the sampling of strobes and nothing else. Symbols in
flight run to their end. INPUT_LEAD can be written only while ENABLE is
clear. A write while ENABLE is set is ignored and sets ``LEAD_WRITE``.

An abort written on the access cycle W is sampled by the timing unit on
W + 1. A write that sets ENABLE and ABORT together does both.

Staged and active configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Software writes the staged set (0x040 to 0x05C) and then writes CFG_ARM bit
0 with 1. An accepted strobe (see the timing section) on a cycle on which
ARM is set copies the whole staged set into the active set on the edge that
ends the strobe cycle, and clears ARM. A strobe while ARM is clear leaves
the active set as it is. Any write to a staged register clears ARM. The
active set can be read back at the staged offset plus 0x40. Writing CFG_ARM
bit 0 with 0 disarms.

.. list-table:: Staged configuration fields (``sym_cfg_t``)
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Default
   * - CFG_LAYOUT
     - 2:0
     - layers
     - 4
   * - CFG_LAYOUT
     - 7:4
     - ports
     - 8
   * - CFG_LAYOUT
     - 9:8, 11:10, 13:12, 15:14
     - mods of layers 0 to 3 (0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM)
     - 3, 3, 3, 3
   * - CFG_LAYOUT
     - 16
     - per_slot (channel granularity, 0 per symbol)
     - 0
   * - CFG_LAYOUT
     - 21:20
     - group_size (0 for 4, 1 for 6, 2 for 12)
     - 2
   * - CFG_RE_COUNT
     - 12:0
     - re_count
     - 3,276
   * - CFG_LATENCY
     - 15:0
     - latency L
     - 1,024
   * - CFG_PACING
     - 31:0
     - pacing P, unsigned 16.16
     - 0x0003_A000 (3.625)
   * - CFG_SEARCH
     - 0
     - search_mode (0 DF, 1 K-best)
     - 0
   * - CFG_SEARCH
     - 7:4
     - kbest_k
     - 4
   * - CFG_SEARCH
     - 15:8
     - search_clip, UQ4.4
     - 0x80 (8.0)
   * - CFG_BUDGET
     - 8:0
     - allowance A
     - 84
   * - CFG_BUDGET
     - 24:16
     - floor_nodes
     - 16
   * - CFG_POOL
     - 8:0
     - cap_nodes
     - 256
   * - CFG_POOL
     - 23:16
     - window N
     - 255
   * - CFG_POOL
     - 27:24
     - share_shift s
     - 3
   * - CFG_POOL
     - 31
     - carry_over
     - 1
   * - CFG_LLR
     - 7:0
     - llr_scale, UQ4.4
     - 0x40 (4.0)
   * - CFG_LLR
     - 14:8
     - llr_clip
     - 127
   * - CFG_LLR
     - 17:16
     - bit_order
     - 0

The default allowance of 84 nodes is 24 PEs times P = 3.625 (87 node visits
per RE) less three nodes of context overhead per RE. The defaults pass every
strobe check, in DF and in K-best with K = 4.

The default LLR scale of 4.0 gives LLRs with two fractional bits (a step of
0.25 in natural-log units), the soft-input format of a typical LDPC decoder.
With the default search clip of 8.0 the largest LLR from the search is then
32 LSB, so the search clip spans 32 steps and the LLR clip of 127 does not
act at the defaults.

Channel descriptor queue
~~~~~~~~~~~~~~~~~~~~~~~~

Software writes the four descriptor registers and then writes DESC_PUSH bit
0 with 1, which appends the descriptor to a two-entry queue. The descriptor
registers keep their values, so a second push of the same fields needs only
the fields that change. The channel fetch unit sees the head entry and pops
it.

.. list-table:: Descriptor fields (``chan_desc_t``)
   :header-rows: 1

   * - Register
     - Bits
     - Field
   * - DESC_ID
     - 7:0
     - slot
   * - DESC_ID
     - 11:8
     - symbol
   * - DESC_H_BASE
     - 31:0
     - h_base, byte address
   * - DESC_NOISE_BASE
     - 31:0
     - noise_base, byte address
   * - DESC_SHAPE
     - 2:0
     - layers
   * - DESC_SHAPE
     - 7:4
     - ports
   * - DESC_SHAPE
     - 8
     - regularize
   * - DESC_SHAPE
     - 13:12
     - group_size (0 for 4, 1 for 6, 2 for 12)
   * - DESC_SHAPE
     - 25:16
     - group_count, 0 to 1,023. A load of more than MAX_GROUPS groups is
       fetched whole, and the store drops its groups from MAX_GROUPS on.
   * - DESC_PUSH
     - 0
     - write 1 to push
   * - DESC_PUSH
     - 1:0 (read)
     - entries in the queue

A push is accepted when the queue holds fewer than two entries, or when the
fetch unit pops on the same cycle. The fetch unit pops only while
``regs_fetch_desc_valid`` is high. A push to a full queue with no pop is
refused: the queue is unchanged, the push has no other effect and
``DESC_FULL`` is set. The access still completes without ``pslverr``.

Interrupts
~~~~~~~~~~

IRQ_RAW holds one sticky bit per event, set by the event and cleared by
writing 1. ``irq`` is high while any bit of IRQ_RAW AND IRQ_ENABLE is set,
and IRQ_STATUS reads that AND.

An IRQ_RAW bit and a counter take an event pulse on the edge that ends the
pulse's cycle p, so a read with its setup phase on p + 1 or later sees it.
``irq`` follows IRQ_RAW in the same cycle and rises on p + 1 when the bit is
enabled. The interrupt and counter tables give p against the cause of the
event at the ports, with T the strobe time (see the timing section), W the
access cycle of the APB write, c the cycle on which a beat is accepted, b
the cycle of the last beat of a burst, and R_k and O_k the rotation and
output slots of RE k. Where the table gives a range, p may fall on any cycle
in it, and a test must not depend on a read or a clear within the range.

.. list-table:: Interrupt bits
   :header-rows: 1

   * - Bit
     - Name
     - Set by
     - Pulse p
   * - 0
     - CFG_ERROR
     - a strobe ignored for an invalid configuration
     - T + 49
   * - 1
     - STROBE_REFUSED
     - a strobe refused by the timing unit
     - T + 1
   * - 2
     - DESC_MISS
     - a reload strobe without a matching descriptor
     - T + 49
   * - 3
     - DESC_DISCARD
     - a descriptor discarded unused (a stale head, or a load released
       without a hit)
     - d to d + 7, with d the bind request (T + 8) that releases the load,
       or the pop of the stale head
   * - 4
     - DESC_FULL
     - a push to a full descriptor queue
     - W of the push
   * - 5
     - LEAD_WRITE
     - a write to INPUT_LEAD while enabled
     - W
   * - 6
     - ABORT
     - a software abort or a fatal error
     - W + 2 of the CTRL write, or O_k - 6 after a read miss of RE k
   * - 7
     - FATAL
     - a reorder-buffer entry missing or stale at read
     - O_k - 7
   * - 8
     - AXI_ERROR
     - an AXI error response on a channel read
     - b + 1
   * - 9
     - OVERFLOW
     - an output word dropped at a full egress FIFO
     - O_k - 1
   * - 10
     - FLUSH
     - an overlap flush
     - T + 49 + j of the cutting strobe, with j the tag of the cut symbol
   * - 11
     - ERASURE
     - an erasure word written to the egress FIFO
     - O_k - 1
   * - 12
     - DEADLINE_MISS
     - a search deadline miss
     - R_k + 11 to O_k - 157

Counters
~~~~~~~~

Every counter is 32 bits wide, saturates at 0xFFFF_FFFF and is cleared by a
write with any strobe bit set. NODES adds the node count of each result, the
others add one per event. A counter takes its pulses as the interrupt bits
do.

.. list-table:: Counters
   :header-rows: 1

   * - Offset
     - Name
     - Counts
     - Pulse p
   * - 0x100
     - LATE_SAMPLE
     - beats accepted after their ingest deadline
     - c + 1, or the write cycle for a drop at the write
   * - 0x104
     - LATE_CHANNEL
     - REs turned into erasures for a missing channel group
     - R_k + 9
   * - 0x108
     - DESC_MISS
     - reload strobes without a matching descriptor
     - T + 49
   * - 0x10C
     - DUPLICATE
     - duplicate beats
     - c + 1, or the write cycle for a drop at the write
   * - 0x110
     - SEQUENCE
     - beats out of subcarrier order
     - c + 1, or the write cycle for a drop at the write
   * - 0x114
     - PAST_LIMIT
     - beats dropped at or past their symbol's live limit
     - c + 1, or the write cycle for a drop at the write
   * - 0x118
     - DEADLINE_MISS
     - REs without a context in time for a leaf
     - R_k + 11 to O_k - 157
   * - 0x11C
     - ERASURES
     - erasure words written to the egress FIFO
     - O_k - 1
   * - 0x120
     - FLUSHES
     - symbols cut by an overlap flush
     - T + 49 + j, as FLUSH
   * - 0x124
     - EGRESS_DROPS
     - words dropped at a full egress FIFO
     - O_k - 1
   * - 0x128
     - AXI_ERRORS
     - channel read bursts with an error response
     - b + 1
   * - 0x12C
     - SYMBOLS
     - accepted symbols that were not ignored
     - T + 49
   * - 0x130
     - RES_OUT
     - output words taken by the sink
     - the cycle the word is taken on ``m_axis_llr``
   * - 0x134
     - NODES
     - node visits of finished searches
     - R_k + 31 to O_k - 16
   * - 0x138
     - CFG_ERRORS
     - strobes ignored for an invalid configuration
     - T + 49
   * - 0x13C
     - REFUSED
     - strobes refused by the timing unit
     - T + 1
   * - 0x140
     - DESC_DISCARDS
     - descriptors discarded unused (a stale head, or a load released
       without a hit)
     - d to d + 7, as DESC_DISCARD

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - commit and a staged write on the same cycle
     - the commit copies the staged set as it was before the write, the
       write then lands in the staged set, and ARM is clear afterwards
   * - commit and a CFG_ARM write of 1 on the same cycle
     - the commit copies the staged set and ARM is set afterwards
   * - strobe on the access cycle of an ARM write
     - ARM is sampled before the write, so an unarmed set is not committed
       by that strobe
   * - strobe on the access cycle of a CTRL write
     - the strobe sees ENABLE as it was before the write
   * - push to a full queue on a cycle the fetch unit pops
     - the push is accepted, the pop removes the head and the new entry
       becomes the tail
   * - push to a full queue without a pop
     - refused, ``DESC_FULL`` set
   * - counter read on an increment cycle
     - the read returns the value before the increment, and the increment
       is kept
   * - counter clear on an increment cycle
     - the counter reads 1 (or the node count) afterwards, so no event is
       lost
   * - W1C on the cycle the same bit is set
     - the bit stays set
   * - abort and strobe on the same cycle
     - the strobe is processed in full (see the timing section)

Module ports
~~~~~~~~~~~~

The APB ports of ``asd_regs`` are those of the top level without
``s_apb_pprot``. Every event input is a one-cycle pulse.

.. list-table:: Other ports of ``asd_regs``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``irq``
     - out
     - 1
     - interrupt
   * - ``tim_regs_commit``
     - in
     - 1
     - accepted strobe
   * - ``regs_tim_cfg``
     - out
     - ``sym_cfg_t``
     - active set
   * - ``regs_tim_input_lead``, ``regs_tim_enable``, ``regs_tim_abort``
     - out
     - 16, 1, 1
     - F, ENABLE, abort pulse on W + 1
   * - ``tim_regs_idle``, ``tim_regs_live``
     - in
     - 1, 4
     - STATUS fields
   * - ``tim_regs_cfg_error``, ``tim_regs_refused``, ``tim_regs_desc_miss``,
       ``tim_regs_flush``, ``tim_regs_abort``, ``tim_regs_symbol``
     - in
     - 1 each
     - timing events
   * - ``regs_fetch_desc_valid``, ``regs_fetch_desc``
     - out
     - 1, ``chan_desc_t``
     - queue head
   * - ``fetch_regs_desc_pop``
     - in
     - 1
     - pop the head
   * - ``fetch_regs_desc_discard``, ``fetch_regs_axi_error``
     - in
     - 1 each
     - fetch events
   * - ``ing_regs_late``, ``ing_regs_duplicate``, ``ing_regs_sequence``,
       ``ing_regs_past_limit``
     - in
     - 1 each
     - ingest events
   * - ``rot_regs_late_channel``
     - in
     - 1
     - late-channel erasure
   * - ``disp_regs_deadline_miss``
     - in
     - 1
     - search deadline miss
   * - ``llr_regs_nodes_valid``, ``llr_regs_nodes``
     - in
     - 1, 9
     - node count of a result
   * - ``egr_regs_erasure``, ``egr_regs_drop``, ``egr_regs_word``,
       ``egr_regs_fatal``
     - in
     - 1 each
     - egress events

Software header
~~~~~~~~~~~~~~~

``sw/asd_regs.h`` gives every offset, field mask and shift of this map for C
software.
