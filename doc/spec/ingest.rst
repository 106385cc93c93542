RE ingest and RE buffer
-----------------------

The ingest unit (``asd_re_ingest``) takes one RE per beat from
``s_axis_re``, checks it against the symbol table and writes it into the RE
buffer, where it waits for the rotation unit to read it at its rotation
slot. The buffer has 1,024 entries, and RE k of any symbol uses entry
k mod 1,024. Every entry has a valid bit in a reset flop and the (tag, k)
of the RE it holds in plain flops. The samples sit in two RAM banks behind
the two-port wrapper (``asd_ram_1r1w``, one read and one write port), even
k in bank 0 and odd k in bank 1, entry address k[9:1]. A beat is written
into its bank on the cycle it leaves the holding register, and a rotation
read of the same bank on that cycle uses the read port, so a read and a
write never wait for each other and the unit has no write buffer.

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
     - overlap flush from k on
   * - ``tim_abort``
     - in
     - 1
     - abort of every in-flight symbol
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

Beat classification
~~~~~~~~~~~~~~~~~~~

A beat is accepted on a cycle c with ``tvalid`` and ``tready`` high. Let s
be its symbol index and k its subcarrier index. Every test below uses
``tim_sym_table``, ``tim_ing_expired`` and the unit's sequence state on
cycle c.

The beat maps to the tag t of the valid table entry with ``symbol`` equal
to s. When several valid entries carry s, the one that became valid last
is taken. An ignored entry is valid, so the beats of an ignored symbol map
to it. The first of these rules that applies decides the beat:

.. list-table:: Beat rules, in order
   :header-rows: 1

   * - Rule
     - Condition
     - Outcome
   * - 1
     - no valid entry carries s
     - dropped, past-limit
   * - 2
     - k >= ``live_limit`` of t
     - dropped, past-limit
   * - 3
     - t has seen a beat and k <= the highest k seen for t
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
  the table is no longer valid;
- as late, when a rotation read of (t, k) was made on a cycle from c + 1 to
  w. This needs a wait for an entry that holds an RE whose slot comes after
  that of (t, k), which a stream can only cause by going back to an older
  symbol.

A written beat makes its entry hold (t, k) from cycle w + 1. ``tready`` is
low on a cycle exactly when one of these holds:

- ``rst_n`` is low, or the cycle is the first one after the reset release;
- the holding register has a rule 5 beat whose entry holds an RE on that
  cycle.

Nothing else lowers ``tready``. In particular a run of beats that skips
subcarriers, so that one bank takes a beat on every cycle, is accepted at
one beat per cycle as long as the entries are free. The entry of RE k of a
symbol can be held by RE k - 1,024 of the same symbol or by an RE of an
older symbol, and each of these is freed by its rotation read, a flush or
an abort. A beat is therefore held off only while its entry holds an RE
whose slot has not come.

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
port does.

Flush, abort and reset
~~~~~~~~~~~~~~~~~~~~~~

``tim_flush_valid`` on cycle f frees every entry that holds tag
``tim_flush_tag`` with k >= ``tim_flush_k``, from cycle f + 2. ``tim_abort``
on cycle a frees every entry from cycle a + 2. Both lower the live limits
before they pulse, so the beats of the cut REs that arrive later are
dropped as past-limit until the beats of a newer symbol come. The entries
of a flushed symbol's earlier REs, and of any newer symbol, are kept.

Reset frees every entry, clears the sequence state and empties the holding
register. RAM contents are not reset.

Counters
~~~~~~~~

Every accepted beat is either written or gives exactly one pulse on one of
the four counter outputs. The pulse is on cycle c + 1 for rules 1 to 4 and
on cycle w for a drop at the write. The register unit adds them to
LATE_SAMPLE, DUPLICATE, SEQUENCE and PAST_LIMIT.

Assertions
~~~~~~~~~~

The bound checker ``asd_re_ingest_chk`` asserts that:

- no entry is written while it holds an RE;
- a flush or an abort never clears an entry on the cycle it is written;
- no entry holds a tag whose table entry is not valid;
- rotation reads are at least two cycles apart, and no beat is written on
  the cycle its own RE is read;
- a hit answers only a read made two cycles earlier and carries the sample
  that was written for that RE, and a miss carries zero;
- ``tready`` is low during reset.
