RE ingest and RE buffer
-----------------------

The ingest unit (``asd_re_ingest``) takes one RE per beat from
``s_axis_re``, checks it against the symbol table and writes it into the RE
buffer, where it waits for the rotation unit to read it at its rotation
slot. The buffer has 1,024 entries, and RE k of any symbol uses entry
k mod 1,024. Every entry has a valid bit in a reset flop. Everything else
about an entry is in RAM: the samples and a record of the RE that was
written there (its tag, k[11:10] and the era of its tag, see below). The
samples sit in two RAM banks behind the two-port wrapper
(``asd_ram_1r1w``, one read and one write port), even k in bank 0 and odd
k in bank 1, entry address k[9:1]. Each bank keeps its records in a record
RAM of its own, and a third record RAM (the hold copy, 1,024 records)
holds the same records for the check of an incoming beat. A beat is
written into its bank, the bank's record RAM and the hold copy on the
cycle it leaves the holding register, and a rotation read of the same bank
on that cycle uses the read port, so a read and a write never wait for
each other and the sample banks have no write buffer.

Record RAMs
~~~~~~~~~~~

Up to three records are read on a cycle (one per bank and one from the
hold copy), so the records are kept three times. A record RAM
(``asd_re_records``) is one ``fakeregfile_128x64`` macro, whose write port
has a bit mask, and packs the 7-bit records of entries 128 apart into one
row. Record address a is in row a[6:0] and slot a[n-1:7]:

.. list-table:: Record RAMs
   :header-rows: 1

   * - RAM
     - Records
     - Slots per row
     - Read address
   * - records of bank 0
     - 512, even k
     - 4
     - rotation read of the bank, or its scrub pointer
   * - records of bank 1
     - 512, odd k
     - 4
     - rotation read of the bank, or its scrub pointer
   * - hold copy
     - 1,024
     - 8
     - entry of the offered beat, on cycles with ``tvalid``

The unit takes 35 RAM macros, 32 for the samples and 3 for the records.

The macro returns no defined row when it writes the row it reads, and a
masked write of one record would spoil the read of every other record in
that row. A record RAM therefore never writes the row being read on that
cycle. A write into that row waits in a pending row register beside the
macro, and a later write into the same row merges with it. The pending row
goes to the macro on the first cycle on which its row is not read, and a
read of a record held in it is answered from the register. Of two rows
that wait for the write port at most one is being read, so a single
pending row is enough, and every write is taken on its cycle. A read
returns the record as written up to the cycle before it, as a read of a
sample bank does, and the read of a record written on the same cycle
returns the earlier record. The delay of a write inside the record RAM is
not seen at the ports of the unit.

Bank ports
~~~~~~~~~~

We use two-port banks because a one-port bank with a small write buffer
cannot be kept from filling. With reads first, the buffer of a one-port
bank grows by one word on every cycle on which the bank is read while a
beat for it arrives, and shrinks only on a cycle with neither. The worst
case comes from the rates:

- beats enter at up to one per cycle, and a stream that skips every second
  subcarrier sends all of them to one bank;
- such a run continues as long as the bank has a free entry, which is its
  512 entries plus one for each entry that a rotation read frees meanwhile;
- rotation reads alternate banks except at a symbol boundary, so one bank
  is read about once every 2P cycles (once in 4 at P = 2.0).

At P = 2.0 the run lasts up to 512 * 4 / 3, about 680 cycles, in which the
bank is read about 170 times, so the buffer would need about 170 words of
256 bits (about 80 at the default P of 3.625). A buffer of any smaller
depth would have to lower ``tready`` for an entry that is free. The
two-port banks remove the case, so back-pressure comes only from an entry
that still holds an RE.

Cycles are counted as in the verification plan: a signal is "on cycle n"
when it has that value at rising edge n.

Ports
~~~~~

.. list-table:: Ports of ``asd_re_ingest``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - clock and synchronized reset
   * - ``s_axis_re_tvalid``, ``s_axis_re_tready``
     - in, out
     - 1, 1
     - RE stream handshake
   * - ``s_axis_re_tdata``
     - in
     - ``iq_t [8]``
     - samples of ports 0 to 7
   * - ``s_axis_re_tuser``
     - in
     - 16
     - symbol index (15:12), k (11:0)
   * - ``tim_sym_table``
     - in
     - ``sym_entry_t [4]``
     - symbol table
   * - ``tim_ing_expired``
     - in
     - 4 x 13
     - per tag, REs whose ingest deadline has passed
   * - ``tim_flush_valid``, ``tim_flush_tag``, ``tim_flush_k``
     - in
     - 1, ``sym_tag_t``, ``re_index_t``
     - overlap flush from k on, not used (see the entry state)
   * - ``tim_abort``
     - in
     - 1
     - abort of every in-flight symbol
   * - ``tim_ing_refused``
     - in
     - 16
     - per symbol index, the last strobe with it was refused
   * - ``rot_ing_rd_valid``, ``rot_ing_rd_tag``, ``rot_ing_rd_k``
     - in
     - 1, ``sym_tag_t``, ``re_index_t``
     - read request at a rotation slot
   * - ``ing_rot_rd_hit``, ``ing_rot_rd_sample``
     - out
     - 1, ``iq_t [8]``
     - answer, two cycles after the request
   * - ``ing_regs_late``
     - out
     - 1
     - pulse per late beat
   * - ``ing_regs_duplicate``
     - out
     - 1
     - pulse per duplicate beat
   * - ``ing_regs_sequence``
     - out
     - 1
     - pulse per beat out of subcarrier order
   * - ``ing_regs_past_limit``
     - out
     - 1
     - pulse per beat dropped at or past its live limit

Entry state
~~~~~~~~~~~

An entry holds RE (t, k) on cycle n when all of these are true:

- (t, k) was written into the entry on a cycle w < n, and no other beat
  was written into it on a cycle from w + 1 to n - 1;
- entry t of the table was valid on every cycle from w to n, so the tag
  has not been released and reused since the write;
- k < ``live_limit`` of t on cycle n;
- no rotation read of (t, k) on a cycle r with r + 1 <= n was a hit, and
  no ``tim_abort`` pulse came on a cycle a with w <= a and a + 2 <= n.

An entry that holds no RE is free. The third condition carries every flush
and abort, because the timing unit lowers the live limit no later than it
pulses ``tim_flush_valid`` or ``tim_abort``. An entry of a cut RE is
therefore free from the cycle its live limit falls, and the unit does not
read ``tim_flush_valid``, ``tim_flush_tag`` or ``tim_flush_k``. The entries
of a flushed symbol's earlier REs, and of any newer symbol, are kept.

Beat classification
~~~~~~~~~~~~~~~~~~~

A beat is accepted on a cycle c with ``tvalid`` and ``tready`` high. Let s
be its symbol index and k its subcarrier index. Every test below uses
``tim_sym_table``, ``tim_ing_expired`` and the unit's sequence state on
cycle c.

The beat maps to the tag t of the valid table entry with ``symbol`` equal
to s. When several valid entries carry s, the one that became valid last
is taken. An ignored entry is valid, so the beats of an ignored symbol map
to it. While ``tim_ing_refused[s]`` is set the beat belongs to a refused
strobe and maps to no tag, whatever entries carry s. The first of these
rules that applies decides the beat:

.. list-table:: Beat rules, in order
   :header-rows: 1

   * - Rule
     - Condition
     - Outcome
   * - 1
     - the beat maps to no tag
     - dropped, past-limit
   * - 2
     - k >= ``live_limit`` of t
     - dropped, past-limit
   * - 3
     - t has a highest k seen (below) and k is at or below it
     - dropped, duplicate or sequence (below)
   * - 4
     - k < ``tim_ing_expired[t]``
     - dropped, late
   * - 5
     - otherwise
     - written into the buffer

The highest k seen for t is updated by every beat that maps to t under
rules 2 to 5 and has a higher k, whatever its outcome. It is cleared on any
cycle on which entry t of the table is not valid, so a new symbol on a
reused tag starts afresh. A beat under rule 3 is a duplicate when entry
k mod 1,024 holds exactly (t, k) on cycle c + 1, and a sequence error
otherwise. A beat that skips forward is not an error. The REs it skips have
no sample and become erasures at their rotation slots.

Rule 4 makes a beat accepted on R_k - X_ING on time and one accepted on
R_k - X_ING + 1 late, because ``tim_ing_expired[t]`` becomes k + 1 on
R_k - X_ING + 1. A symbol's beats can map to it only from T + 49, when its
table entry appears. Beats that arrive earlier fall under rule 1.

Writes and back-pressure
~~~~~~~~~~~~~~~~~~~~~~~~

An accepted beat waits in a holding register from cycle c + 1. A beat
dropped under rules 1 to 4 leaves it on c + 1. A beat under rule 5 is
written on the first cycle w >= c + 1 on which entry k mod 1,024 is free.
On cycle w it is dropped instead of written:

- as past-limit, when k >= ``live_limit`` of t on cycle w, or entry t of
  the table was not valid on some cycle from c to w (the symbol was
  released, and the tag may already carry a newer symbol);
- as late, when a rotation read of (t, k) was made on a cycle from c + 1 to
  w. This needs a wait for an entry that holds an RE whose slot comes after
  that of (t, k), which a stream can only cause by going back to an older
  symbol.

When both hold on cycle w, the beat is dropped as past-limit.

A written beat makes its entry hold (t, k) from cycle w + 1, whatever
else would have cleared the entry's valid bit on cycle w. ``tready`` is
low on a cycle exactly when one of these holds:

- the synchronized reset is asserted, or the cycle is r + 2 (``tim_now``
  0), the first after the reset release, with the top-level ``rst_n`` high
  from cycle r;
- the holding register has a rule 5 beat whose entry holds an RE on that
  cycle.

Nothing else lowers ``tready``. In particular a run of beats that skips
subcarriers, so that one bank takes a beat on every cycle, is accepted at
one beat per cycle as long as the entries are free. The entry of RE k of a
symbol can be held by RE k - 1,024 of the same symbol or by an RE of an
older symbol, and each of these is freed by its rotation read, a flush or
an abort. A beat is therefore held off only while its entry holds an RE
whose slot has not come, and no longer than one cycle after that slot.

Rotation read
~~~~~~~~~~~~~

The rotation unit makes one request for every rotation slot, on R_k + 1,
with the slot's tag and k. Requests are at least two cycles apart. For a
request on cycle r:

- ``ing_rot_rd_hit`` on cycle r + 2 is set when entry k mod 1,024 holds
  exactly (tag, k) on cycle r;
- ``ing_rot_rd_sample`` on r + 2 is the beat's ``tdata`` on a hit, and zero
  otherwise;
- on a hit the entry is free from cycle r + 1;
- without a hit the entry is left as it is. It may hold a later RE
  (k + 1,024 of the same symbol, or an RE of a newer symbol) that was
  written early into the empty entry, and that RE must not be lost.

The read uses the read port of its bank on cycle r, whatever the write
port does. A beat written into the entry on cycle r found it free, so the
read is a miss. The table, the live limit and the era that decide the hit
are those of cycle r. The record comes out of the bank's record RAM on
r + 1, where it completes the hit. The valid bit of a hit entry falls at
the end of r + 1, and on r + 1 the hit itself marks the entry free for a
beat that waits for it, so a beat can be written on r + 1 as before.

Abort and reset
~~~~~~~~~~~~~~~

``tim_abort`` comes with every live limit at 0, so every entry is free from
the cycle of the pulse, and the unit clears every valid bit on the next
cycle. Beats of the cut REs that arrive later are dropped as past-limit
until the beats of a newer symbol come.

Reset frees every entry, clears the sequence state, the eras and the scrub
pointers, and empties the holding register. RAM contents are not reset, and
a record waiting in a pending row is dropped, which loses nothing because
every entry is free after reset.

The valid bits, the sequence state, the occupant flag of the hold copy, the
pending rows of the record RAMs and the read answer registers take their
reset from a flop that releases one cycle after ``rst_n``, so that the reset
port reaches only the flops whose first clock edge out of reset depends on
the inputs (the table edges, the eras, the scrub pointers, the holding
register and the abort and read strobes). None of the delayed flops can
change on the first cycle after the release, because ``tready`` is low and no
rotation read is pending on that cycle, so the later release is not seen at
the ports.

Records, eras and scrub
~~~~~~~~~~~~~~~~~~~~~~~

The valid bit of an entry stays set after the entry stops holding its RE
by a flush, an abort without a clear, or the release of its tag. The unit
decides whether an entry holds an RE from the valid bit and the record:

- the era of tag t on cycle n is a 3-bit count of the cycles up to and
  including n on which entry t of the table becomes valid, modulo 8, and a
  written record carries the era of its tag on the write cycle. A record
  of the previous use is therefore stale on the cycle the entry becomes
  valid again;
- a valid entry whose record is (t, e, k[11:10]) is current on cycle n when
  entry t of the table is valid, the era of t is e, and
  {k[11:10], entry} < ``live_limit`` of t, all on cycle n.

A current entry holds its RE, except on the cycle after a hit, when the
hit itself frees it. A background scrub clears the valid bit of every
entry that is not current:

- each bank has a 9-bit scrub pointer. On every cycle on which the bank's
  read port has no rotation read, the scrub reads the word at the pointer
  and the pointer advances by one;
- on the next cycle the entry is cleared when it is valid and not current,
  unless it was written on the cycle of the scrub read (the read does not
  return that write) or is written on the cycle of the clear.

Rotation reads are at least two cycles apart, so each pointer advances at
least once in any two cycles and passes every word of its bank within
1,024 cycles. An entry that stops being current is therefore cleared
within 1,025 cycles (``SCRUB_BOUND``).

The era keeps the second condition of the entry state. A tag's table
entry becomes valid on T + 49 and is released no sooner than T + 257,
because L >= F_MIN + W_MIN = 256, and a strobe can take the tag only on or
after its release. So the eight uses that bring the era of a tag back to the same
value take at least 49 + 7 * 257 = 1,848 cycles after the release of the
first one. An entry written during that first use stops being current by
its release at the latest, and the scrub clears it within 1,025 cycles,
well before the era can repeat. A stale record is therefore never taken
for a current one, whatever the number of flushes, strobes or tag reuses,
and a long idle time changes nothing. The rule depends only on the release
rule of the timing section, and the checker asserts the 257 cycles between
two uses of a tag.

The same test decides the hold (an incoming beat's entry) from the hold
copy. The hold copy is read with the beat's entry on the cycle the beat is
accepted, and a beat written into that entry on that cycle is taken from
the holding register instead. The record of the entry a beat waits for
cannot change while the beat waits, because the holding register is the
only writer.

Counters
~~~~~~~~

Every accepted beat is either written or gives exactly one pulse on one of
the four counter outputs. The pulse is on cycle c + 1 for rules 1 to 4 and
on cycle w for a drop at the write. The register unit adds them to
LATE_SAMPLE, DUPLICATE, SEQUENCE and PAST_LIMIT. Ingest drops set no status
or interrupt bit and are only counted.

Assertions
~~~~~~~~~~

The bound checker ``asd_re_ingest_chk`` keeps its own model of what every
entry holds, from the writes, the table, the hits and the aborts as the
entry state above defines them, with a use count per tag that does not
wrap. It asserts that:

- a beat is written only into an entry that holds no RE;
- after the first cycle out of reset, ``tready`` is low exactly when the
  holding register has a rule 5 beat whose entry holds an RE;
- a hit answers exactly a read of an RE that its entry held two cycles
  earlier and carries the sample written for it, and a miss carries zero;
- a valid bit that stays set while its entry holds no RE is cleared within
  ``SCRUB_BOUND`` cycles;
- two uses of a tag begin at least 257 cycles apart;
- rotation reads are at least two cycles apart, and no beat is written on
  the cycle its own RE is read;
- ``tready`` is low during reset;
- on the first cycle after the reset release no beat is accepted or
  written and no read hits.
