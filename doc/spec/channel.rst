Channel fetch, channel store and rotation
-----------------------------------------

The channel path reads each group's H and 1/sigma^2 from memory, feeds them
to the sorted QR, and keeps the QR output in one of two channel banks. At
each rotation slot the rotation unit reads the RE's sample and its group's
channel, forms y~ = Q1^H y and the column-scaled R, and hands a search job to
the dispatcher, or an erasure record to the egress when the sample or the
channel is missing.

Cycles are counted as in the verification plan. A signal is "on cycle n"
when it has that value at rising edge n, and a register written "on cycle n"
shows the new value from cycle n + 1.

Channel fetch
~~~~~~~~~~~~~

Memory layout
^^^^^^^^^^^^^

Group g of a descriptor occupies 128 bytes at ``h_base + 128*g``, which are
four 32-byte beats. Element (row, col) of the 8 x 4 matrix H, with row the
receive port and col the layer, is the 32-bit word at byte offset
4*(row*4 + col) of the group. I is in the low 16 bits and Q in the high 16
bits, both signed Q2.13. So beat b of the group holds rows 2b and 2b + 1,
and element (row, col) is bits ``32*((row mod 2)*4 + col) + 31`` down to
``32*((row mod 2)*4 + col)`` of beat row/2, which is exactly the packed
``iq_t``.

1/sigma^2 of group g is the 16-bit value (UQ12.4) at byte
``noise_base + 2*g``. One beat holds the values of 16 groups, and group g's
value is bits ``16*(g mod 16) + 15`` down to ``16*(g mod 16)`` of noise beat
g/16.

We require ``h_base`` to be a multiple of 128 and ``noise_base`` a multiple
of 32. The fetch unit ignores the low seven and five bits, so a misaligned
base reads as if those bits were zero.

Bursts
^^^^^^

Every read uses ID 0, so the memory returns bursts in issue order and the
fetch unit needs no reorder logic. ``arsize`` is 5, ``arburst`` INCR,
``arcache`` 0011 and ``arprot`` 000. At most eight bursts are outstanding. A
burst is outstanding from its address handshake to its last beat.

The unit walks the groups of a load in order with two pointers, the next
group whose H is to be read (h) and the first group whose noise beat is not
yet read (n). On every cycle on which it may issue, it issues:

- a noise burst if n <= h and n < G, with G the group count. It starts at
  the noise beat of group n and has min(16, beats left to the next 4 KB
  boundary, ceil((G - n)/16)) beats. n moves to the first group after the
  last beat read, or to G;
- otherwise an H burst if h < G. It starts at group h and reads
  min(4, G - h, groups left to the next 4 KB boundary, n - h) whole groups,
  four beats each. h moves past them.

A burst is therefore shortened, never split, at a 4 KB boundary, and the
next burst starts on the boundary. Because ``h_base`` is a multiple of 128,
an H burst always holds whole groups. Because a noise burst is issued ahead
of the H bursts of its groups and responses come back in order, every
group's 1/sigma^2 has arrived before its first H beat.

The unit may issue when a load is active and not all of it is issued, fewer
than eight bursts are outstanding, and its beat buffer (128 beats) has room
for every beat it has reserved plus the new burst. A burst whose last beat
arrives on the issue cycle no longer counts as outstanding, so a freed slot
is reused at once, and a beat reserves buffer space from the issue of its
burst until it leaves the buffer. The address channel is a register, so
``arvalid`` rises on the cycle after the issue. ``rready`` is high on every
cycle after reset, and the buffer credit is what throttles the reads.

With the QR ready, the unit sustains 0.5 beat per cycle when every burst is
outstanding for 256 cycles (eight 16-beat bursts in 256 cycles, a first
beat 240 cycles after the address handshake). A memory that takes 256
cycles to its first beat keeps each burst outstanding for 272 cycles, and
eight bursts then carry 128/272 = 0.47 beat per cycle.

QR stream
^^^^^^^^^

Beats leave the buffer in order, at up to one per cycle. A noise beat is
kept in a 16-beat noise store, and four H beats make a group. Each group
goes to the QR as one ``qr_in_t`` item on a valid/ready handshake, in group
order:

.. list-table:: ``qr_in_t`` fields for group g
   :header-rows: 1

   * - Field
     - Value
   * - ``bank``
     - bank of the load
   * - ``group``
     - g
   * - ``layers``, ``ports``, ``regularize``
     - from the descriptor
   * - ``error``
     - one of the group's four H beats or its noise beat had ``rresp`` not
       OKAY
   * - ``inv_noise``
     - 1/sigma^2 of the group
   * - ``h[row][col]``
     - element (row, col), or zero when row >= ports or col >= layers

The valid signal stays high with stable data until ready. When every
earlier group has been handed over by cycle b and the QR is idle, the
handshake of a group whose last H beat arrives on cycle b falls on a cycle
from b + 1 to b + 8. The exact cycle within that window is left free. The
QR must turn
every item into exactly one ``chan_group_t`` for the channel store, with the
same bank and group, because the fetch unit counts the groups it has in
flight per bank.

Descriptors and bank claims
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The register unit shows the head of the two-entry descriptor queue. A
descriptor's key is the 12-bit value {slot, symbol}. For two keys a and b we
say a is newer than b when (a - b) mod 4096 lies in 1 to 2047, and older
when it lies in 2048 to 4095.

The fetch unit holds up to two loads, at most one per bank, and fetches one
load at a time. On a cycle with no bind request it looks at the head:

- If a bind request has been seen since reset and the head is not newer
  than the key of the last request, the head is popped, discarded and
  counted, also while a load is being fetched.
- Otherwise, when the quiet time after reset has passed, no load is being
  fetched, no held load is released on the cycle and a bank is claimable,
  the head is popped into the lowest claimable bank and its fetch starts.
  A descriptor with a group count of 0 takes its bank and fetches
  nothing.

A bank is claimable when the unit holds no load in it, no load is being
fetched into it, the channel store reports it free
(``store_fetch_bank_busy`` low) and no group of the bank is between the
fetch unit and the store (from the QR handshake to
``store_fetch_written_valid``, or waiting in the fetch unit's output
register). A load stops being fetched when its last group enters the output
register. A claim is sent to the store
(``fetch_store_claim_valid``), which clears every valid bit of the bank and
records the load's layer count, port count and regularization flag.

The unit issues no read and claims no bank until ``rvalid`` has been low for
``MEM_LATENCY_MAX`` (256) consecutive cycles after reset. Until then, and
whenever no burst is outstanding, a beat that arrives is dropped. This keeps
responses to reads issued before a reset out of new loads.

Binding
^^^^^^^

The timing unit sends a bind request (``tim_bind_valid``) with the tag, slot
and symbol of a reloading strobe. The fetch unit answers on the next cycle
(``fetch_tim_bind_valid``). The answer is a hit when a held load has the
request's key, with that load's bank, layer count and port count, and a miss
otherwise. The loads held on the request cycle decide it, so a head that is
still in the queue never matches.

On the request cycle, every held load that is older than the request is
released. A released load that was never answered with a hit is discarded
and counted (``fetch_regs_desc_discard``, one pulse per load, on separate
cycles when two are discarded together). If a discarded load is the one
being fetched, its fetch stops, its beats in the buffer are dropped and its
outstanding bursts are drained and dropped. A released load that was
answered with a hit has served a live symbol, so its fetch runs to the end.

A load that was answered with a hit is also discarded, without being
counted, when the symbol table entry of the answered tag is valid with
``ignored`` set or with a live limit of 0 (an ignored strobe, an abort or a
flush from k = 0), unless the timing unit holds that bank for a slot
(``tim_hold_valid`` and ``tim_hold_bank``). That exception keeps a per-slot
load through an ignored strobe or an abort until the slot ends.

Errors
^^^^^^

A beat with ``rresp`` not OKAY marks its group, or for a noise beat the 16
groups it serves, as in error. The groups go to the QR with ``error`` set,
and the store keeps their valid bits clear, so their REs leave as
late-channel erasures. The unit pulses ``fetch_regs_axi_error`` once per
burst that had at least one error beat, on the cycle after its last beat.
A burst of a discarded load is not counted when its last beat arrives on
or after the discard cycle, and a burst that ended before the discard has
already been counted.

Reset
^^^^^

A reset clears every held load, the last request key, the outstanding
count, the buffer and the quiet counter. ``arvalid`` and ``rready`` are low
while the reset is asserted, and ``rready`` is high from the cycle after the
first clock edge out of reset. A descriptor pushed on the first cycle after
reset waits in the queue until the quiet time has passed, and the quiet
counter restarts on every cycle with ``rvalid`` high, so the first read
after reset is issued at least 256 cycles after the last stale beat.

Channel store
~~~~~~~~~~~~~

The store has two banks. Each bank holds, per group g (0 to 818), four
Q^H words, the R triangle (819 x 256) and a 40-bit
word with 1/sigma^2, sigma^2 and the permutation (819 x 40). All of it sits
in ``asd_ram_1p`` macros. A valid bit per group and bank is held in reset
flops. The bank also keeps the layer count, port count and regularization
flag of its load.

The Q^H words of a bank form one RAM of 3,276 words of 256 bits, with
sorted level L of group g at word 819 L + g, cut into 13 tiles of 256
words. The four words of a group are 819 words apart, more than a tile, so
each lies in a tile of its own and a whole group is read or written in one
cycle.

Writes
^^^^^^

The QR delivers ``chan_group_t`` with a one-cycle pulse
(``qr_store_valid``) at least 8 cycles apart, with no backpressure. The
group waits in a one-group write buffer. On the cycle after it arrives, it
is written to every RAM of its bank unless the rotation unit reads the same
bank on that cycle, in which case the read wins and the write waits one
cycle. Reads are at least two cycles apart, so a write never waits more than
one cycle. On the write cycle the group's valid bit is set, unless ``error``
is set, in which case nothing is written and the bit stays clear. Either way
the store pulses ``store_fetch_written_valid`` with the bank on the next
cycle.

A claim on cycle c is registered and clears all valid bits of its bank
and records its layer count, port count and regularization flag on cycle
c + 1, so a read on c + 2 or later sees the new state. The register keeps
the claim from fanning out to 819 valid bits in the cycle the fetch unit
decides it. The fetch unit never claims a bank with groups in flight, so a
claim and a write to the same bank never meet, and no RE is read from a
bank that is free for the writer, so no read falls between the claim and
its effect.

Reads
^^^^^

The rotation unit reads a group with ``rot_store_rd_valid``, bank and group
on cycle t. On cycle t + 1 the store returns the whole ``chan_group_t`` word
(``bank``, ``group`` and ``error`` are returned as zero), the valid bit as
it was on cycle t, and the bank's regularization flag, layer count and port
count. A read of a group at or above 819 returns a clear valid bit.

A group counts as on chip for a read on cycle t when its valid bit was set
on cycle t - 1 or earlier. For a group that the QR starts on cycle s,
``qr_store_valid`` is on s + 146 and the write on s + 147, or on s + 148
when the rotation unit reads the same bank on s + 147. A group written on
the cycle of its first read or later is missed by that read, so that RE
leaves as a late-channel erasure and the next RE of the group reads again.

For a group that meets the conditions of the handshake window (see QR
stream), with b the cycle of its last H beat, the first read that can find
it is on s_b + 148, where s_b is the first cycle at or after b + 5 on which
the QR can start a group. Every read from b + 168 on finds it, and a read
between the two may find the group or miss it.

Bank release
^^^^^^^^^^^^

A bank stays busy for the writer while any of these holds:

- a symbol table entry is valid, not ignored, without ``channel_miss``,
  names the bank, and its next k to rotate is below its live limit;
- ``tim_hold_valid`` is high and ``tim_hold_bank`` names the bank;
- the write buffer holds a group of the bank.

The next k to rotate of a tag is 0 while the entry is not valid, and becomes
k + 1 on each rotation progress event of the tag (``rot_store_done_valid``),
which the rotation unit sends on the cycle of the RE's group read, whether
or not it reads. ``store_fetch_bank_busy`` is registered. It is high on
cycle n when one of these held on cycle n - 1, so that the claim decision
of the fetch unit does not depend on the symbol table in the same cycle. A
bank is therefore released two cycles after the last group read of the
last symbol bound to it, after a flush two cycles after the read of the
last kept RE, and after an abort on the cycle after the live limits fall.

The register delays every release by one cycle, which can only postpone a
claim. It also delays the rise of the flag, and the rule that a bank busy
for the writer is never claimed still holds, because a bank only becomes
busy while the fetch unit already keeps it from being claimed:

- the entry of a reloading strobe names a bank from its decision on, and
  that bank holds the load answered at the strobe's bind request. The
  fetch unit keeps the load until a newer bind request, which comes at
  least 8 cycles after the next strobe and so after the decision;
- the entry of a strobe that does not reload names the bank of the slot
  hold, which is busy already, and the slot hold moves to a new bank only
  at a reloading decision, for the load just described;
- a group enters the write buffer from the QR, and the fetch unit counts
  it in flight until ``store_fetch_written_valid``.

A bound checker asserts that no claim meets a bank that is busy on the
claim cycle itself.

A reset clears the valid bits, the write buffer and the per-tag progress.
RAM contents are kept but can no longer be read as valid.

The valid bits and the layer count, port count and regularization flag of
each bank take their reset from a flop that releases one cycle after
``rst_n``, so that the reset port reaches only the write buffer and its
write enables, the claim register, the per-tag progress and the output
registers. Only a registered claim or a write from the write buffer
changes the delayed flops. Both registers leave reset with ``rst_n`` and
are empty on the first cycle after the release. A claim or a group that
arrives on that cycle takes effect one cycle later as usual, and the later
release is not seen at the ports. In the block the first claim comes after
the quiet time of the fetch unit, and the first group later still.

Rotation
~~~~~~~~

The rotation unit handles one RE per rotation slot. Slots are at least two
cycles apart, and a new RE can enter on every second cycle.

Timeline
^^^^^^^^

For the slot pulse of RE k of tag t on cycle R_k:

.. list-table:: Rotation timeline
   :header-rows: 1

   * - Cycle
     - Step
   * - R_k
     - slot pulse; the tag's symbol table entry is sampled
   * - R_k + 1
     - RE buffer read request (tag, k), group index
   * - R_k + 2
     - group read from the channel store when needed, progress event
   * - R_k + 3
     - RE buffer and store answers; the group register set is loaded
   * - R_k + 4 to R_k + 8
     - products for levels 0 and 1, then 2 and 3; sums, rounding; per-group
       values when the set was loaded on R_k + 3
   * - R_k + 9
     - ``rot_disp_job_valid`` or ``rot_egr_erase_valid``

The rotation latency is therefore 9 cycles. Exactly one of the two outputs
is pulsed on R_k + 9 for every slot, unless the RE has been flushed or
aborted in the meantime.

The RE buffer (``asd_re_ingest``) answers a request made on cycle t on cycle
t + 2 with ``ing_rot_rd_hit`` and the eight samples. The hit is set when the
entry held exactly that (tag, k), and the entry is freed in that case. A
request is made for every slot, including one that is later flushed, so
every entry is freed at its slot.

The group index is g = floor(k / size) for a group size of 4, 6 or 12. The
hardware forms it as k >> 2, (k * 10923) >> 16 or ((k * 10923) >> 16) >> 1,
which is exact for every k below 4096.

Group register set
^^^^^^^^^^^^^^^^^^

The unit keeps one group register set with its key (tag, bank, g). On cycle
R_k + 2 it reads the store when the symbol has no ``channel_miss`` and
either the key differs, the set is not loaded, or k = 0. The set is loaded
on R_k + 3 if the returned valid bit is set. If it is clear, the set is
marked not loaded and the RE is an erasure. Because the next RE of a group
reads again while the set is not loaded, a group that lands late is used by
the first RE whose read sees its valid bit set.

The new set is loaded while the RE ahead, two or more cycles earlier, is
still in its products. That RE reads the set for the last time on its own
R + 5, which is at the latest the new RE's R_k + 3, and the load takes
effect at the end of that cycle, so it never disturbs it.

The per-group values (scaled R, clip, bias, c0, level modulations,
1/sigma^2 and the permutation) are formed once for each loaded set and
held for the REs of the group:

- R_k + 4 and R_k + 5: the rounded products for one half of the scaled R
  entries and bias levels each, from the set and the loading RE's symbol
  entry, which are both stable on these two cycles;
- R_k + 5 and R_k + 6: the square of the scaled R_00 and c0, from the
  rounded diagonal and bias;
- R_k + 6: saturation and the layer limits, and every held value is
  replaced at the end of the cycle.

The RE ahead reads the held values on its own R + 8, at the latest the new
RE's R_k + 6, before they change. Every later RE of the group matches the
key of the same tag, so the symbol entry that formed the values is its own.

A reset clears the pipeline and marks the set not loaded. An RE whose slot
falls on the first cycle after reset is handled normally.

Erasures
^^^^^^^^

An RE becomes an erasure record (``erasure_t``) to the egress with:

- reason ``ERASE_SAMPLE`` when the RE buffer answers without a hit;
- otherwise reason ``ERASE_CHANNEL`` when the entry has ``channel_miss`` or
  the group's valid bit was clear at the read on R_k + 2. The unit also
  pulses ``rot_regs_late_channel`` on R_k + 9 in this case.

An erasure record carries seq, tag and k of the slot. An RE that is not an
erasure becomes a job.

Flush and abort
^^^^^^^^^^^^^^^

An RE whose k is at or above its tag's live limit on cycle R_k + 8 is
dropped. It produces neither a job nor an erasure, but its RE buffer request
and progress event are still made. The timing unit lowers a limit below an RE
that already has its slot on an abort and on an overlap flush that cuts the
older symbol on its output timeline (see Overlap check and flush in the
timing section), so this drops the REs in flight when either arrives.

Arithmetic
^^^^^^^^^^

Let L = ``cfg.layers`` and N = ``cfg.ports`` of the tag's entry. y[p] is the
sample of port p, taken as zero for p >= N. Q^H[l][p] = ``qh[l][p]`` and
R = ``r`` of the group. All arithmetic is on integers, with the fixed-point
formats of the package.

Rotated sample, for level l < L (y~[l] is zero for l >= L):

.. code-block:: text

   acc_i = sum over p < 8 of (qh.i*y.i - qh.q*y.q)     exact, LSB 2^-27
   acc_q = sum over p < 8 of (qh.i*y.q + qh.q*y.i)
   y~.i  = sat18((acc_i + 2^14) >> 15)                  Q5.12
   y~.q  = sat18((acc_q + 2^14) >> 15)

Here ``>>`` is an arithmetic shift (a floor), so ties round up, and
sat18 clamps to -131072 .. 131071. With y = a + jb and Q^H = c + jd, the
hardware forms each product as [c(a - b) + b(c - d)] + j[d(a + b) +
b(c - d)] (the three-multiplier complex product, section 6.2.2 of the
dissertation), which equals the exact product above. The 96 real products
of an RE are spread over 48 radix-4 Booth multipliers in two cycles, with the
sample operands (a - b, a + b and b) recoded once and shared by every level.
Each sum of eight products, with its rounding constant, is one adder tree.

Constellation factors, one table entry per modulation:

.. list-table:: Constant table
   :header-rows: 1

   * - Modulation
     - c (UQ0.16)
     - c^2 (UQ0.16)
     - largest N(s)
   * - QPSK
     - 46341
     - 32768
     - 2
   * - 16-QAM
     - 20724
     - 6554
     - 18
   * - 64-QAM
     - 10112
     - 1560
     - 98
   * - 256-QAM
     - 5026
     - 386
     - 450

c is round(2^16 / sqrt(2(M - 1)/3)) and c^2 is round(2^16 * 3 / (2(M - 1))),
both to the nearest integer. The largest N(s) is 2(sqrt(M) - 1)^2.

Level modulations. ``level_mods[l]`` = ``cfg.mods[perm[l]]`` for l < L, and
MOD_QPSK for l >= L. c_l and c2_l below are the table entries of
``level_mods[l]``.

Scaled R. Column j is scaled by c_j. For an entry x of column j (the
diagonal ``diag[j]`` or each component of ``upper`` entry (i, j)):

.. code-block:: text

   rs = sat18((x * c_j + 2^13) >> 14)                   Q5.10 to Q5.12

Entries in a row or column at or above L are zero.

Clip, bias and c0, with sigma^2 = ``noise`` (UQ4.12) of the group:

.. code-block:: text

   clip    = noise * cfg.search_clip                    LSB 2^-16, exact
   bias[l] = (noise * c2_l + 2^11) >> 12                l < L, else 0
   c0      = rs_00^2 - 256 * bias[0]                    LSB 2^-24, exact

bias has the LSB 2^-16 per unit of N(s). When the bank's load has
``regularize`` clear, bias is zero. rs_00 is the scaled diagonal entry of
level 0 (``r.diag[0]`` of the job), so c0 is formed from the same rounded
value that the search multiplies with b, and it is a signed 36-bit value.

Job fields
^^^^^^^^^^

.. list-table:: ``job_t`` as formed by the rotation unit
   :header-rows: 1

   * - Field
     - Value
   * - ``seq``, ``tag``, ``k``
     - from the slot record
   * - ``deadline``
     - R_k + ``cfg.latency`` - ``input_lead`` - E_TAIL, modulo 2^32
   * - ``layers``
     - ``cfg.layers``
   * - ``level_mods``, ``y``, ``r``, ``clip``, ``bias``, ``c0``
     - as above
   * - ``inv_noise``, ``perm``
     - from the group

Model vectors
~~~~~~~~~~~~~

``python3 dv/model/gen_vectors.py rotate --seed S --count N`` writes N
random cases to standard output, one line each. The first line is a comment
naming the generator. The fields are separated by spaces, and every hex
field is the packed value of its package type without a prefix:

.. code-block:: text

   rot layers ports mods search_clip regularize group sample y r clip bias c0 level_mods

.. list-table:: Rotation vector fields
   :header-rows: 1

   * - Field
     - Format
   * - ``layers``, ``ports``, ``regularize``
     - decimal
   * - ``mods``
     - hex, ``mod_vec_t``
   * - ``search_clip``
     - hex, 8 bits
   * - ``group``
     - hex, ``chan_group_t`` as read from the store
   * - ``sample``
     - hex, ``iq_t [MAX_PORTS-1:0]``, ports at or above ``ports`` nonzero
   * - ``y``, ``r``
     - hex, ``yt_t [MAX_LAYERS-1:0]`` and ``rs_tri_t``
   * - ``clip``
     - hex, ``PED_W`` bits
   * - ``c0``
     - hex, ``C0_W`` bits, two's complement
   * - ``bias``
     - hex, ``logic [MAX_LAYERS-1:0][BIAS_W-1:0]``
   * - ``level_mods``
     - hex, ``mod_e [MAX_LAYERS-1:0]``

The cases should cover every modulation on every level, one to four layers,
two to eight ports, both regularization settings, full-scale Q^H and
samples that drive y~ into saturation, and noise values of 0 and 65535.

Ports
~~~~~

``asd_chan_fetch``
^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and reset
   * - ``regs_fetch_desc_valid``
     - in
     - 1
     - queue head valid
   * - ``regs_fetch_desc``
     - in
     - ``chan_desc_t``
     - queue head
   * - ``fetch_regs_desc_pop``
     - out
     - 1
     - pop the head
   * - ``fetch_regs_desc_discard``
     - out
     - 1
     - one descriptor discarded
   * - ``fetch_regs_axi_error``
     - out
     - 1
     - one burst with an error response
   * - ``tim_bind_valid``
     - in
     - 1
     - bind request
   * - ``tim_bind_tag``
     - in
     - ``sym_tag_t``
     - tag of the strobe
   * - ``tim_bind_slot``
     - in
     - 8
     - slot
   * - ``tim_bind_symbol``
     - in
     - 4
     - symbol
   * - ``fetch_tim_bind_valid``
     - out
     - 1
     - answer, the cycle after the request
   * - ``fetch_tim_bind_hit``
     - out
     - 1
     - a held load matched
   * - ``fetch_tim_bind_bank``
     - out
     - 1
     - its bank
   * - ``fetch_tim_bind_layers``
     - out
     - 3
     - its layer count
   * - ``fetch_tim_bind_ports``
     - out
     - 4
     - its port count
   * - ``tim_sym_table``
     - in
     - ``sym_entry_t [4]``
     - symbol table
   * - ``tim_hold_valid``, ``tim_hold_bank``
     - in
     - 1, 1
     - bank held for a slot
   * - ``fetch_store_claim_valid``
     - out
     - 1
     - a bank is claimed for a new load
   * - ``fetch_store_claim_bank``
     - out
     - 1
     - the bank
   * - ``fetch_store_claim_layers``, ``_ports``, ``_regularize``
     - out
     - 3, 4, 1
     - the load's counts and flag
   * - ``store_fetch_bank_busy``
     - in
     - 2
     - bank in use by readers or the write buffer
   * - ``store_fetch_written_valid``, ``store_fetch_written_bank``
     - in
     - 1, 1
     - a group left the store's write buffer
   * - ``fetch_qr_valid``, ``qr_fetch_ready``, ``fetch_qr_group``
     - out, in, out
     - 1, 1, ``qr_in_t``
     - group stream to the QR
   * - ``m_axi_ch_*``
     - 
     - 
     - AR and R channels as in the port list of ``asd_top``

``asd_chan_store``
^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and reset
   * - ``qr_store_valid``, ``qr_store_group``
     - in
     - 1, ``chan_group_t``
     - group from the QR
   * - ``fetch_store_claim_*``
     - in
     -
     - claim from the fetch unit
   * - ``store_fetch_bank_busy``
     - out
     - 2
     - bank busy
   * - ``store_fetch_written_valid``, ``store_fetch_written_bank``
     - out
     - 1, 1
     - group left the write buffer
   * - ``tim_sym_table``
     - in
     - ``sym_entry_t [4]``
     - symbol table
   * - ``tim_hold_valid``, ``tim_hold_bank``
     - in
     - 1, 1
     - bank held for a slot
   * - ``rot_store_rd_valid``, ``rot_store_rd_bank``, ``rot_store_rd_group``
     - in
     - 1, 1, ``group_t``
     - group read
   * - ``store_rot_rd_data``
     - out
     - ``chan_group_t``
     - group, the cycle after the read
   * - ``store_rot_rd_group_valid``
     - out
     - 1
     - the group's valid bit
   * - ``store_rot_rd_regularize``, ``_layers``, ``_ports``
     - out
     - 1, 3, 4
     - the bank's load
   * - ``rot_store_done_valid``, ``rot_store_done_tag``, ``rot_store_done_k``
     - in
     - 1, ``sym_tag_t``, ``re_index_t``
     - rotation progress

``asd_rotate``
^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and reset
   * - ``tim_now``
     - in
     - ``cycle_t``
     - cycle counter
   * - ``tim_sym_table``
     - in
     - ``sym_entry_t [4]``
     - symbol table
   * - ``tim_rot_slot_valid``, ``tim_rot_slot``
     - in
     - 1, ``re_slot_t``
     - rotation slot
   * - ``rot_ing_rd_valid``, ``rot_ing_rd_tag``, ``rot_ing_rd_k``
     - out
     - 1, ``sym_tag_t``, ``re_index_t``
     - RE buffer read
   * - ``ing_rot_rd_hit``, ``ing_rot_rd_sample``
     - in
     - 1, ``iq_t [8]``
     - RE buffer answer, two cycles after the read
   * - ``rot_store_rd_*``, ``store_rot_rd_*``, ``rot_store_done_*``
     -
     -
     - channel store read and progress
   * - ``rot_disp_job_valid``, ``rot_disp_job``
     - out
     - 1, ``job_t``
     - job
   * - ``rot_egr_erase_valid``, ``rot_egr_erase``
     - out
     - 1, ``erasure_t``
     - erasure record
   * - ``rot_regs_late_channel``
     - out
     - 1
     - one late-channel erasure
